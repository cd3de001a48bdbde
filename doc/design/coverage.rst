=================
Coverage Closure
=================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is measured by ``make coverage``, which
runs outside ``make check`` because it takes about an hour. The target runs the tests of ``make test`` with the
same generated vectors, scripts, plusargs and log checks, but with the
simulator replaced by a Verilator 5.052 build that records coverage points
(``--coverage-line --coverage-user --assert --timing``). The simulator of
``make test`` counts no coverage, so every bench is kept within what both
simulators accept.

Every unit test runs as its own make fragment defines it. The top-level test
is the exception. Its scripts are generated and compared with the committed
ones as in ``make test-top``, and each script then runs as a run of its own
(``+script=``) on one shared build of ``tb_top``. Every script starts with a
reset of the whole engine, and every script passed when run alone. The
reference model's self-test, which touches no RTL, is left to ``make test``.

Points are switched off in testbench and proof files
(``dv/coverage/coverage.vlt``), so only the RTL is counted. The data of all
runs is merged with ``verilator_coverage``, annotated under
``build/cov/annotated`` and judged by ``dv/coverage/coverage.py``, which
prints the tables of this document to ``build/cov/report.txt`` and lists every
missed line and branch in ``build/cov/missed.txt``.

Schedule
========

The coverage runs form one make graph, so they share the job slots of the
calling make, or ``COV_JOBS`` slots (the number of processors by default)
when ``make coverage`` is run alone. The build of ``tb_top`` is started first.
The sequencer and array tests, which hold the longest chains of builds and
runs, take the other slots meanwhile. Once the build is done, the top-level
scripts follow, those listed in ``COV_TOP_FIRST`` first because they run
longest, and the short unit tests fill the remaining slots.

Each file list and top module is built once (``dv/coverage/cov_run.py``) and
every run of it writes its own data file. A run is started with
``+verilator+seed+N`` in place of the simulator seed. The C++ compile of each
build takes its jobs from the same slots. The rules below keep the compile
short without changing what is measured.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Part of the build
     - Rule
   * - Benches that run long (``tb_top``, ``tb_core``, ``tb_seq``,
       ``tb_mont``, listed in ``COV_OPTIMIZE``)
     - compiled at ``-O1``
   * - Other benches
     - compiled at ``-O0``, because their compile outweighs their run
   * - C++ files that hold nothing but tasks of the bench's top module
     - compiled at ``-O0``. The script interpreter of ``tb_top`` is one
       function of about 70,000 lines that runs once per script command
   * - Verilator runtime objects
     - compiled once and copied into every later build, because they depend
       on the options alone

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
   * - the taken arm of each region test in ``ipk_seq_sb.sv`` and of the
       preparation test in ``ipk_keystore.sv``
     - the arm ends in a return, so Verilator 5.052 never counts it, as above
   * - ``default`` of the state case in ``ipk_alu_n0.sv``
     - the state register holds three states in two bits, and the default
       only returns the unused encoding to idle

Test plan cover points
======================

The cover points of the verification plan are reached by top-level scripts.
The report reads the plan's table and the log of every script run. A cover
point is met when every script named for it passed in the coverage run. A
point that is not met is judged by the scripts it misses, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Missed script
     - Effect on the point
   * - failed, and listed as a known failing case (``tb_top: NAME``)
     - unmet and listed
   * - outside the run's script list, and listed as ``cover: NAME`` in the
       known-issues list
     - unmet and listed
   * - failed otherwise, listed in the run but without a result, or not a
       committed script
     - unmet, and the target fails

A ``cover: NAME`` entry whose script passed in a run without ``LONG=1``, or
that names no committed script, also fails the target, so the list is kept
current. The scripts of the long set are outside the CI run, and the points
that need them are listed in the known-issues document with the cases that
would bring them into it.

Results
=======

The figures below come from one ``make coverage`` run on the committed tree
with three job slots on the shared build machine, with a load average of 3
to 25 on its 8 processors. In that run the unit tests of seven units (DMA,
entropy, key store, operand memory, queue manager, register ports and
thread) were left out by a fault of the schedule, which handed the graph the
list of unit tests before every fragment had been read. The fault is fixed,
and those seven tests, with the ALU lane, completion and array tests again,
ran afterwards on the same builds with their data merged into the same
report. Two of the three slots were also stopped for about 25 minutes while
the proofs ran, so the wall times of the two scripts then running are not
their run times.

The coverage per unit is listed below, with the exclusions of the previous
sections.

=========  ==============  ========  ==============  ========
Unit       Lines           %         Branches        %
=========  ==============  ========  ==============  ========
alu        257 / 257       100.0     182 / 183       99.5
cmpl       78 / 78         100.0     82 / 82         100.0
common     1 / 1           100.0     4 / 4           100.0
dma        154 / 154       100.0     147 / 148       99.3
entropy    11 / 11         100.0     16 / 16         100.0
keystore   135 / 136       99.3      75 / 77         97.4
lite       29 / 29         100.0     18 / 18         100.0
mont       539 / 540       99.8      322 / 326       98.8
opmem      74 / 74         100.0     16 / 16         100.0
qmgr       68 / 68         100.0     25 / 26         96.2
regs       241 / 241       100.0     168 / 169       99.4
seq        1887 / 1900     99.3      1655 / 1668     99.2
thread     249 / 256       97.3      256 / 269       95.2
top        3 / 3           100.0     2 / 2           100.0
total      3726 / 3748     99.4      2968 / 3004     98.8
=========  ==============  ========  ==============  ========

Of the 37 cover points of the plan, 25 were met and 12 were unmet and
listed, each for a script of the long set that is outside the run or for the
known failing cases ``ecdsa_timing`` and ``prep_faults``. All 57 top-level
scripts and every other test passed, except ``test-regs``. Its bench stopped
under Verilator with a null pointer at line 1245 of ``tb_regs.sv``, a
``wait`` on a task variable that a ``fork ... join_none`` branch writes, and
left no data, so the target failed.

The times of the builds and of the longest runs are listed below. Processor
times are the sum over each process and its children.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - Build or run
     - Wall
     - Processor
     - Note
   * - build of ``tb_top``
     - 450 s
     - 242 s
     - 9 minutes of wall time on the previous schedule
   * - builds of ``tb_core`` and ``tb_mont``
     - 282 s, 280 s
     - 161 s, 135 s
     -
   * - 13 other builds
     - 22 to 177 s
     - 28 to 131 s
     -
   * - ``tb_core`` run
     - 3,426 s
     - 2,760 s
     - second of the four sequencer runs
   * - ``tb_seq`` run
     - 1,468 s
     - 660 s
     - first of the four sequencer runs
   * - ``top_ecdsa``
     -
     - 1,068 s
     - longest top-level script
   * - ``top_ecdh``, ``top_ecdsa_timing``, ``top_ecc_slot``
     -
     - 519 s, 405 s, 275 s
     -
   * - the other 53 top-level scripts
     -
     - 1 to 212 s, 2,167 s in all
     -
   * - all 57 top-level scripts
     -
     - 4,434 s
     - about 4,200 cycles a second
   * - all builds and runs of the target
     -
     - about 9,400 s
     - 21 minutes in builds, 136 in runs

The run on this schedule took 93 minutes of wall time and the completion run
5 minutes. The target misses its budget of about 15 minutes on an idle 8
processor machine, for the reasons below, all derived from the processor
times above.

- The sequencer test runs ``tb_seq``, ``tb_core`` and both benches again on
  the feature ROM one after another, about 65 minutes of processor time in
  one chain, of which ``tb_core`` alone takes 46 minutes. The target lasts
  at least as long as this chain.
- The top-level build and ``top_ecdsa`` take about 22 minutes in a row.
- The processor time of the whole target, about 157 minutes, takes at least
  20 minutes on 8 processors.

A sample of ``top_ecdsa`` taken with ``perf`` spent about a third of its
time in Verilator's insertion of a part-select into a wide word, called
from the clocked block of ``ipk_mont_pe``, so the array's Verilator model is
the first place to look for a faster run.

Running
=======

``make coverage`` leaves the report in ``build/cov/report.txt``. Its last line
is ``coverage PASS`` or ``coverage FAIL`` with the totals and the reasons, and
the target fails with it. A test or script that fails, a build that stops, a
run that ends without its closing line or leaves no data, a missing report
section or coverage data, a stale exclusion and an unlisted unmet cover point
each fail the target. The coverage of the runs that did finish is still
merged and reported. ``LONG=1`` adds the long sets of every bench.

The report also gives the wall and processor time of every build and run and
the wall time of the whole target. Processor times are the sum over the
process and its children, so they hold on a loaded machine where wall times
do not.
