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
included, on one microcode ROM. Both start the smallest DH job (16-byte
modulus, s = 2) with equal job parameters. Each copy has its own models of the
ALU lane, the array and the thread services, whose timing depends only on the
issued operation and on pacing inputs shared by the two copies. The ALU model
takes one operation at a time and writes two words a cycle for every pass of
the operation. The array model takes one train at a time and writes one result
word a cycle after one cycle of latency. Blocking services end one cycle after
they are taken.

A secret bit is kept for every scoreboard register. It is set by a load of the
exponent or a half-length key part, by a key read and by entropy, and every
ALU or array result inherits it from its sources (SEL also from the flag). The
flag and window value seen by a copy come from one shared input when the
operation that produced them read only public registers, and from a separate
input for each copy otherwise. The secrets are therefore free and independent
in the two copies.

On every cycle the two copies must show the same ROM address, the same valid
on each issue port, the same public fields of each issued operation (opcode,
word and row counts, train size, chain bit, modulus entry, width, immediate
and the bank of every operand address), the same service request and the same
job end. Full operand addresses are not compared, because a window value
chooses a table entry. The three tasks listed below differ in the public
inputs.

======= ========================================================================
Task    Public inputs
======= ========================================================================
fixed   no stalls, 1-byte exponent, 128-bit modulus, public checks pass
stalls  unit stalls from a shared LFSR (about one cycle in four), 16-byte
        exponent, 64-bit modulus, public checks pass
abort   as fixed, with an abort at cycle 900, during the exponentiation
bmc     all free: stalls, abort, exponent length 1 to 16, public flags, and
        modulus bit length 1 to 128 as returned by BITLEN
======= ========================================================================

In the fixed and stalls tasks the job must also end before cycle 2,450 and
2,650, so the depth covers the whole job including SYS_END. In the abort task
the idle acknowledge must come before cycle 1,000.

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
job and has no queue error waiting to be reported. The properties and their lemmas are listed in the queue manager's own
document.

Results
=======

The results below were obtained with SymbiYosys on the committed RTL. Every
run is limited to 10 minutes, and a time-out or an undecided result fails the
make target. The simulation assertions are the same properties written as
concurrent SVA in bind files, run by random benches in the simulator.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 16 10 24

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Simulation assertion
   * - Key words only for an owned, open request, from its slot, in order
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_word_owned``, ``a_word_counted``, ``a_word_from_slot``, ``a_word_quiet``
   * - Grants and constants words only for an owned host read or the slot's
       own preparation job in PREPARING under the current generation
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_put_owned`` (bench), ``a_grant_owned``, ``a_put_owned`` and
       ``a_write_owned_area`` (key store)
   * - READY only at the own preparation job's OK end under its generation
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_ready_by_prep``, ``a_run_in_preparing``
   * - Burst registers of the key store follow the harness tracker
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_dut_tracked``, ``a_dut_echo``, ``a_dut_held``, ``a_dut_kind``
   * - Successful answer only after every word of an owned request
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_ok_complete``, ``a_done_held``
   * - One request per port, and a burst under way runs to its end
     - key store
     - abc pdr
     - unbounded
     - pass
     - ``a_one_request``, ``a_burst_runs``
   * - Same fetch, issue and job end with different secrets (fixed)
     - sequencer
     - abc bmc3
     - 2,500 cycles (whole job)
     - pass
     - ``a_same_fetch``, ``a_same_issue``, ``a_alu_public``, ``a_mont_public``, ``a_sys_public``, ``a_same_end``
   * - The same (stalls)
     - sequencer
     - abc bmc3
     - 2,700 cycles (whole job)
     - pass
     - as above
   * - The same, with the abort and its idle acknowledge (abort)
     - sequencer
     - abc bmc3
     - 1,100 cycles (to idle)
     - pass
     - as above
   * - The same (bmc, free public inputs)
     - sequencer
     - smtbmc yices
     - 26 cycles
     - pass
     - as above
   * - No job lost, duplicated or completed out of order, and no ring reset
       with a job held (2 queues, rings of 2 to 4 entries)
     - queue manager and completion unit
     - smtbmc yices
     - unbounded (k-induction, depth 4)
     - pass
     - ``a_retire_in_order``, ``a_every_reservation_once``, ``a_reset_idle``

``make formal-keystore`` and ``make formal-seq`` run the proofs and then the
benches, and ``make formal-qmgr`` runs the queue-manager proof and its cover
task in under a minute. None of these targets is part of ``make test``.

The key-store harness also states how the key store's burst registers follow
its own tracker: slot, next address and words left of a read burst, the word
in the RAM output register, and the burst kind. These relations are proved
with the rest and let abc pdr close the word-order and complete-answer
properties early. Without them the proof took 327 s to 542 s of its 600 s
limit in three runs of ``make formal-keystore`` on a shared machine, and with
them it took 24 s and 80 s in two runs.

Limits
======

The key store stand-in always returns good parity, so the fault answer is not
covered by the proof. It does not hold data either, so the rule that a sweep
never overwrites a slot under read is left to the key store's own assertion
``a_no_sweep_under_read``. Key type and key size are checked by the key
store but are not part of the harness rule, which is about ownership. The
preparation program itself is outside the proof.

The sequencer proof is bounded. The fixed and stalls tasks cover the whole
job for all secret values, but for one choice of public inputs each. The bmc
task leaves every public input free but reaches only the setup and the first
services, well before the first window value is read at about cycle 750.
The unit models take one operation at a time, and only the DH program at
s = 2 is run. RSA_CRT, MODINV, SLOT_PREP and the ECC programs are not in the
proof, because the smallest RSA_CRT job lasts about 21,000 cycles and an ECC
job over 100,000, so the second window value, the half working length and the
ladder's swap are covered only by the two-copy checks of the sequencer
benches. With the larger ROM and 128 register ids the bmc task took 634 s
with abc bmc3 on a loaded machine, over the 600 s limit, and 413 s with
smtbmc and yices, which it now uses. With the ECC programs also in the ROM it
took 581 s in ``make formal-seq`` on a loaded machine, close to the limit.
Its window table is complete before the first window value is read, so a
scoreboard that waited only on the chosen entry would not change
the timing of this program, and that hazard is not exercised here.

Both harnesses were checked against faults placed in copies of the RTL. With
the owner comparison removed from the key store, ``a_word_owned`` fails in
simulation. With the generation comparison removed from its preparation rule,
``a_word_owned`` and the key store's ``a_grant_owned`` fail in simulation, and
``make test-keystore`` reports the stale-generation cases. With the bank of a window operand made to depend on the low bit of
the window value, the fixed task fails at cycle 756 and ``a_mont_public``
fails in simulation. The key store fault was not run formally, because no
request is taken before the 2,048-cycle reset sweep ends and the search did
not reach that depth within the time limit.
