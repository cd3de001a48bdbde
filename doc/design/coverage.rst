=================
Coverage Closure
=================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is measured by ``make coverage``. The
target runs every test of ``make test`` as its own make fragment defines it,
with the same generated vectors, scripts, plusargs and log checks, but with the
simulator replaced by a Verilator 5.052 build that records coverage points
(``--coverage-line --coverage-user --assert --timing``). The simulator of
``make test`` counts no coverage, so every bench is kept within what both
simulators accept.

Each file list and top module is built once (``dv/coverage/cov_run.py``) and
every run of it writes its own data file. A run is started with
``+verilator+seed+N`` in place of the simulator seed. Points are switched off in
testbench and proof files (``dv/coverage/coverage.vlt``), so only the RTL is
counted. The data of all runs is merged with ``verilator_coverage``, annotated
under ``build/cov/annotated`` and judged by ``dv/coverage/coverage.py``, which
prints the tables of this document to ``build/cov/report.txt`` and lists every
missed line and branch in ``build/cov/missed.txt``.

The C++ of each bench is compiled without optimization, except for the benches
that run long (``tb_top``, ``tb_core``, ``tb_seq`` and ``tb_mont``, listed in
``COV_OPTIMIZE``), because for the others the compile time outweighs the run.
Their tests are started first. The test runs share ``COV_JOBS`` job slots (3
by default), and the compiles join the same slots.

Counting
========

The counts of one point are summed over all instances and runs before it is
judged, so a line inside a generate loop or in both threads' copies of a unit
counts once. Only files directly under ``rtl/`` are counted. The microcode ROM
that the sequencer feature runs assemble from bench programs lies outside
``rtl/`` and is not counted, while the rest of the RTL in those runs is.

The two measures are defined as follows.

=========  ====================================================================
Measure    Definition
=========  ====================================================================
Line       A source line inside the span of at least one line point (statement
           block, case item, ``else`` or ``else if`` arm). It is covered when
           every line point that spans it was reached at least once
Branch     Each arm of an ``if`` (the ``else`` arm counts even where it is not
           written), each arm of a ``?:`` operator and each case item,
           ``default`` included. A case without ``default`` has no implicit
           arm
=========  ====================================================================

Continuous assignments carry no line point, so a file of instances and
assignments alone (``ipk_top.sv``) and the packages have no figures, while the
arms of a ``?:`` in an assignment count as branches. Assertions carry no
points, but the shadow registers that some assertions read are ordinary logic
and are counted. The limit is 90% for each measure over the whole RTL.

Exclusions
==========

An exclusion in ``dv/coverage/exclusions.txt`` names a file, a regular
expression and a reason. Every line of the file that the expression finds is
left out, with all points on it, and ``*`` leaves out the whole file. An entry
that matches no line fails the report, so a stale entry cannot hide a later
line.

The exclusions in force are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lines
     - Reason
   * - case items whose statement is ``return`` in ``ipk_seq.sv``,
       ``ipk_seq_count.sv`` and ``ipk_seq_decode.sv``, and the window arm of
       ``operand_mask``, which ends in a return
     - Verilator 5.052 places the count of such an item after the return, so
       it is never counted although the item runs. A small function that
       returns from its case items shows this on its own. The line of the
       function itself is counted
   * - ``default`` of the state case in ``ipk_alu_n0.sv``
     - the state register holds three states in two bits, and the default
       only returns the unused encoding to idle

Results
=======

The figures below come from one ``make coverage`` run on the committed tree
with two job slots, before the sequencer bench was added to ``COV_OPTIMIZE``
and with the exclusions of the previous section. Three tests failed in that
run, and the coverage of every run that finished is included.

=============  ====================  ========================================
Test           Result                Cause
=============  ====================  ========================================
test-top       failed                regs_reset, regs_access, reset_traffic,
                                     irq and reset_busy failed, as they did
                                     in the simulator on the same tree
test-thread    failed                two deadline cases, as in the simulator
test-seq       failed                ``tb_core`` ended the first MODMUL with
                                     OPERAND_RANGE and ran into its watchdog,
                                     while the simulator passes it, so the
                                     feature runs did not start
other tests    passed
=============  ====================  ========================================

The coverage per unit is listed below.

=========  ==============  ========  ==============  ========
Unit       Lines           %         Branches        %
=========  ==============  ========  ==============  ========
alu        246 / 246       100.0     174 / 175       99.4
cmpl       64 / 64         100.0     79 / 80         98.8
common     1 / 1           100.0     4 / 4           100.0
dma        150 / 150       100.0     138 / 138       100.0
entropy    11 / 11         100.0     16 / 16         100.0
keystore   78 / 79         98.7      52 / 54         96.3
mont       396 / 397       99.7      232 / 234       99.1
opmem      74 / 74         100.0     16 / 16         100.0
qmgr       68 / 68         100.0     25 / 26         96.2
regs       294 / 294       100.0     195 / 195       100.0
seq        611 / 631       96.8      432 / 455       94.9
thread     181 / 188       96.3      228 / 239       95.4
total      2174 / 2203     98.7      1591 / 1632     97.5
=========  ==============  ========  ==============  ========

Without exclusions the totals are 97.4% of lines and 95.6% of branches. The
files with the lowest branch figures are listed below with what they miss.

======================  ========  ==============================================
File                    Branches  Missed
======================  ========  ==============================================
``ipk_mul64.sv``        83.3%     the zero arm of ``tree_carry``, which the fixed
                                  tree size never selects
``ipk_seq_decode.sv``   85.7%     register-pair and E-1 addressing and chained
                                  products, which the feature runs reach
``ipk_seq_sb.sv``       91.3%     the early start of two-operation trains, also
                                  a feature-run case
``ipk_wrr_arb.sv``      91.7%     a grant to a queue of weight 0
``ipk_seq.sv``          91.8%     the WAIT, JF and LDSWAP controls and the
                                  train paths
``ipk_thread_svc.sv``   92.8%     a discard while a store is open or draining,
                                  and stalls of the read and key requests
======================  ========  ==============================================

The microcode ROM (``ipk_ucode_rom.sv``) is counted like the rest, so its
case items show which microcode words ran. The eight words of the four-bit
window loop over X (addresses 166 to 173) were not fetched.

The run took 61 minutes of wall time on a machine that carried other work.
The top-level build took 9 minutes and its run 20, and the failing
``tb_core`` run took 39 minutes to reach its watchdog. The builds took 36
minutes and the runs 81 minutes of wall time in all. A trial with ``-O2`` gave
the top-level bench no faster run than ``-O1``.

Test plan cover points
======================

The cover points of the verification plan are reached by top-level scripts.
The report reads the plan's table and the top-level log. A cover point is met
when every script named for it passed in the coverage run, and unmet when one
of them failed, was listed but printed no result, or is not among the
committed scripts (``dv/tests/cases``). It is partly met, or not run, when
some or all of its scripts are committed but outside the run's script list
(the long set, which runs with ``LONG=1``). Without a top-level script list
every cover point is unmet. An unmet cover point fails the target, and the
others are listed with the scripts that were not run.

In the run of the previous section 12 of the 17 cover points were met. Two
were unmet because regs_reset, reset_traffic and reset_busy failed (reset with
both threads busy, and reset in the middle of register traffic). Three rely
on the long set and were partly met or not run: the large moduli, equal
cycle counts at 2,048 bits and the 2,048-bit Montgomery product rate.

Running
=======

``make coverage`` leaves the report in ``build/cov/report.txt``. Its last line
is ``coverage PASS`` or ``coverage FAIL`` with the totals and the reasons, and
the target fails with it. A test that fails, a build that stops or a run that
ends without its closing line fails the target, and its first error lines are
shown in the report. The coverage of the runs that did finish is still merged
and reported. ``LONG=1`` runs the long sets of every bench.
