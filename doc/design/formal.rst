=============
Formal Proofs
=============

.. sectnum::

Key Store Ownership
===================

The harness ``fv_keystore`` drives every input of ``ipk_keystore`` without
constraint: root-of-trust commands and word writes, slot metadata, both thread
request ports with every field (generation, probe, prep and write marks
included), the threads' free and host-grant signals, preparation ends,
constants words and reset after the first cycle, which is held in reset. The
RAM wrapper is replaced by a stand-in that returns the address read, with good
parity, so every delivered word names its slot and word. All eight slots and
both threads are present.

The harness follows each thread's preparation job on its own: it starts with
a preparation grant, which gives its slot and generation, and ends with the
thread's end pulse or an accepted ZEROIZE of its slot. When a request is
accepted the harness evaluates the access rule of the interface specification:
a host read needs a READY slot whose owner tag equals the request's latched
tag, whose policy has the bit of the job type, and whose generation is the
request's unless it is a probe. A preparation request needs a PREPARING slot,
opcode SLOT_PREP, the thread's own running preparation job of that slot, and
a generation equal to both the job's and the slot's. A slot is closed from
reset, and from every accepted ZEROIZE, until its next accepted LOCK. The
properties then state that key words reach a thread only for an open request
that meets the rule, that they come from the requested slot in order and
never beyond the requested count, that constants words are taken only for an
open write that meets the rule, that a successful answer follows the last
word, that each port holds one request at a time, and that a read burst under
way delivers a word at least every second cycle until it ends, whatever
command arrives.

The key store's own formal section is compiled into the same run and is
proved with it. It adds that a word is stored in the constants area only for
the slot's own running preparation job while the slot is PREPARING under the
job's generation, and that a slot becomes READY only in the cycle after its
preparation job ended with status OK under that generation.

Sequencer Timing Isolation
==========================

The harness ``fv_seq_pair`` runs two copies of ``ipk_seq``, scoreboard
included, on one microcode ROM. Both start the same job with equal job
parameters. The opcode, flags, sizes and slot metadata are parameters of the
harness, so each task chooses its job. Each copy has its own models of the
ALU lane, the array and the thread services, whose timing depends only on the
issued operation and on pacing inputs shared by the two copies. The ALU model
takes one operation at a time and writes two words a cycle for every pass of
the operation. The array model takes one train at a time and writes one result
word a cycle after one cycle of latency. It reports the end of the train's
operand reads in the cycle of its first result word, so the scoreboard's
release of registers read by the array is part of the proof. Blocking services end one cycle after
they are taken. Word counts are taken from the issued operation, so every
word-count kind of the programs is modelled as the decoder resolves it.

A secret bit is kept for every scoreboard register. The sources of secrets
are listed below.

=================  ==========================================================
Source             Secret words
=================  ==========================================================
SYS_LOAD           every half-length load (p, q, dp, dq and qinv of RSA_CRT),
                   and the loads named by the task: the DH exponent, the
                   ECDSA private key d, the ECDH scalar and the X25519 scalar
SYS_KEY            every key word, except that the curve and the prepared
                   constants of an ECC slot (offsets 0 to 53 and 192 to 255)
                   are public in the ECDSA slot tasks
SYS_RAND           every entropy word
=================  ==========================================================

Every ALU or array result inherits the bit from the operands its operation
reads, as the table below gives, and every result issued while the window
value or the swap bit in force is secret is secret too, because a secret then
chose one of its operands. A write replaces the bit of its register only if it
starts at word 0 and covers s + 3 words at the working length. A shorter
write, and every write into a region, adds to the bit instead, because the
words it leaves keep their contents.

========================  ===================  ============
Operation                 Operands read        Result
========================  ===================  ============
COPY, N0                  A                    D
SETW, XCONST              none                 D, public
ADD, SUB                  A, B                 D and flag
AND, OR, XOR              A, B                 D
SEL                       A, B and the flag    D
SUBADD, MODADD, MODSUB    A, B, C              D
MODDBL, HALVE, CSUB       A, C                 D
DBLSTEP, DBLEND           A, C                 D
CMPLT                     A, B                 flag
ISZERO, BIT               A                    flag
EXT, BITLEN               A                    window value
MM, MMX, MUL (array)      A, B or the chain    D
========================  ===================  ============

The flag and window value seen by a copy come from one shared input when the
operation that produced them read only public registers, and from a separate
input for each copy otherwise. The secrets are therefore free and independent
in the two copies. A window load (LDWIN, LDWIN2) takes the secret bit of the
window value, and LDSWAP and XSWAP take that of the flag and of the previous
bit.

Some checks branch on a secret and end the job with an error status: the
parity and range of p, q and qinv, the range of the scalar, the point checks
after the ladder, r or s of zero and the verify-after-sign. The job then ends
early, which the specification allows to be seen. The harness takes every
such check as passed in both copies, so that both run a valid key to its end.
While a JF or JNF whose target is an END with a status other than OK waits to
issue, the flag handed to the copy is the value that does not jump, if the
flag is secret or the task fixes its public inputs. The list of error ends is
made from the ROM by ``formal/seq/fv_seq_exits.py``. A branch on a secret to
any other target is not changed, and it makes the copies fetch differently.

On every cycle the two copies must show the same ROM address, the same valid
on each issue port, the same public fields of each issued operation (opcode,
word and row counts, train size, chain bit, modulus entry, width, immediate
and the bank of every operand address), the same service request and the same
job end. Full operand addresses are not compared, because a window value or
the swap bit chooses a table entry or a register of a pair.

The tasks are listed below. Every task except bmc fixes the public inputs:
no stalls unless stated, public checks pass, and every BITLEN or EXT of a
public register returns the bit length given. The ECC tasks run P-192 (s = 3)
and X25519 runs s = 4. The _cut tasks run a copy of the ROM in which the
ECC ladder runs three pairs of steps and the X25519 ladder six steps, made by
``make formal-seq`` from the microcode sources, so that the depth reaches the
end of the job.

============== =============================== ======================================
Task           Job                             Public inputs
============== =============================== ======================================
fixed          DH, L = 16                      1-byte exponent, 128-bit modulus
stalls         DH, L = 16                      unit stalls from a shared LFSR (about
                                               one cycle in four), 16-byte exponent,
                                               64-bit modulus
abort          DH, L = 16                      as fixed, with an abort at cycle 900,
                                               during the R^2 derivation
bmc            DH, L = 16                      all free: stalls, abort, exponent
                                               length 1 to 16, public flags, and
                                               modulus bit length 1 to 128
rsa            RSA_CRT, L = 16, inline key     3-byte exponent, 128-bit modulus
rsa_slot       RSA_CRT, L = 16, slot key       17-bit exponent from the slot
ecdsa          ECDSA_SIGN, P-192, inline key   24-byte digest, 192-bit p and n
ecdsa_slot     ECDSA_SIGN, P-192, slot key     as ecdsa
ecdh           ECDH, P-192, inline key         192-bit p
ecdh_gen       ECDH, P-192, inline key,        192-bit p
               GEN_POINT
x25519         X25519                          255-bit p
ecdsa_cut      as ecdsa, ladder of 6 steps     as ecdsa
ecdsa_slot_cut as ecdsa_slot, ladder of 6      as ecdsa
               steps
ecdh_cut       as ecdh, ladder of 6 steps      as ecdh
x25519_cut     as x25519, ladder of 6 steps    as x25519
leak           as ecdsa_slot, on a ROM with a  as ecdsa, must fail
               JF on the ladder bit planted
               in step_ab
============== =============================== ======================================

The job lengths below were measured by the pair bench of ``make
formal-seq``, which runs every task's job with the task's public inputs and
random secrets, on the committed ROM and on the ROM of the _cut tasks.
Because the proof makes every cycle independent of the secrets, they are the
lengths in the proof as well. The bench also gives the cycles of the first
swap loads. The ECC ladder starts with an LDSWAP and an XSWAP, and each step
has one XSWAP, about 85 cycles after the step starts. Each X25519 step ends
with an LDSWAP. A task that covers the whole job must also see the job end
before its end bound.

============== ======= ======== ==============================================
Task           Depth   Job end  What the depth covers
============== ======= ======== ==============================================
fixed          2,800   2,689    whole job, end bound 2,750
stalls         3,000   2,899    whole job, end bound 2,950
abort          1,100   911      through the idle acknowledge, bound 1,000
bmc            26               setup and the first services
rsa            5,150   5,047    whole job, end bound 5,100
rsa_slot       4,600   4,520    whole job, end bound 4,550
ecdsa          2,930   79,110   two whole ladder steps and the start of the
                                third: ladder start at 2,087 and 2,096, step
                                swaps at 2,370, 2,655 and 2,942, one step
                                every 285 to 287 cycles
ecdsa_slot     1,290   77,471   the same: ladder start at 448 and 457, step
                                swaps at 731, 1,016 and 1,303
ecdh           2,030   149,942  the start of the job and of the subgroup check
                                of P, whose ladder over n holds no secret:
                                ladder start at 1,187 and 1,196, step swaps at
                                1,470, 1,755 and 2,042
ecdh_gen       2,030   76,591   two whole steps of the ladder over d and the
                                start of the third: ladder start at 1,181 and
                                1,190, step swaps at 1,464, 1,749 and 2,036
x25519         4,250   48,946   four whole ladder steps and the start of the
                                fifth: swap loads at 3,636 (before the first
                                step), 3,768, 3,901, 4,034 and 4,167 (step
                                ends), one step every 132 or 133 cycles
ecdsa_cut      7,700   7,610    whole job, end bound 7,650
ecdsa_slot_cut 6,050   5,971    whole job, end bound 6,000
ecdh_cut       7,050   6,942    whole job with both ladders, end bound 7,000
x25519_cut     7,300   7,184    whole job, end bound 7,250
leak           1,000            must fail
============== ======= ======== ==============================================

Each end bound is the first multiple of 50 at least 25 cycles past the job
end, and the depth of a whole-job task lies 50 cycles beyond its end bound.

In the abort task the idle acknowledge must come before cycle 1,000.

Queue Manager Ordering
======================

The harness ``ipk_qmgr_formal`` connects ``ipk_qmgr`` and ``ipk_cmpl`` with two
queues (``QUEUES = 2``). Every submission and completion ring is 2 to 4 entries
long, and the weights are 1 to 3. The sizes and weights are free, and they
change only while both queues are idle. The threads, the register writes and
the record channel are otherwise unconstrained apart from the port rules: ring
indices below the ring size, owner-tag writes only to an idle queue, and one
record in flight. The harness keeps each queue's reserved ring indices in
order, so the proof shows that no job is lost, duplicated or completed out of
order, and that a DISABLED queue, which alone takes a ring reset, holds no
job and has no queue error waiting to be reported. The properties and their
lemmas are listed in the queue manager's own document.

Completion Acknowledgement
==========================

The harness ``ipk_cmpl_formal`` drives ``ipk_cmpl`` alone with two queues
and completion rings of 2 to 4 entries. A ring's size changes only in reset
or in the cycle after a ring reset of its queue, and a ring reset comes only
while the queue holds no job and never with a reservation for it.
Reservations follow ``o_room`` and give their job to one of two free
threads, which hands it back after any delay with any status a thread can
report. The record channel takes a record after any delay and answers it
after any further delay with OKAY, SLVERR or DECERR. IRQ_COUNT and
IRQ_TIMER are free in every cycle. A CQ_HEAD write names any ring index from
the head up to one past the last record that was written, taken by the
record channel or failed, which covers every value that the Interrupts
section of the specification lets software write.

The harness keeps a shadow of each queue from the port handshakes alone. It
holds the head, the tail and the phase, the number of records written and not
acknowledged, the jobs reserved whose record has not been answered, the
record taken and not yet answered, a failed record write, and whether the
last CQ_HEAD write named the index one past the taken or failed record. It
also runs the interrupt timer as the specification states it. The properties
are listed below, each with the name of its concurrent assertion.

=======================  =====================================================
Assertion                Property
=======================  =====================================================
``a_count_follows``      the unit's count of unacknowledged records equals the
                         shadow's number of written, unacknowledged records
``a_timer_runs``         the timer runs exactly while that number is not zero
``a_timer_age``          the timer holds the age the specification gives
``a_irq_raised``,        ``o_irq`` is high exactly in the cycles after one in
``a_irq_low``            which the count reached a nonzero IRQ_COUNT or the
                         running timer reached a nonzero IRQ_TIMER
``a_irq_needs_record``   ``o_irq`` is low in every cycle after one with no
                         written record unacknowledged
``a_room_rule``          with no failed record write, ``o_room`` is high
                         exactly when fewer than two jobs are pending and
                         unacknowledged + pending < CQ_SIZE - 1, where a job
                         whose record was acknowledged ahead of its
                         response is not counted as pending
``a_ring_used``          unacknowledged records and pending records not yet
                         acknowledged never exceed CQ_SIZE - 1
``a_unacked_bound``      unacknowledged records never exceed CQ_SIZE - 1
``a_record_alone``,      a record taken by the channel is the only one
``a_record_pending``     outstanding and belongs to a queue with a pending
                         job and no failed record write
``a_record_at_tail``,    it is written at CQ_BASE + 16 times the shadow's
``a_record_phase``       tail with the shadow's phase
=======================  =====================================================

With IRQ_COUNT = 1 and IRQ_TIMER = 0 the interrupt properties give
``o_irq[q]`` high from the second cycle after a record's write response until
the second cycle after the CQ_HEAD write that acknowledges it, and never for
a record that was acknowledged before its response.

The task ``ack`` of ``formal/qmgr/qmgr.sby`` proves these properties by
k-induction at depth 12 with smtbmc and yices, an unbounded proof. Lemmas tie
the shadow to the unit's head, tail, phase, reservation pointer, drop and
ahead flags, interrupt registers, record pipeline and completion buffer,
and are proved with the properties. Both harnesses take the lemmas on the
completion buffer, on the threads that hold its entries and on the record
pipeline from one module, ``ipk_cmpl_lemmas``, whose concurrent form
``fv_cmpl_lemmas_sva`` runs in both benches.
The task ``ack_cover`` reaches an early
acknowledgement followed by an OKAY and by a SLVERR response, one of a failed
record, one in the cycle of the record's response, the interrupt by count and
by timer within 16 cycles, and at step 26 the fourth record since reset of a
ring of two entries, acknowledged before its response, which is two full
rounds of the smallest ring. It also reaches an early acknowledgement with
two jobs pending on a ring of three entries.

With the ahead flag removed in a copy of the unit, the ``ack`` task fails at
step 8. A record is taken, CQ_HEAD is written one past it while its response
is outstanding, and in the next cycle the unit counts CQ_SIZE - 1 records
with the timer running while the shadow counts none, so ``a_count_follows``
and ``a_timer_runs`` fail. Four other faults placed one at a time in copies
of the unit are found within 9 steps: the timer started by an
early-acknowledged record, no early acknowledgement of a failed record, the
ahead flag kept after the record's write, and a CQ_HEAD write one past the
record restarting the timer.

Montgomery Array
================

The array proof is split into three parts, each proved on its own, whose
composition gives the property of the architecture: MMX returns
A·B·R^-1 mod N below N and MM a congruent value below its bound, for every odd
modulus. All parts use 8-bit words, so n0' is the 16-bit value −N^-1 mod 2^16,
X is 2^(8(s+2)+2) and R is 2^(8·rows).

Array against its recurrence
----------------------------

The harness ``fv_mont`` runs ``ipk_mont_array`` itself with ``WORD_W`` = 8,
``NUM_PE`` = 2, ``MAX_WORDS`` = *s* and ``LINK_DEPTH`` = 16. Thread 0 loads one
modulus entry and issues one train of one operation on a symbolic odd N, n0',
A and B that meet the input bounds. Thread 1 issues nothing, and ``i_clear`` is
held low. The task ``mmx_s2_lanes`` runs ``NUM_PE`` = 4 instead, so that a
train of up to two rows runs on two lanes, and issues two MMX operations of
two rows, the second on copies of A and B in other banks with its own
destination. Both lanes are compared with the same reference. The operand memory is a model that returns a word two cycles after
its read and keeps every result word.

The word-level reference ``fv_mont_ref`` computes the rows of the recurrence
from the same operands, one row per A digit. For every row it gives the
quotient digit, the word products a_i·b_j and q_i·m_j, and the word and 3-bit
carry of every cell, with the terms arranged as the array adds them (the high
words of a cell's products go to the next cell, and MM replaces q·m of cells 0
and 1 by +q at cell 2). It also gives the result and, for MMX, the final
subtraction.

The harness compares the array with the reference at three points in every PE
for every item of thread 0:

- the four multiplier operands at issue (for pre-cells only the operands whose
  products are used, a_i·b_0, a_(i+1)·b_0 for MM and y·n0' for MMX),
- the word and carry of every cell at the add stage,
- every result word written to the destination.

It also asserts that the array is idle again by a fixed cycle. A bounded check
keeps each assertion it has proved as an assumption for the later steps, so
the solver works across one pipeline stage at a time.

The outputs of both multipliers of every PE are cut. At the compress stage the
harness assumes that each product equals the reference's product for the row
and cell at that stage. The assumption holds because the task ``mul`` proves
that ``ipk_mul64`` with 8-bit words returns a·b of its inputs four cycles
earlier for every input sequence, and the array tasks prove that the operands
issued four cycles earlier were the reference's.

Row step
--------

The harness ``fv_mont_step`` takes one row of the reference from a free
partial result T, digit a, B, M, n0' and quotient q. Its tasks check the
facts below.

- ``exact``: every cell's sum fits its word and 3-bit carry for any word
  products, so the row's words and last carry are T plus the shifted word
  products (and q·2^16 for MM).
- ``low``: the low word of an MMX row is zero when n0'·N ≡ −1 (mod 2^8), and
  that of an MM row is q.
- ``words``: every word product is at most 255 times its B or M word, and at
  most 3 times its B word when the digit is below 4. The MMX subtraction of a
  value below 2N leaves a value below N and congruent to it.

The harness ``fv_mont_sum`` bounds the row sum S = T + a·B + q·M without
forming it. It takes one column per cycle, lowest first: the words of T, B, M
and X in that column and the two word products a·b_j and q·m_j, each within
the bounds that ``words`` proves. It keeps a signed carry for each of the
differences below, which is the part of the difference above the columns
taken so far.

- D = L − S − 1, where L = 2^8·(B + M), or 4X + 2^8·M after a last MM digit
  below 4,
- E = B + M − T − 1,
- F = X − B − 1, used after a last MM digit below 4.

A column adds its words to each carry and keeps the bits above the low word,
so no value wider than 28 bits is formed. Once every word has been taken, the
sign of each carry is the sign of its difference. With P the B and M words of
the column below, which the factor 2^8 moves up one column (M alone after a
small digit), the carries keep the invariant D + P ≥ E (D + P ≥ E + 4F after a
small digit). It holds at the first column and every column keeps it, because
each word product leaves at least its B or M word unused below its bound. At
the end P is zero, so E ≥ 0 (T below B + M) and F ≥ 0 (B below X) give D ≥ 0,
that is S < L. The properties are the carry ranges, the invariant and this
bound. The number of columns is free, so the proof holds for every word count,
*s* = 2 and 3 included, and it closes by k-induction.

Composition
-----------

By ``exact`` and ``low`` every row gives T_(i+1)·2^8 = T_i + a_i·B + q_i·M,
with M = N for MMX and M = N^ = n0'·N for MM. For MM the dropped low word q and
the +q at word 2 add q·(2^16 − 1), the share of the two all-ones low words of
N^. Summed over the rows, P·R = A·B + Q·M, so P·R ≡ A·B (mod N).

The bound follows by induction over the rows. T_0 = 0 is below B + M. When T_i
is below B + M, ``words`` bounds the word products of row i and
``fv_mont_sum`` gives T_i + a_i·B + q_i·M < 2^8·(B + M), so T_(i+1) is below
B + M again. Every partial result therefore stays below B + M, which also
keeps the last carry of every row at zero. An MMX result is therefore
below B + N < 2N before and below N after its subtraction. The last digit of an MM
operand A below X is below 4, so an MM result is below
2^(8(s+1)+4) + N^ < 2^(8(s+2)+1). The array tasks show that the array writes
the reference's result. The sum over the rows, the splitting of a·B and q·M
into word products and the sign of a column carry are ordinary algebra and
are not checked by a tool. ``tb_mont_fv`` compares the sign of each carry with
the same comparison made on whole numbers.

Array results
-------------

``make formal-mont`` first runs the benches ``tb_fv_mont_wq`` and
``tb_mont_fv``, then the tasks of ``formal/mont/mont.sby`` listed below and
under Write queue, one at a time, each under a limit of 60 minutes
(``MONT_LIMIT``). It stops at the first task that fails, stays undecided or
runs past the limit. The register order task ``wq_dest`` runs last, because
it fails on this tree. The row-step tasks have no state, so their two steps
cover every input. The multiplier and the two row-bound tasks are unbounded
proofs by k-induction. Each array task is a bounded check whose depth is
three cycles past the cycle by which the array must be idle again, so it
covers the whole operation from the modulus load to the last result write.
The engine of each task is given in the table.

With the operand memory at 32 banks the array harness needed no change,
because the banks of its registers are the same with 16 and 32 banks (A, B
and D of operation 0 in bank 0, their copies for operation 1 in bank 1). Every task was run again on this tree with the commands of the
target, two at a time and at low priority, on the shared build machine at a
load average of 45 to 70 on its 8 processors. The results and the wall-clock
times of that run are listed below. The longest array task, ``mmx_s3_full``,
took 1,664 s. The write queue task ``wq_room`` took 3,327 s of the 60
minutes (section Write queue). That run was made on the result writer before
it kept the register order. Of the tasks of this table only the write queue
tasks were run again on this tree's writer.

.. list-table::
   :header-rows: 1
   :widths: 16 12 6 6 12 14 12 8 8

   * - Task
     - Part
     - s
     - Rows
     - Mode
     - Engine
     - Depth
     - Time
     - Result
   * - ``mul``
     - multiplier
     -
     -
     - k-induction
     - smtbmc bitwuzla
     - 6 (unbounded)
     - 19 s
     - pass
   * - ``exact_mmx_s2``
     - row step
     - 2
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 1 s
     - pass
   * - ``exact_mm_s2``
     - row step
     - 2
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 2 s
     - pass
   * - ``exact_mmx_s3``
     - row step
     - 3
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 2 s
     - pass
   * - ``exact_mm_s3``
     - row step
     - 3
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 2 s
     - pass
   * - ``low_mmx``
     - row step
     - 2
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 1 s
     - pass
   * - ``low_mm``
     - row step
     - 2
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 2 s
     - pass
   * - ``words_mmx_s2``
     - row step
     - 2
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 3 s
     - pass
   * - ``words_mm_s2``
     - row step
     - 2
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 3 s
     - pass
   * - ``words_mmx_s3``
     - row step
     - 3
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 5 s
     - pass
   * - ``words_mm_s3``
     - row step
     - 3
     - 1
     - bmc
     - smtbmc bitwuzla
     - 2 (no state)
     - 3 s
     - pass
   * - ``sum``
     - row bound
     - any
     - 1
     - k-induction
     - smtbmc yices
     - 2 (unbounded)
     - 20 s
     - pass
   * - ``sum_small``
     - row bound
     - any
     - 1
     - k-induction
     - smtbmc yices
     - 2 (unbounded)
     - 12 s
     - pass
   * - ``mmx_s2``
     - array
     - 2
     - 2
     - bmc
     - smtbmc bitwuzla
     - 116
     - 956 s
     - pass
   * - ``mm_s2``
     - array
     - 2
     - 5
     - bmc
     - smtbmc bitwuzla
     - 109
     - 647 s
     - pass
   * - ``mmx_s3``
     - array
     - 3
     - 3
     - bmc
     - smtbmc bitwuzla
     - 154
     - 1,040 s
     - pass
   * - ``mm_s3``
     - array
     - 3
     - 6
     - bmc
     - smtbmc bitwuzla
     - 137
     - 1,398 s
     - pass
   * - ``mmx_s2_full``
     - array
     - 2
     - 5
     - bmc
     - smtbmc bitwuzla
     - 164
     - 1,498 s
     - pass
   * - ``mmx_s3_full``
     - array
     - 3
     - 6
     - bmc
     - smtbmc bitwuzla
     - 202
     - 1,664 s
     - pass
   * - ``mmx_s2_lanes``
     - array, two lanes
     - 2
     - 2
     - bmc
     - smtbmc bitwuzla
     - 126
     - 2,413 s
     - pass
   * - ``wq_queue``
     - write queue
     -
     -
     - k-induction
     - smtbmc bitwuzla
     - 3 (unbounded)
     - 49 s
     - pass
   * - ``wq_order``
     - write queue
     -
     -
     - bmc
     - smtbmc bitwuzla
     - 8
     - 15 s
     - pass
   * - ``wq_room``
     - write queue, streams
     -
     -
     - bmc
     - smtbmc yices
     - 20
     - stopped after 11
     - no overflow to step 11, not finished
   * - ``wq_dest``
     - write queue, streams
     -
     -
     - bmc
     - smtbmc yices
     - 12
     - 1,640 s
     - pass

The same properties run as concurrent SVA in ``tb_mont_fv``, in
``make test-mont`` and at the start of ``make formal-mont``. The bench runs each
of the seven array shapes of the tasks (MMX with *s* rows and with *s* + 3
rows, and MM, at *s* = 2 and 3, and the two-lane MMX) on sixteen operand sets, corner values included, and
checks the composed property P·R ≡ A·B (mod N) and its bound directly
(``a_result``) beside ``a_issue_operands``, ``a_product``, ``a_cell_word``,
``a_write_word`` and ``a_finished``. It drives each row-step shape with 2,000
random rows within the bounds (``a_row_exact``, ``a_row_low``,
``a_row_words``, ``a_row_bound``), each kind of the row-sum harness with 300
rows of two or three words, one column per cycle (``a_sum_range``,
``a_sum_carry``, ``a_sum_bound``), and the multiplier with 2,000 operand pairs
(``a_product`` of ``fv_mul``). For every row sum it also checks that the sign
of each carry matches the same comparison made on whole numbers, including
rows whose T is not below B + M. With the +q of MM cell 2 changed in a copy of
``ipk_mont_pe``, the bench fails on ``a_cell_word``, ``a_issue_operands`` and
``a_result``.

Write queue
-----------

The harness ``fv_mont_wq`` runs the result writer's queue ``ipk_mont_wq`` alone
with its eight entries, 2-bit data words and addresses of six bits (five of
bank and one above it), with the reads of both ports and the six ALU lane
requests free in every cycle. Reset is held in the first two cycles. An
entry waits while an older entry holds the address one below its own, which
is the previous word of its register. The task ``wq_queue`` proves by
k-induction (depth 3, unbounded) the properties of the queue's ``FORMAL``
block and the register order of the harness. They hold for any reads, lane
requests and words, including reads that break the rule of different banks.
The properties are listed in the following table.

The tasks ``wq_room`` and ``wq_dest`` run a second harness,
``fv_mont_wq_room``, with 4-bit data words, in which the words and reads
follow the stream model below, addresses are banks, and the ALU lane
requests stay free in every cycle.

===================== =========================================================
Property              Statement
===================== =========================================================
``f_packed``          the valid entries are packed from entry 0, so the entry
                      index is the age rank
``f_oldest``          the entry taken for the write is the oldest valid entry
                      that does not wait and whose bank no read of the cycle
                      uses
(candidates)          every registered write candidate is valid exactly when
                      such an entry exists, and it names that entry and holds
                      its address and word
``f_first_free``      entry 0 never waits
``f_in_order``        no waiting entry is taken for the write
``f_written``         a word is written exactly when some entry is free and the
                      lone word does not yield
``f_taken``           an arriving word enters the queue exactly when the
                      overflow output is low
``f_dropped``         the overflow output is high only with every entry valid
                      and no write in that cycle
``a_register_prefix`` a written word of the followed register lies at its base
                      plus the number of its words written before
``f_register_count``  the queued words of the followed register are those that
                      arrived less those written
``f_register_rank``   the k-th queued word of the followed register, counted
                      from entry 0, lies at its base plus the written count
                      plus k
===================== =========================================================

The harness follows one register, whose base is the watched address. Its
words arrive in order, word k at the base plus k, mixed with any other words,
and up to 63 of them are followed so that their addresses differ. A word that
finds the queue full is never one of them, because the overflow output
already flags that loss. The upper data bit tags the words of the register.
By ``a_register_prefix`` the written words of a register are always its
lowest words, so the scoreboard's word count of a destination is a written
prefix. The two ``f_register`` lemmas make the property inductive. The
concurrent assertion ``a_register_prefix_sva`` states the same property in
``tb_mont_fv``, which drives the harness for 3,000 cycles with random words,
reads and lane requests (seed 1100) and requires all 63 words of the register
to be written.

Entries with one address share their bank, so they meet the same reads.
Whenever the younger of two such entries may be written, so may the older
one, and ``f_oldest`` writes the oldest of them first. The entries keep their
order when a younger one closes a gap, so words of one address reach the
memory in arrival order. With ``f_taken`` and ``f_dropped`` a word is lost only
when the overflow output flags it. The task ``wq_order`` checks the same facts
from the outside by bounded model checking to a depth of 8 cycles, two of them
in reset. One word of a free address is marked on arrival, and the words of
that address must leave before it, it must leave once, and the words after it
must follow it. The induction of ``wq_queue`` carries the claim past that
depth.

A copy of the writer without the register order fails ``a_register_prefix``
in a trace of five cycles, two of them in reset. Word 0 of the register
(address 14) arrives, and in the next cycle a read holds its bank while word 1
(address 15) arrives. In the cycle after that the read still holds bank 14,
and the copy writes word 1 first. In ``tb_mont_fv`` the same copy fails
``a_register_prefix_sva`` eight times, first in cycle 243.

The results below were measured with ``make formal-mont`` and its task list
set to the write queue tasks, on the shared build machine at a load average
of about 45 on its 8 cores. Both tasks use bitwuzla, because yices stalled on
this layout. With yices the induction step of ``wq_queue`` had not finished
after 7 minutes, and ``wq_order`` had not finished its last step after 3
minutes.

============ =========== =============== ============= ====== ========= ======
Task         Mode        Engine          Depth         Wall   Processor Result
============ =========== =============== ============= ====== ========= ======
``wq_queue`` k-induction smtbmc bitwuzla 3 (unbounded) 49 s   37 s      pass
``wq_order`` bmc         smtbmc bitwuzla 8             15 s   14 s      pass
============ =========== =============== ============= ====== ========= ======

Stream model
~~~~~~~~~~~~

The stream tasks generate the array's reads and result words of one thread
from free choices under the rules below, which follow the feeder, the
scheduler and the assembler's bank check. Each rule is an assumption of the
harness, and the bench ``tb_fv_mont_wq`` draws its stimulus from the same
rules.

============================= ===================================================
Stream                        Rule
============================= ===================================================
B reads (pair 0)              both lanes in the thread's cycle, one bank on per
                              slot, with one distance between the lanes
Digit reads (pair 1)          both lanes in the other cycle, one bank on per
                              slot, with one distance between the lanes
Pre-cells                     B word 0 is read in 1, 2 or 7 slots in a row (0,
                              1 or 6 pre-cells of MUL, MM and MMX)
Segment start                 new banks for both lanes of a pair, at least 5
                              slots after the pre-cells of the last segment
B segment start               1 or 3 cycles after a digit segment start, after a
                              slot without B reads
Digit segment start           only once the B pre-cells of the last segment have
                              ended
Skipped reads                 either lane may skip any read
Result words of lane 0        at most one per slot, in the next bank of its
                              register, with a new register in any bank after
                              at least 4 words (s + 3 with s = 1)
Result words of lane 1        in the cycle after each word of lane 0, with
                              registers that start with those of lane 0 in
                              another start bank
ALU lane                      six requests, free in every cycle
============================= ===================================================

Because lane 1 writes in the cycle after lane 0, at most one word arrives per
cycle and two per slot. The words of a train follow those of the train before
it, as the scheduler's write term requires. The model is looser than the feeder in two ways: a lane may skip a read
in the middle of a segment, and a digit segment may start without a B
segment after it. A proof under the model therefore holds for the feeder,
while a trace of the model, and with it a search result, still has to be
checked against the feeder.

Register order
~~~~~~~~~~~~~~

An array consumer may start before its source is complete (Sequencer and
Microcode, section Release of array reads), so the scoreboard's count of a
destination must be a written prefix, and the words of one register must be
written low word first. In ``wq_dest`` the
harness follows one register, chosen when its lane starts it, and a new one
once every word of the last has been written. Its words carry their index,
and ``a_dest_order`` (``a_dest_order_sva`` in simulation) requires that each
written word of it has the index of the words of it written so far.

On the queue before it kept the register order the task failed at step 5,
with the case below. Word 0 of a register in bank 14 first yields to the ALU
lane and then meets reads of bank 14 in two cycles, and word 1 in bank 15 is
written before it.

======= ========= ============================ ===================================
Cycle   Phase     Reads                        Queue
======= ========= ============================ ===================================
2       thread's  none                         word 0 (bank 14) arrives
3       other     digit of lane 0 in bank 13   word 0 yields to an ALU request of
                                               bank 14, the first word of lane 1
                                               (bank 30) arrives
4       thread's  B words in banks 30 and 14   both words wait, word 1 (bank 15)
                                               arrives
5       other     digits in banks 30 and 14    word 1 is written
======= ========= ============================ ===================================

That queue chose by bank alone. The cycle model ``dv/mont/wq_model.py`` of
two-lane trains at s = 4 over 32 banks found the same fault with the
feeder's own timing and no ALU request, and ``tb_fv_mont_wq`` found 6 such
writes among 14,107 words of followed registers in 200,000 cycles (seed 1).
The queue of this tree holds a word while the previous word of its register
is queued. With it ``wq_dest`` finds no out-of-order write to depth
12, its full depth, and ``tb_fv_mont_wq`` finds none. Each register of the stream
harness lies in a window of 64 addresses of its own, named by a count of the
lane's registers in the top three of nine address bits, and its words run on
at consecutive addresses, so that two registers that share banks are not
tied by the order rule, as on the partition. With addresses of five bits,
which are banks alone, registers aliased each other, and ``wq_room``
overflowed at step 12 because each word waited for a word of another
register. It did so again with windows of 32 addresses, where a bank that
wrapped carried a register into the window of the other lane's.

Occupancy
~~~~~~~~~

In ``wq_room`` the properties ``a_no_overflow`` and ``a_bound`` (``a_room_sva``
in simulation) require that no word finds the queue full and that at most
``FV_BOUND`` words (8) are queued. The task checks them by bounded model
checking from reset to a depth of 20 cycles (10 slots), so it bounds the
queue only in that window. On the writer before it kept the register order
it passed in 3,327 s, close to the limit of 60 minutes, with step 19 alone
taking about 1,960 s. On this tree's writer, with each register of the
harness in a window of addresses of its own, the run had found no overflow
through step 11 when it was stopped at the end of the session's runs, after
about 30 minutes at a load average of about 35. It did not finish, so the
depth of 20 is not checked on this tree.

No bound D of eight or less is proved for every cycle. An attempt with abc
pdr on an earlier form of the stream model, without the tie between the
digit and B segments, had not ended after about 20 minutes and was stopped.
Proof by k-induction needs invariants that tie every queued word to the
stream that wrote it and to the reads that held it, and they were not
written in this release.

The search ``formal/mont/wq_search.py`` (a beam search that keeps the 3,000
states of highest occupancy each cycle, seed 1, 50 cycles) gives the lower
bounds below, each reached from reset by the stated cycle. The looser models
drop rules of the stream model one by one.

=============================================== ======================= ======= =======
Model                                           Options                 Words   Cycle
=============================================== ======================= ======= =======
stream model of ``fv_mont_wq``                  none                    6       17
digit segments not tied to the B segment        ``--free-digits``       8       31
as above, lane registers in one start bank      and ``--same-bank``     9       32
as above, any count of pre-cells up to six      and ``--any-pre``       9       30
=============================================== ======================= ======= =======

Under the stream model of this tree the search reached six words, two below
the eight entries, and the cycle model reached five. It reached nine words,
one past the queue, only with two freedoms that the feeder and the assembler
do not give. In
the trace of ``--same-bank`` the registers of both lanes of every train start
in one bank, which the assembler refuses, and a digit segment starts while
the B pre-cells of an MMX still read B word 0. The B pre-cells then hold the
two banks of the queued words in the thread's cycles while the digits hold
them in the other cycles. No trace of the feeder's own streams that overflows
the queue was found, but none is excluded either, because the bound is not
proved. The overflow output with its FAULT therefore remains the guard.

``make formal`` runs ``formal-keystore``, ``formal-seq``, ``formal-qmgr``,
``formal-mont`` and ``formal-m18`` in turn. It is not part of ``make check``.

Thread Reset Equivalence
========================

Mutant M18 of the mutant table sets the reset value of ``error_r`` in
``ipk_thread`` to 1, and it survives the thread's tests. The harness
``fv_thread_m18`` shows that it cannot be detected at the ports. It runs
``ipk_thread`` and a renamed copy with the mutant applied, ``ipk_thread_m18``,
on the same free inputs, with every input unconstrained after a first cycle
in reset. ``formal/mutants/mutant_copy.py`` makes the copy from the row of the
mutant table, choosing the line as the mutant runner does, so the proof
follows the row.

The invariant lists every register and memory word of the thread and its
submodules (decode, staging with its RAM, services with their write queue).
It states that the two copies hold equal values everywhere, except that
``error_r`` may differ while the job state is J_IDLE. Both grants leave J_IDLE
and clear ``error_r`` in the same cycle, and no logic reads ``error_r`` in
J_IDLE, so the invariant is kept by every cycle. The properties are this
invariant and the equality of every output in every cycle. Registers without
reset start equal in both copies.

The task ``prove`` of ``formal/thread/m18.sby`` closes by k-induction at depth
2 with smtbmc and bitwuzla, after the memories are mapped to registers. It is
an unbounded proof that the mutant is equivalent from reset. It took 39 s in
``make formal-m18``. With yices the induction step had not finished after
5 minutes, and for abc pdr the conversion of the two copies alone took
4.5 minutes, so bitwuzla is used. Two checks show
that the harness sees a real difference: with the invariant's exception for
J_IDLE removed, the bounded check fails two cycles after reset, and with a
second fault that keeps ``error_r`` set through the preparation grant, the
induction fails.

The mutant is also proved equivalent by eqy (section Equivalent Mutants),
which is the proof that the mutant run takes. ``make formal-m18`` makes the
copy, runs the proof under the limit of
``FORMAL_LIMIT`` and then runs ``tb_fv_thread_m18``. That bench drives the
same pair for 40,000 cycles with random inputs that follow the grant rules,
with a reset every 4,000 cycles, and checks ``a_same_state`` and
``a_same_outputs`` in every cycle. With the second fault above in the copy,
the bench fails.

Equivalent Mutants
==================

Three mutants of the mutant table survive their unit's tests: M06 in the
read data stage of the DMA, M18 in the thread's job controller and M26 in
the ALU lane's execute stage. Each is proved equivalent to the design with
the equivalence checker eqy, and its row carries the status ``equivalent``.
For such a row the mutant runner runs ``make formal-eq-ID`` instead of the
row's test, and a proof that fails, stays undecided or runs past its limit
fails the mutant run, so no row of the table is waived.

``make formal-eq-ID`` writes the mutated file with
``formal/mutants/mutant_copy.py``, which takes the row's line as the mutant
runner does, and runs ``formal/mutants/ID.eqy`` with the design as gold and
the copy as gate. eqy cuts both designs into partitions at the signals that
share a name, proves each partition with Yosys's SAT solver by temporal
induction to depth 3, and hands those it cannot decide to SymbiYosys with
abc pdr. The gold design starts undefined, and a partition output is
compared only where the gold value is defined, so the proof holds from the
first reset on. Registers without reset take part in this the same way.

The gold and gate signals that differ in reachable states are left
unmatched, together with the state that decides when they are read, so that
each partition that reads them also holds the reason that they agree. In the
M18 proof the RAM wrapper is replaced by ``formal/mutants/fv_ram_cut.sv``,
which hands the array, left as a box, only the enable, the address while
enabled and the data while written. Two designs that drive these alike see
the same read data, and the arrays need no state in the proof. M06 writes
beat data into its bank RAMs, so there the RAMs are mapped to registers and
each word is compared after its write.

.. list-table::
   :header-rows: 1
   :widths: 10 22 40 28

   * - Mutant
     - Top
     - Unmatched signals
     - Reason they agree
   * - M06
     - ``ipk_dma_rd`` with both read contexts
     - the beat registers ``r_valid_r``, ``r_id_r``, ``r_data_r`` and
       ``r_resp_r``, and every net of the read contexts that carries a beat
       field before the beat's valid qualifies it (valid, region, data,
       response, entry, count, bank, write address and the bank RAM ports)
     - a beat is used only while ``r_valid_r`` is set, and both load it in
       the cycle before
   * - M18
     - ``ipk_thread`` with decode, staging, services and write queue
     - ``error_r`` and the job state ``job_r``
     - ``error_r`` is read only outside J_IDLE, and both grants clear it as
       they leave J_IDLE
   * - M26
     - ``ipk_alu_exec`` behind ``fv_alu_exec_first``
     - ``lowbit_r``, the adder input and results that follow it, the beat
       tags on their way in, the add stage's tag and valid, the handshakes
       of the add stage and the n0' engine, and the harness's own pop
       tracking
     - ``lowbit_r`` is loaded from the first beat of a pass before any later
       beat of it reads it

The lane starts the beat counter of every operation and pass at 0, so the
first beat that reaches the execute stage after a reset opens a pass.
``fv_alu_exec_first`` states this as the environment of M26's proof: it sets
the first flag of every beat until the stage has taken one, and passes every
other beat unchanged. The proof of M26 therefore covers the execute stage
under that rule, which the lane's own counter keeps. The harness hands the
stage's pop out through a register, because the checker cuts the design at
its outputs and would otherwise cut the pop from the harness's tracking.

The proofs took the times below, each with two or three solver jobs on the
shared 8-core machine with a load average of about 30.

=======  ==========  ===========  ==========  =========  ===========
Mutant   Partitions  By SAT       By abc pdr  Wall time  Processor
=======  ==========  ===========  ==========  =========  ===========
M06      2,733       2,733        0           1,014 s    904 s
M18      2,271       2,220        51          659 s      469 s
M26      1,337       1,277        60          1,033 s    948 s
=======  ==========  ===========  ==========  =========  ===========

The limit of each proof is an hour (``EQ_LIMIT``). In the clean-clone run of
``make check``, at a load average of 31 to 39, the mutant run's proof of M18
took 2,600 s of wall time for 490 s of processor time and passed. Every
partition that the SAT solver left undecided was proved by abc pdr, and none
failed. The mutant runner's own run of M26 (``run_mutants.py --only M26``)
passed as well.

Results
=======

The results below were obtained with SymbiYosys on the committed RTL. Every
run is limited to 10 minutes (``FORMAL_LIMIT``), the sequencer's bmc task to
30 minutes (``SEQ_BMC_LIMIT``) and its RSA, ECC and X25519 tasks to 60
minutes (``SEQ_LONG_LIMIT``), and a time-out or an undecided result fails
the make target. Every property is also written as a concurrent assertion,
in the harness's bind file or in the RTL, and runs in the simulator in the
bench named in the table below. The proofs take one clocked expression per
property, so the immediate forms stay behind the define ``FORMAL``.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 14 8 20 12

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Simulation assertions
     - Bench
   * - Key words only for an owned, open request, from its slot, in order
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_word_owned``, ``a_word_counted``, ``a_word_from_slot``,
       ``a_word_quiet``
     - ``tb_fv_keystore``
   * - Grants and constants words only for an owned host read or the slot's
       own preparation job in PREPARING under the current generation
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_put_owned`` (harness), ``a_grant_owned``, ``a_put_owned`` and
       ``a_write_owned_area`` (key store)
     - ``tb_fv_keystore``, ``tb_keystore``
   * - READY only at the own preparation job's OK end under its generation
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_ready_by_prep``, ``a_run_in_preparing``
     - ``tb_fv_keystore``, ``tb_keystore``
   * - The key store's formal section: words, bursts and word strobes only
       for an owned request, refusals only in an open burst, quiet words,
       grants by the access rule, constants words only for the slot's own
       preparation job, READY only after READY or an OK preparation end
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_fv_word_owned``, ``a_fv_burst_owned``, ``a_fv_word_in_burst``,
       ``a_fv_refusal_open``, ``a_fv_quiet_word``, ``a_fv_grant_owned``,
       ``a_fv_put_owned``, ``a_fv_ready_by_prep``
     - ``tb_fv_keystore``, ``tb_keystore``
   * - Burst registers of the key store follow the harness tracker
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_dut_tracked``, ``a_dut_echo``, ``a_dut_held``, ``a_dut_kind``
     - ``tb_fv_keystore``
   * - Successful answer only after every word of an owned request
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_ok_complete``, ``a_done_held``
     - ``tb_fv_keystore``
   * - One request per port, and a burst under way runs to its end
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_one_request``, ``a_burst_runs``
     - ``tb_fv_keystore``
   * - Same fetch, issue and job end with different secrets, DH at L = 16
       (fixed, stalls, abort), and the job's end within the task's bound
     - sequencer
     - abc bmc3
     - 2,800, 3,000 and 1,100 cycles (whole job, to idle)
     - pass
     - ``a_same_fetch``, ``a_same_issue``, ``a_alu_public``,
       ``a_mont_public``, ``a_sys_public``, ``a_same_end``,
       ``a_same_end_back``, ``a_end_bound``
     - ``tb_fv_seq``
   * - The same, DH with free public inputs (bmc)
     - sequencer
     - smtbmc yices
     - 26 cycles
     - pass
     - as above
     - ``tb_fv_seq``
   * - The same, RSA_CRT at L = 16 with an inline and a slot key (rsa,
       rsa_slot)
     - sequencer
     - abc bmc3
     - 5,150 and 4,600 cycles (whole job)
     - pass
     - as above
     - ``tb_fv_seq``
   * - The same, ECDSA_SIGN with an inline and a slot key, ECDH with an
       input point and with GEN_POINT at P-192, and X25519 (ecdsa,
       ecdsa_slot, ecdh, ecdh_gen, x25519)
     - sequencer
     - abc bmc3
     - 2,930, 1,290, 2,030, 2,030 and 4,250 cycles (into the third ECC
       ladder step, the fifth X25519 step)
     - pass
     - as above
     - ``tb_fv_seq``
   * - The same on the ROM copy with six ladder steps (ecdsa_cut,
       ecdsa_slot_cut, ecdh_cut, x25519_cut)
     - sequencer
     - abc bmc3
     - 7,700, 6,050, 7,050 and 7,300 cycles (whole job)
     - pass
     - as above
     - ``tb_fv_seq`` on the ROM copy
   * - A JF on the ladder bit planted in step_ab is found (leak)
     - sequencer
     - abc bmc3
     - 1,000 cycles
     - fails at frame 732, as required
     - ``a_same_fetch`` fails in the pair bench
     - ``tb_fv_seq`` on the leak ROM, outside the make targets
   * - No job lost, duplicated or completed out of order, and no ring reset
       with a job held (2 queues, rings of 2 to 4 entries)
     - queue manager and completion unit
     - smtbmc yices
     - unbounded (k-induction, depth 4)
     - pass
     - ``a_held_two``, ``a_retire_held``, ``a_inflight_held``,
       ``a_retire_counted``, ``a_grant_at_head``, ``a_grant_active``,
       ``a_head_follows``, ``a_disabled_empty``, ``a_ring_reset_empty``,
       ``a_one_grant``, ``a_grant_reserves``, ``a_record_held``,
       ``a_record_in_order``, the lemmas ``l_*``, and in the RTL
       ``a_retire_in_order``, ``a_every_reservation_once``, ``a_reset_idle``
     - ``tb_fv_qmgr``
   * - Count of unacknowledged records, timer, ``o_irq``, room and ring
       capacity under early acknowledgement, and records at the tail (2
       queues, rings of 2 to 4 entries)
     - completion unit
     - smtbmc yices
     - unbounded (k-induction, depth 12)
     - pass
     - ``a_count_follows``, ``a_timer_runs``, ``a_timer_age``,
       ``a_irq_raised``, ``a_irq_low``, ``a_irq_needs_record``,
       ``a_room_rule``, ``a_ring_used``, ``a_unacked_bound``,
       ``a_record_alone``, ``a_record_pending``, ``a_record_at_tail``,
       ``a_record_phase``, the lemmas ``l_*``, and in the RTL
       ``a_timer_runs_with_records``, ``a_ahead_of_issued``
     - ``tb_fv_cmpl``
   * - Thread with mutant M18 equal to the thread at every output from reset
     - thread
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 2)
     - pass
     - ``a_same_state``, ``a_same_outputs``
     - ``tb_fv_thread_m18``
   * - Multiplier, row steps and row-sum bound of the array (section
       Montgomery Array)
     - array
     - as listed there
     - as listed there
     - pass
     - ``a_product``, ``a_row_exact``, ``a_row_low``, ``a_row_words``,
       ``a_row_bound``, ``a_sum_range``, ``a_sum_carry``, ``a_sum_bound``
     - ``tb_mont_fv``

The harness benches drive every input at random within the proof's
environment rules, which run beside the properties as concurrent
assumptions, so a bench that breaks a rule fails. ``tb_fv_qmgr`` runs the
queue-manager harness for 120,000 cycles with a reset every 30,000, ring
sizes and weights that change while both queues are idle, queue errors from
the threads' status and from failed record writes, and completion-ring
acknowledgements up to the tail. It passed with seed 1, with 3,102 grants
and 3,071 records, and with ``a_head_follows`` changed in a copy of the bind
file it fails in the first cycle after reset.

``tb_fv_cmpl`` runs the acknowledgement harness for 200,000 cycles with a
reset every 40,000, ring resets with new sizes, failed record writes,
changing interrupt settings and a driver that names the index one past the
taken or failed record in about half of its CQ_HEAD writes, and it checks
that every early case was reached. In ``make formal-qmgr`` it passed with
``SEED`` 1, 2, 3 and 7. With seed 1 it saw 10,695 records, 2,270 early
acknowledgements of a taken record, 727 in the cycle of the record's
response, 272 of a failed record and 1,140 reservations after an early
acknowledgement. With the ahead flag removed in a copy of the unit,
``a_count_follows`` and ``a_timer_runs`` fail 28 cycles after reset,
followed by ``a_timer_age``, ``a_irq_raised``, ``a_irq_low`` and the unit's
own ``a_timer_runs_with_records``.

``tb_fv_seq`` checks the end bound of each task on the pair that runs that
task's fixed public inputs. The array properties run in ``tb_mont_fv``
(section Montgomery Array).

``make formal-keystore``, ``make formal-seq``, ``make formal-qmgr`` and
``make formal-m18`` run the proofs and then the benches. The queue-manager
proof and its cover task take under a minute, and so do the ack tasks.
None of these targets is part of ``make test``.

Every task of ``make formal-seq`` was run on the committed ROM, which holds
both the subgroup check of the ECDH point and the R^2 derivation fixed by s,
with the commands and limits of the target, each in its own build folder,
three at a time beside the simulations of ``make test-seq`` at a load
average of 14 to 22 on 8 processors. The results are listed below. Every
wall time includes the front end (reading, flattening and mapping the ROM).

============== ======= ======== ============================== =========
Task           Depth   Bound    Result                         Wall time
============== ======= ======== ============================== =========
fixed          2,800   2,750    pass                           174 s
stalls         3,000   2,950    pass                           169 s
abort          1,100   1,000    pass                           152 s
bmc            26               pass                           582 s
rsa            5,150   5,100    pass                           196 s
rsa_slot       4,600   4,550    pass                           194 s
ecdsa          2,930            pass                           170 s
ecdsa_slot     1,290            pass                           135 s
ecdh           2,030            pass                           165 s
ecdh_gen       2,030            pass                           161 s
x25519         4,250            pass                           189 s
ecdsa_cut      7,700   7,650    pass                           395 s
ecdsa_slot_cut 6,050   6,000    pass                           364 s
ecdh_cut       7,050   7,000    pass                           266 s
x25519_cut     7,300   7,250    pass                           260 s
leak           1,000            fails at frame 732, as needed  137 s
============== ======= ======== ============================== =========

The pair bench ``tb_fv_seq``, run by ``make formal-seq`` after the proofs,
runs the jobs of the tasks above side by side, with random stalls in about
one cycle of four and random secrets, and checks the same properties as
concurrent assertions. It passed with seed 1 on the committed ROM and on the
ROM of the _cut tasks, and ended every job at the cycle given in the table
of depths (section Sequencer Timing Isolation), inside its end bound.

The key-store harness also states how the key store's burst registers follow
its own tracker: slot, next address and words left of a read burst, the word
in the RAM output register, and the burst kind. These relations are proved
with the rest and let abc pdr close the word-order and complete-answer
properties early. Without them the proof took 327 s to 542 s of its 600 s
limit in three runs of ``make formal-keystore`` on a shared machine, and with
them it took 24 s and 80 s in two runs.

CI Subset
=========

``make formal-ci`` is part of ``make check``. It runs every task of
``formal-keystore``, ``formal-qmgr`` and ``formal-m18``, the four DH tasks of
``formal-seq`` (bmc, stalls, abort and fixed), the benches of all four, and
the multiplier, row-step, row-bound and ``wq_queue`` tasks of
``formal-mont`` with ``tb_mont_fv``, which checks the same array properties as concurrent SVA. In
``make check`` the array test runs under coverage, so ``tb_mont_fv`` runs here
in the simulator as well. The RSA_CRT, ECC and X25519 tasks of ``formal-seq``
take 2 to 7 minutes each, and the six array tasks of ``formal-mont`` 11 to 30
minutes each, so they stay in ``make formal``. The equivalence proofs of the
mutants run in the mutant run of ``make check``.

Each task is a job of its own, run in ``FCI_JOBS`` slots that the target
keeps apart from those of the calling make: the number of processors when
the target is run alone, and three in ``make check``. In a clean-clone run of
``make check`` that shared the calling make's slots, the sequencer tasks held
them for over 20 minutes while the coverage builds waited. The longest tasks
start first. Each task keeps
its limit (``FORMAL_LIMIT``), except the sequencer tasks, which all take
``SEQ_BMC_LIMIT`` (30 minutes). In one CI run beside the simulations, the
stalls task used 249 s of processor time but ran past 600 s of wall time. The target fails when a task fails, stays undecided or runs past its
limit, once every task has run, and ``build/formal_ci/summary.txt`` lists
every task with its wall and processor time and its result (PASS, FAIL,
TIMEOUT or NOT RUN). The sequencer tasks are named one by one, so tasks
added to ``formal-seq`` later join the subset only when they are added to
``FCI_SEQ``.

The times below come from one ``make formal-ci`` run on the committed ROM
with three job slots (``FCI_JOBS=3``) on the shared build machine, at a load
average of 5 to 12 on its 8 processors. Every task passed. The processor
time is the sum over the task's processes.

==================  =========  =========  ======
Task                Wall       Processor  Result
==================  =========  =========  ======
seq-bmc             327 s      339 s      pass
seq-stalls          161 s      183 s      pass
seq-abort           135 s      157 s      pass
seq-fixed           160 s      185 s      pass
m18 (with bench)    15 s       16 s       pass
keystore            10 s       10 s       pass
qmgr-cover          7 s        8 s        pass
qmgr-prove          4 s        4 s        pass
seq-bench           10 s       30 s       pass
keystore-bench      1 s        1 s        pass
qmgr-bench          1 s        1 s        pass
mont-bench          1 s        3 s        pass
mont-sum            12 s       12 s       pass
mont-mul            13 s       13 s       pass
mont-sum_small      6 s        6 s        pass
mont-wq_queue       15 s       15 s       pass
mont-words (4)      2 to 3 s   2 to 3 s   pass
mont-exact (4)      1 s        1 s        pass
mont-low (2)        1 s        1 s        pass
==================  =========  =========  ======

The tasks took 998 s of processor time in all, and the run took about
330 s of wall time, as long as ``seq-bmc`` alone, which is within the CI
budget of 10 minutes for the subset.

The acknowledgement tasks are not in that run. In one ``make formal-qmgr``
run at a load average of 15 to 25 on the 8 processors, the task ``ack`` took
9 s of wall time and 8 s of processor time, and ``ack_cover`` 29 s and 27 s.
``make fci-task-qmgr-ack-bench``, the bench task of ``formal-ci``, took 1 s.

Limits
======

The key store stand-in always returns good parity, so the fault answer is not
covered by the proof. It does not hold data either, so the rule that a sweep
never overwrites a slot under read is left to the key store's own assertion
``a_no_sweep_under_read``. Key type and key size are checked by the key
store but are not part of the harness rule, which is about ownership. The
preparation program itself is outside the proof.

The sequencer proof is bounded, and every task but bmc fixes the public
inputs to one choice. The fixed, stalls, rsa, rsa_slot and _cut tasks cover
the whole job for all secret values. The bmc task leaves every public input
free but reaches only the setup and the first services, well before the first
window value is read at about cycle 750. It keeps its depth of 26 cycles and
its own limit of 1,800 s (``SEQ_BMC_LIMIT``), because a split would repeat
the front end of 2 to 3 minutes and the unrolling in each part. It took 582 s
in the run listed under Results.

On the committed ROM the ECDSA_SIGN and ECDH tasks end early in the third
ladder step and the X25519 task early in the fifth, so they cover two of the
256 steps of a P-192 ladder and four of the 320 steps of X25519. The ecdh
task ends inside the subgroup check, whose ladder over n holds no secret, so
only ecdh_gen reaches the ladder over d on that ROM. Each step runs the same instructions with
another bit, but the later steps and everything after the ladder are proved
only on the ROM copy of the _cut tasks, whose ladders run six steps. That
copy differs from the committed program in one LDC count and in the
addresses after it. The whole committed ECC job does not fit the machine,
because abc bmc3 held about 0.56 MB per unrolled cycle, so the 79,110 cycles
of the ECDSA task would need about 44 GB against 23 GB. The whole committed
ECC and X25519 jobs were therefore not run, and no depth between the third
ladder step and the end of the job was tried.

The RSA tasks run L = 16, where the half length equals s (two words) and the
four-bit window tables are used, so the five-bit CRT tables of L = 130 to
256 are not in the proof. ECDSA_VERIFY, MODEXP, MODRED, MODINV and
SLOT_PREP are not in the proof, and neither is the ECDH slot path. The unit models take one operation at a time.

Checks that end the job with an error status are taken as passed, so the
proof says nothing about the cycle on which a bad key, a point off the curve
or a fault is reported. It shows only that a valid key gives one timing. The
curve and the prepared constants of an ECC slot are public in the ECDSA slot
tasks. A run of ecdsa_slot with every key word secret, outside the make
target, fails at cycle 300, because the digest truncation loads its count
with LDCX from the BITLEN of n, which the slot supplies, so the count follows
the slot's curve. The specification lets the timing depend on the curve, and
the count is the same for every key of one curve.

Both harnesses were checked against faults placed in copies of the RTL. With
the owner comparison removed from the key store, ``a_word_owned`` fails in
simulation. With the generation comparison removed from its preparation rule,
``a_word_owned`` and the key store's ``a_grant_owned`` fail in simulation, and
``make test-keystore`` reports the stale-generation cases. With the bank of a window operand made to depend on the low bit of
the window value, the fixed task fails at cycle 756 and ``a_mont_public``
fails in simulation. The leak task of ``make formal-seq`` runs the ECDSA slot
job on a ROM copy with a JF on the ladder bit planted after the XSWAP of
step_ab, and it must fail. It fails at frame 732 on the committed ROM. A run
of the pair bench on an earlier ROM, outside the make target, failed on
``a_same_fetch`` at the cycle at which the proof failed on that ROM. The key store fault was not run formally, because no
request is taken before the 2,048-cycle reset sweep ends and the search did
not reach that depth within the time limit.

The acknowledgement harness changes a ring's size only right after its ring
reset, so a CQ_SIZE written while the queue is DISABLED with records still
unacknowledged is outside the proof (Known Issues, section Weaknesses). A
record counts as taken at the handshake of the unit's record channel, which
comes before the DMA issues its write address, so the driver of the harness
may acknowledge a record earlier than software can. The ports do not show
the jobs dropped after a failed record write, so the room rule and the ring
bound are not checked from a failed write until the ring reset. The queue is
in ERROR then and fetches nothing.

The array tasks cover one operation of one train on thread 0 with thread 1
idle, two PEs, a modulus entry loaded just before and no clear. Trains of two
to four operations, dependent trains, both threads at once and the sixteen-PE
ring are left to ``tb_mont``. Each array task is bounded, and its depth covers
the whole operation up to the idle cycle. The row-step tasks run at *s* = 2
and 3 only, and the row-bound tasks at every word count.

The eqy proof of M18 reads the RAM arrays as boxes behind their gated ports,
so it says nothing about the arrays themselves, which the mutant does not
touch. M26's proof holds under the harness's rule that the
first beat after reset opens a pass. The lane's beat counter keeps that rule,
but no proof shows it. The M18 setup was checked against a real difference:
applied to mutant M17, which the thread's tests kill, it fails on the
partition of ``start_r``.

The M18 proof covers thread 0 (``THREAD_ID`` = 0). Its invariant names every
register of the thread, so a register added to the thread later must be added
to it. A register left out is free in the induction step, and the proof then
fails rather than passes.
