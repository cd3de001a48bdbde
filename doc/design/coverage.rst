=================
Coverage Closure
=================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is measured by ``make coverage``, which
runs outside ``make check`` (section Results). The target runs the tests of
``make test`` with the same generated vectors, scripts, plusargs and log
checks, but with the simulator replaced by a Verilator 5.052 build that
records coverage points (``--coverage-line --coverage-user --assert
--timing``). The simulator of ``make test`` counts no coverage, so every bench
is kept within what both simulators accept.

Every unit test runs as its own make fragment defines it. The top-level test
is the exception. Its scripts are generated and compared with the committed
ones as in ``make test-top``, and each script then runs as a run of its own
(``+script=``) on one shared build of ``tb_top``. Every script starts with a
reset of the whole engine. The reference model's self-test, which touches no
RTL, is left to ``make test``.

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
when ``make coverage`` is run alone. The sequencer and array tests start
first, then the build of ``tb_top``, while the top-level scripts are written
again and compared with the committed ones. Once both are done, the scripts
run, those listed in ``COV_TOP_FIRST`` first because they run longest, and
the short unit tests fill the remaining slots.

Each file list and top module is built once (``dv/coverage/cov_run.py``) and
every run of it writes its own data file. Where several runs share a build,
the fragment compiles it first through ``sim_build``, a make macro that does
nothing under the simulator, which compiles as it runs, so that no run holds
a job slot while it waits for the build. The long tests are split as listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Test
     - Runs
     - Split
   * - test-seq, ``tb_seq``
     - ``COV_SEQ_PARTS`` (4)
     - job pairs dealt in turn to the parts by
       ``dv/coverage/split_vectors.py``
   * - test-seq, ``tb_core``
     - ``COV_CORE_PARTS`` (8)
     - the same
   * - test-seq, feature programs
     - 2
     - ``tb_seq`` and ``tb_core`` on the feature ROM side by side
   * - test-mont
     - 4
     - the main, values, alone and ``tb_mont_fv`` runs side by side, the
       trace comparison after them
   * - test-top
     - one per script
     - the ECDSA script in one part per curve

A pair that runs with one copy idle is checked against the pair before it,
and a slot job without a slot image of its own reads the image of the pair
before it, so the splitter keeps such a pair in the part of its predecessor.
A run is started with ``+verilator+seed+N`` in place of the simulator seed.
The C++ compile of each build takes its jobs from the same slots. The rules
below keep the compile short without changing what is measured.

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
The plan names for each point the scripts of the default set that reach it
and, apart, the scripts of the long set that reach it at full size. The
report reads the plan's table and the log of every script run, and judges
each point as listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Scripts named for the point
     - State
     - Effect
   * - every default script passed
     - MET
     - met
   * - a default script failed, and the known-issues list names it as a
       failing case (``tb_top: NAME``)
     - LISTED
     - unmet and listed
   * - a default script failed otherwise, has no result, or is not a
       committed script
     - UNMET
     - the target fails
   * - no default script, long-set scripts only
     - LONG
     - reached only by the long set, named so in the report

With ``LONG=1`` the long-set scripts are judged with the default ones, and a
point with long-set scripts only is then MET, LISTED or UNMET as well. Only
the equal counts over 50 keys and the RSA-2048 and P-256 cycle limits need
their full-size scripts. Every other point has a default script of CI size.

Results
=======

The whole target was last run to its end on the previous release, where it
measured 99.4 % of lines and 98.8 % of branches in about 157 minutes of
processor time, 21 of them in builds and 136 in runs. ``tb_core`` alone took
46 minutes in one run, and the 57 top-level scripts 74 minutes at about 4,200
cycles a second. On this release the target was run in pieces and once from
a clean clone as part of ``make check``, on the shared build machine with a
load average of 25 to 39 on its 8 processors. Wall times there are four to
ten times the processor times, so only processor times are used below.

The pieces run with ``make coverage``'s own commands took the times below.

.. list-table::
   :header-rows: 1
   :widths: 46 16 16 22

   * - Build or run
     - Wall
     - Processor
     - Note
   * - build of ``tb_seq``
     - 399 s
     - 89 s
     - 894 s wall in the clean-clone run
   * - build of ``tb_core``
     - 831 s
     - 235 s
     -
   * - build of ``tb_top``
     - 622 s
     - 280 s
     -
   * - builds of ``tb_alu`` and ``tb_cmpl``
     - 164 s, 217 s
     - 51 s, 69 s
     -
   * - ``tb_seq``, one of four parts (68 job pairs)
     - 373 s
     - 156 s
     - 660 s for the whole set before the split
   * - ``tb_core``, one of eight parts (31 job pairs)
     - 873 s
     - 375 s
     - 2,760 s for the whole set before the split
   * - ``top_dh_small``, ``top_modexp_small``
     - 91 s, 67 s
     - 55 s, 36 s
     -

The default set of top-level scripts grew by about 11.9 million cycles in
this release (verification plan, section Running), which is about 47 minutes
at the rate above. The whole target therefore takes about 205 minutes of
processor time, at least 26 minutes on 8 idle processors. With the splits the
longest chain is the build of ``tb_top`` and the longest script
(``dh_large``, 3.1 million cycles, about 12 minutes), about 17 minutes, so the
processor time bounds the target. These are estimates from the figures
above, and the whole target was not timed on an idle machine.

``make coverage`` stays outside ``make check``. Inside it, the CI set would
need the coverage target's 205 minutes, about 25 minutes for ``make
formal-ci``, 39 minutes for the three equivalence proofs of the mutant run
and about 30 minutes for the mutants' own tests and the lint and elaboration
checks, about 300 minutes of processor time in all. That is 38 minutes on 8
processors with every slot busy, and the serial steps (script check, builds,
merge and report) and the last long runs add to it, so the set would take
about 45 minutes or more against its aim of 30. The run from a clean clone,
started with coverage inside ``make check``, showed a further cost: the
sequencer tasks of ``make formal-ci`` held the shared job slots for over 20
minutes while the coverage builds waited, so ``make formal-ci`` now runs in
slots of its own. That run was stopped after 58 minutes, once ``make
formal-ci`` had failed on time-outs of its sequencer tasks, with three of its
coverage builds done, so it gave no coverage figures.

The report classifies the 43 cover points of the plan as follows. Four are
reached only by the long set, as the known-issues list names them. The P-256
limit of 150,000 cycles was unmet when the report was made, because
``ecdsa_timing`` failed as a known case. The script has met the limit since
the changes to the ladder step, and the report was not made again. Every other point names default scripts. Those added in
this release passed when they were run one at a time (verification plan,
section Running), and the whole set was not run under coverage for this
document. A reduced run of the target with two scripts and two unit tests
showed the report's states MET, UNMET and LONG as this section describes.

Running
=======

``make coverage`` leaves the report in ``build/cov/report.txt``. Its last line
is ``coverage PASS`` or ``coverage FAIL`` with the totals and the reasons, and
the target fails with it. A test or script that fails, a build that stops, a
run that ends without its closing line or leaves no data, a missing report
section or coverage data, a stale exclusion and an unmet cover point that the
known-issues list does not name each fail the target. The coverage of the
runs that did finish is still merged and reported. ``LONG=1`` adds the long
sets of every bench.

The report also gives the wall and processor time of every build and run and
the wall time of the whole target. Processor times are the sum over the
process and its children, so they hold on a loaded machine where wall times
do not.
