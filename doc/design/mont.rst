=================
Montgomery Array
=================

.. sectnum::

Design
======

The Montgomery array (``ipk_mont_array``) is a ring of sixteen processing
elements (``ipk_mont_pe``) shared by the two threads. Thread 0 owns the even
cycles after reset and thread 1 the odd cycles, whether or not the other
thread has work, so one thread slot is two cycles. Each PE holds two 64x64
multipliers (``ipk_mul64``, four pipeline stages each), a carry-save
compressor, a 64-bit carry-propagate adder and one context per thread. Every
thread has its own scheduler and row feeder (``ipk_mont_feed``), its own
modulus buffer and its own result writer (``ipk_mont_out``). Nothing of one
thread waits for the other, and no decision depends on an operand value.

An issue is a train of one to four independent operations of one word count
*s*. Every row of a train consumes one digit of A for each operation and runs
on one PE, one item per slot. The items of a row are, for each operation in
turn, its pre-cells followed by its *c* = *s* + 4 cells. Row *i* + 1 runs on
the next PE, *D* slots after row *i*. The PE passes each item (B word, M word,
control and the A digit of the following row) to the next PE, and it passes
the shifted partial result word by word. Row 0 takes its items from the
feeder, and the last row sends its words to the result writer.

The operations are listed below. The symbols are those of the Iwanai-PKA
architecture document, section 3 (Number representation).

========= ========== ============================ ======================================
Operation Modulus M  Quotient digit               Result written
========= ========== ============================ ======================================
MM        N^ = n0'·N low word of T + a_i·B        *s* + 3 words, congruent to
                                                  A·B·R^-1 mod N, below 2^(64(s+2)+1)
MMX       N          (low word of T + a_i·B)·n0'  *s* + 3 words, A·B·2^(-64·rows)
                                                  mod N, below N
MUL       none       0                            rows + words words, A·B
MLOAD     none       none                         modulus entry ``mod_sel``
========= ========== ============================ ======================================

Because both low words of N^ are all ones, the q·m products of cells 0 and 1
of an MM row are not formed. Their sum q·(2^128 − 1) is applied as −q at cell
0, which only clears the low word, and +q at cell 2. The quotient is then
needed from cell 2 on.

Ports
=====

The array's ports are listed below. Every port is synchronous to ``i_clk``.
Arrays are packed and indexed by thread.

.. list-table::
   :header-rows: 1
   :widths: 20 8 24 48

   * - Port
     - Dir
     - Type
     - Use
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_issue_valid``
     - in
     - [2]
     - a train is offered
   * - ``o_issue_ready``
     - out
     - [2]
     - the train is taken in this cycle if valid
   * - ``i_issue``
     - in
     - [2] ``mont_issue_t``
     - operation, sizes and register bases
   * - ``o_idle``
     - out
     - [2]
     - no train of the thread in flight, every result word written
   * - ``o_rd_valid``
     - out
     - [2][2]
     - reads of the thread's partition
   * - ``o_rd_addr``
     - out
     - [2][2][12]
     - read addresses
   * - ``i_rd_data``
     - in
     - [2][2][64]
     - read data, two cycles after the request
   * - ``o_wr_valid``
     - out
     - [2]
     - result word write
   * - ``o_wr_addr``
     - out
     - [2][12]
     - write address
   * - ``o_wr_data``
     - out
     - [2][64]
     - write data
   * - ``i_clear``
     - in
     - [2]
     - pulse, zeroes the thread's modulus buffer
   * - ``o_clear_busy``
     - out
     - [2]
     - clear running, issue held off

The parameters are ``WORD_W`` (64), ``NUM_PE`` (16, a power of two),
``MAX_WORDS`` (64) and ``LINK_DEPTH`` (16, the depth of each PE's queues, a
power of two). The proof runs with 8-bit words and two PEs.

Issue
=====

A train is taken while ``o_issue_ready`` is high. Ready is low during reset,
while the modulus buffer is cleared and while the scheduler places the
previous train, which takes three slots plus one slot per row. ``count_m1`` + 1 operations share
``op``, ``mod_sel``, ``words`` and ``rows``. Operation *m* uses
``a_base[m]``, ``b_base[m]`` and ``d_base[m]``. The fields are used as below.

========= ====================== ====================== =======================
Operation ``words``              ``rows``               A, B, D
========= ====================== ====================== =======================
MM        *s*                    *s* + 3                *s* + 3 words each
MMX       *s*                    *s* + 3, or *s* with   A *s* + 3 words, B *s*
                                 canonical inputs       words below N, D *s* + 3
MUL       words of B             words of A             D rows + words words
MLOAD     words to load          unused                 modulus from
                                                        ``a_base[0]``, n0' word
                                                        from ``b_base[0]``
========= ====================== ====================== =======================

An MM entry holds the *s* + 2 words of N^ and an MMX entry the *s* words of N.
Modulus words above the operation's word count are taken as zero, so an entry
needs no clearing between moduli. The n0' word is the low word of n0'. A train
reads its modulus entry only while its row 0 is fed, so an MLOAD issued after
it may replace the entry at once.

The array checks the following rules with assertions in simulation.

* ``b_chain`` must be 0. A dependent train takes B from the operand memory.
* A MUL train carries one operation, and its ``rows`` is at most ``words`` + 4.
  The longer factor goes in B.
* A row holds at most 240 items: ``count_m1`` + 1 times (pre-cells + *s* + 4)
  with the pre-cells of section 4. This keeps the row spacing below the PE
  queue depth. It excludes only four-operation trains above *s* = 55 (MM) or
  50 (MMX).

Row schedule
============

The pre-cells of a row form the operation's quotient digit ahead of its cells,
and the spacing *D* between row starts is the shortest that brings the
previous row's partial result in time. Both are fixed per operation as listed
below.

========= ========= ============= =============================================
Operation Pre-cells Least spacing Quotient path
========= ========= ============= =============================================
MM        1         3 slots       pre-cell multiplies a_i·b_0, adds T_0
MMX       6         8 slots       pre-cell 0 forms y = T_0 + a_i·b_0,
                                  pre-cell 3 multiplies y·n0'
MUL       0         2 slots       none
========= ========= ============= =============================================

A row has *L* = (count_m1 + 1)·(pre-cells + *s* + 4) items. The spacing is
*D* = max(least spacing, ceil(*L*/16)), so a row is done on its PE before
row *i* + 16 reaches it, and every PE-to-PE queue holds at most *D* items.
Rows start at *T*, *T* + *D*, *T* + 2*D* and so on, row *i* on PE
(*p0* + *i*) mod 16, where *p0* is the PE after the previous train's last row.

The scheduler keeps, per thread, the slot at which each PE is next free, the
slot at which the feeder is free and the slot after the thread's last result
write. The start *T* is the first slot that meets all of them and lies at
least six slots ahead. The result writes of a train start only after those of
the previous train have ended. All of these figures follow from the sizes and
the order of issue alone, so the timing of a thread never depends on operand
values or on the other thread.

Processing element
==================

A PE takes an item for a thread in that thread's cycle, either from the
feeder (row 0) or from its queue from the previous PE once the item is *D*
slots old. The item passes through the stages below.

======== ======= ==============================================================
Stage    Cycle   Work
======== ======= ==============================================================
Issue    0       operand selection for a·b and q·m, digit of the next row
Multiply 1 to 4  both products: bit rows reduced in carry-save form in stages
                 1 and 2, the final add split over stages 2 to 4
Compress 5       six words (T, two product low words, two high words of the
                 previous cell, +q of MM cell 2) to two in carry-save form
Add      6       64-bit add with the carry of the previous cell, word to the
                 next PE's queue or to the result writer
======== ======= ==============================================================

The compress stage of row *i* + 1 takes T_j in the cycle after the add stage of
row *i* has written it, which needs *D* ≥ 2. The quotient of an MM row is
formed in the compress stage of its pre-cell from the low product word and
T_0, and it reaches cell 2 in time with *D* = 3.

Feeder, modulus buffer and results
==================================

The feeder builds the items of row 0. It reads A digit *x* of an operation on
port 1 in the cycle after the thread's cycle, four slots ahead of item *x*,
and B word *j* on port 0 in the thread's cycle, two slots ahead of the item
of cell *j* (pre-cells read B word 0). Modulus words come from the thread's
modulus buffer, a single-port RAM of 4 x 128 words behind the RAM wrapper,
with four n0' registers. MLOAD reads its words on port 0 at one per slot.
``i_clear`` and reset sweep the buffer in 512 cycles.

The result writer writes MM and MUL words as they come. MUL writes word *i*
from the first cell of row *i*, one word every *D* slots, and then the high
words of the last row at one per slot. MMX keeps P and P − N of every word in
a 512 x 128 RAM until the final borrow is known, and then writes one of them,
chosen by the borrow without a branch, at one word per slot. Every write goes
through an eight-entry queue, which holds a word while a read of the same
cycle uses its bank.

Register placement rules
========================

The array reads and writes its own partition without ever waiting, and the
rules below keep its accesses in distinct banks.

* Reads never meet each other. Port 0 reads only in the thread's cycle and
  port 1 only in the other cycle.
* Writes never meet reads. A write is held in the queue for a cycle in which
  no read uses its bank.

No placement rule applies to A, B, D or the modulus source. A and B may be
the same register or share a start bank, and D may be A or B of a later
train.

A train may be issued before its sources are completely written, as long as
every word is written before the array reads it. Let *n* be the pre-cells
plus *s* + 4. Digit *x* of operation *m* is read no earlier than
10 + 2(*m*·*n* + *x*) cycles after the cycle in which the train is taken, and
B word *j* no earlier than 13 + 2(*m*·*n* + pre-cells + *j*) cycles after it.
An MLOAD reads its n0' word no earlier than 6 cycles after it is taken and
modulus word *j* no earlier than 7 + 2*j* cycles after it. An MM or MMX result of a
one-operation train is written at one word per slot after its first word. A
MUL result is written at one word every *D* slots up to word rows − 1, so a
consumer that starts on its first words can overrun it.

Performance
===========

The figures below were measured by the testbench with both threads busy.
Periods are in cycles between the last result words of consecutive trains of
one thread. A dependent train reads the previous result as A and B.

================================================= ======== ===========
Case                                              Measured Requirement
================================================= ======== ===========
2048-bit MM, independent trains, per thread       188      240
2048-bit MM, dependent, issued when word 1 of     240      none
the previous result is written
2048-bit MM, dependent, issued after the previous 306      none
train has drained
Two 1024-bit MMs in one train, dependent, issued  144      none
when word 1 is written
Row start spacing, 2048-bit MM                    6        none
================================================= ======== ===========

The architecture document estimates 164 cycles for a dependent 2048-bit chain
and 99 cycles for a CRT pair with ``b_chain``. This array starts rows three
slots apart rather than two and has no ``b_chain``, so dependent chains are
slower than that estimate.

Synthesis against the ASAP7 RVT slow-corner libraries at 2.78 ns, with the
RAM wrappers kept as black boxes, gave the results below. A clock margin of
200 ps stands for what layout adds.

=============== ========= ====== ============================================ =========
Block           Cells     Margin Latest path                                  Slack
=============== ========= ====== ============================================ =========
``ipk_mont_pe`` 57,000    none   last add of a multiplier                     +12 ps
``ipk_mont_pe`` 58,000    200 ps MM quotient add into the thread context      +45 ps
array, 16 PEs   978,000   200 ps start-time maximum in the scheduler           −185 ps
=============== ========= ====== ============================================ =========

A PE built for speed would have about 0.95 ns to spare. The miss of the
whole array comes from synthesis trading slack for area under the longer
wires of a large block. Its latest path has moved from one run to the next
between the last multiplier adds, the MMX borrow add and the scheduler, each
within about 200 ps of the period. The array's timing is therefore not yet
met.

Reset
=====

A reset drops every train in flight. The queues and pipelines of the PEs,
the scheduler, the feeder and the result writer are emptied, and no result
word is written after the reset. While ``i_rst_n`` is low, ``o_issue_ready``,
``o_rd_valid`` and ``o_wr_valid`` are low. After the release the modulus
buffers are swept (``o_clear_busy`` high for 512 cycles) before the first
train is taken.

Verification
============

``make test-mont`` runs the testbench ``tb_mont`` three times and the small
property bench ``tb_mont_fv`` once, in about a minute on an idle machine. The vectors come from
``dv/mont/gen_vectors.py`` (seed 11). It computes every expected word with
Python integers from the row recurrences and checks each against A·B·R^-1 mod
N, the bound of the result or the exact product. The vectors cover *s* = 2, 3,
4, 9, 16, 17, 32, 33 and 64 for all operations, trains of one to four
operations, both threads at once, trains back to back, corner operands (0, 1,
N − 1, X − 1 and values near X), moduli whose n0' low word is 1 or whose n0'
is 2^128 − 1, and trains of two and four operations whose results feed
one-operation trains. ``LONG=1`` adds larger trains at every size.

The testbench models both partitions with two-cycle reads and checks that the
accesses of each cycle use distinct banks. At issue it checks that MM inputs
lie below X and that MMX inputs B lie below N. It measures the figures of the
performance section and fails if the 2048-bit period exceeds 240 cycles.
After the vectors have run once, they run again and are cut by a reset while
both threads are busy. The bench checks the outputs during the reset and the
sweep after it, and then runs every vector a third time.

The three runs of ``tb_mont`` differ as listed below. Each writes a trace of
every issue, read and write with its cycle, and the make target compares the
traces of the first pass.

=========== ==================================== =========================
Run         Vectors                              Trace must equal
=========== ==================================== =========================
first       operand values from seed 1           (reference)
second      the same shapes and addresses,       the first, cycle for
            operand values from seed 2           cycle
third       the first, thread 1 removed          thread 0 of the first
=========== ==================================== =========================

``make formal-mont`` runs the SymbiYosys job ``formal/mont/mont.sby`` with
8-bit words and two PEs. Each task loads a modulus entry and runs one
operation on a symbolic odd N, n0', A and B within the input bounds. It
asserts that the operation ends within a given number of cycles, that an MMX
result P is below N and that every result P satisfies P·R ≡ A·B (mod N), with
R = 2^(8·rows) for MMX and 2^(8(s+3)) for MM. With 8-bit words X is
2^(8(s+2)+2), the same share of a word as 2^16 is of a 64-bit word. The task
``mmx_s2_exact`` states the congruence without a division, as P·2^16 (or
(P + N)·2^16) equal to A·B + Q·N with Q = A·B·n0' mod 2^16. The tasks are
listed below. Each is a bounded check of depth ``depth``, which covers the
whole operation.

============ === ==== ========== ===== ==========
Task         s   rows Ends by    Depth Result
============ === ==== ========== ===== ==========
mmx_s2       2   2    110 cycles 112   undecided
mmx_s2_exact 2   2    110 cycles 112   undecided
mmx_s2_full  2   5    158 cycles 160   not run
mm_s2        2   5    110 cycles 112   not run
mmx_s3       3   3    148 cycles 150   not run
mm_s3        3   6    137 cycles 140   not run
============ === ==== ========== ===== ==========

The solver did not decide the last step of ``mmx_s2`` or ``mmx_s2_exact``
within 45 minutes each, and an undecided proof counts as a failure. The other
tasks are larger and were not run. The arithmetic property at the end of a
deep pipeline is hard for a bit-level solver. ``tb_mont_fv`` runs the same
property on the same shapes in simulation, sixteen operand sets per shape,
and it passes.
