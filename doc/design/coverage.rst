=================
Coverage Closure
=================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is measured by two targets. ``make
coverage`` runs the whole set, and ``make coverage-ci`` runs the CI set
(section CI set). Neither is part of ``make check`` in this release. Both run the tests
of ``make test`` with the same generated vectors, scripts, plusargs and log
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
every run of it writes its own data file. The Verilator runtime objects
depend on the options alone, so the first build compiles them while the
other builds wait, and every build then copies them in. Where several runs share a build,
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
     - compiled once and copied into every build with the time of the copy.
       A copy that kept the time of the first build was older than the new
       model's makefile, so it was compiled again in every build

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

``make coverage`` judges the points from its own runs of the scripts.
``make coverage-ci`` judges them from the logs of ``make test-top``, which
runs every default script in the simulator with the same checks, so a script
that the CI set does not run under Verilator still counts for its points.

CI set
======

``make coverage-ci`` is built to run inside ``make check``, but it stays
outside in this release, because ``make check`` would then take about an
hour on 8 processors and the target has not run to its end on this release
(section Results). The target runs under Verilator
every run of the whole set except those that ``COV_CI_LEAVE_OUT`` names
(``dv/coverage/unit.mk``), by script, unit test or part of a split test. It
judges the cover points from the logs of ``make test-top`` (section Test plan
cover points) and fails on the same conditions as ``make coverage``. Its
scripts are the ones that ``make test-top`` generated and compared, so the
reference model's self-test and the script generation run once when the two
targets run together.

A run is named in ``COV_CI_LEAVE_OUT`` only when the rank table of the whole
set's report shows that the runs kept reach every line and branch point that
it reaches, so the CI set reaches the same figures as the whole set. A run
that has no data in the whole set's last report stays in the CI set, and so
does every script or test added later. The rank table lists each run with
its processor time, the points it reaches and the points that no other run
reaches. Below it the report names a set of runs that reaches every point of
the whole set: first the runs with points of their own, then, until every
point is reached, the run that adds most points per processor second. A run
that the later ones made redundant is then dropped from the set. A part of a
split test is named by its number, which holds only for the splits of
section Schedule, so a change of ``COV_SEQ_PARTS`` or ``COV_CORE_PARTS``
needs a new rank table before the list is used again.

The runs left out of the CI set are listed below with the processor times of
this release's run of the whole set.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Processor time
     - Reason
   * - ``test-cmpl``
     - 71 s build, 6 s run
     - its 114 points are all reached by ``test-qmgr``, whose bench
       contains the completion unit
   * - ``test-entropy``, ``test-opmem``
     - 37 s and 54 s builds, 0 s and 2 s runs
     - their 23 and 51 points are all reached by the kept runs
   * - ``test-mont-main``, ``test-mont-alone``
     - 106 s, 95 s
     - their 532 and 531 points are all reached by ``test-mont-values``,
       which runs the same jobs with other operand values
   * - ``test-mont-fv``
     - 126 s build, 2 s run
     - its 489 points are all reached by ``test-mont-values``
   * - ``test-seq-bench-2``
     - 234 s
     - its 1,812 points are all reached by the other three parts of
       ``tb_seq``
   * - ``test-seq-core-1`` to ``test-seq-core-6``
     - 347 s to 771 s each, 3,138 s in all
     - their points are all reached by the kept runs
   * - top-level scripts ``ecdh``, ``ecdh_zero_entropy``, ``ecdsa_p256``,
       ``ecdsa_secp256k1``, ``ecdsa_timing``
     - 411 s to 731 s each, 2,742 s in all
     - their points are all reached by the kept runs

These runs take about 110 minutes of processor time, about a third of the
whole set. The other top-level scripts and parts of ``tb_core``, which take
most of the time, had no data yet when the list was drawn up, so each of them
stays in the CI set until a finished run of the whole set shows otherwise.

Results
=======

The whole set was started once on this release with ``make -j5 coverage``, on
the shared build machine at a load average of 12 to 44 on its 8 processors. It
had not ended after 139 minutes, when it was stopped, so this release has no
figure for the whole set. The 29 runs that had ended were merged and judged as
the target does. They reach 99.4 % of the lines and 98.9 % of the branches,
above the limit of 90 %, and leave 22 lines and 36 branches unreached. The
runs still to end can add only those. The last whole run, on the previous
release, measured 99.4 % of lines and 98.8 % of branches.

The builds of that run took the processor times below. Wall times were three
to five times longer because of the load.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Build
     - Processor time
     - Note
   * - ``tb_top``
     - 334 s
     - ``-O1``, tasks of the bench ``-O0``
   * - ``tb_core``
     - 247 s
     - ``-O1``
   * - ``tb_mont``
     - 205 s
     - ``-O1``
   * - ``tb_mont_fv``
     - 126 s
     -
   * - ``tb_seq``
     - 108 s
     - ``-O1``
   * - the other nine unit benches
     - 590 s
     - 37 s (``tb_entropy``) to 94 s (``tb_regs``) each

The Verilator runtime objects were compiled again in every build of that
run, because the copies kept an older time than the model's makefile. With
that fixed, a build of ``tb_entropy`` took 8 s against 37 s and one of
``tb_keystore`` 45 s against 69 s, a saving of about 25 s in each of the 16
builds. The unit benches other than ``tb_seq``, ``tb_core``, ``tb_mont`` and
``tb_top`` run for 0 to 22 s each, so their builds cost more than their
runs. They are already compiled at ``-O0``.

The runs that had ended took the processor times below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Run
     - Processor time
   * - ``tb_seq``, each of four parts
     - 194 s to 266 s
   * - ``tb_core``, six parts of eight
     - 347 s to 771 s
   * - ``tb_mont``, each of three runs
     - 95 s to 106 s
   * - six top-level scripts
     - 280 s to 731 s
   * - the other unit benches
     - 0 s to 22 s each

The top-level bench ran at about 2,650 cycles a second under Verilator,
against about 4,200 on the previous release. At that rate the default set,
which the verification plan puts at about 35 million cycles (section
Running), takes up to about 220 minutes of processor time. The ECC scripts
run here took fewer cycles than that plan gives, so the figure is an upper
bound. The eight parts of ``tb_core`` take about 80 minutes, and the whole
set up to about 360 with its builds. Processes that share cores and caches
run slower per processor second, so the load may account for part of the
difference from the previous release. No figure was taken on an idle
machine.

Inside ``make check`` the CI set would add the processor time of the whole set
less the runs left out above. The rest of ``make check`` takes the processor
times below. They were measured one target at a time on this release, except
where the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Part of ``make check``
     - Processor time
   * - ``lint`` and ``elab``
     - 12 s and 1 s
   * - ``test-top``
     - about 75 minutes, estimated from two of its four simulations, which
       ran 10.4 million cycles in 1,330 s (about 7,800 cycles a second)
   * - ``test-seq``, ``test-mont``
     - 886 s, 363 s
   * - the other nine unit tests
     - 21 s in all
   * - ``mutants``
     - not measured on this release, about 69 minutes by the estimate of
       the previous one, 39 of them in the three equivalence proofs
   * - ``formal-ci``
     - 1,967 s in the task summary of the last clean-clone run of ``make
       check``, 705 s of it in the longest task

Without coverage these parts add up to about 200 minutes, 25 minutes on 8
processors, which agrees with the 1,504 s of the last clean-clone run. With
the CI set at up to about 250 minutes, ``make check`` needs up to about 450
minutes of processor time, about 56 minutes on 8 processors with every slot
busy,
against the half hour that it aims at. The longest chain of jobs is shorter:
the build of ``tb_top`` and then the longest script kept (``dh_large``, about
18 minutes here) take about 25 minutes, so the processor time bounds the
run. ``make check`` with the coverage target inside was started once on this
release and stopped after 22 minutes, before its end, with no failure until
then. In it the builds of ``tb_alu``, ``tb_dma``, ``tb_qmgr`` and
``tb_keystore`` took 33 s to 49 s against 57 s to 69 s in the whole set's
run, with the runtime objects compiled once.

Running
=======

``make coverage`` leaves the report in ``build/cov/report.txt`` and ``make
coverage-ci`` in ``build/cov_ci/report.txt``. The last line is ``coverage
PASS`` or ``coverage FAIL`` with the totals and the reasons, and the target
fails with it. A test or script that fails, a build that stops, a
run that ends without its closing line or leaves no data, a missing report
section or coverage data, a stale exclusion and an unmet cover point that the
known-issues list does not name each fail the target. The coverage of the
runs that did finish is still merged and reported. ``LONG=1`` adds the long
sets of every bench.

The report also gives the wall and processor time of every build and run and
the wall time of the whole target, and that of ``make coverage`` adds the
rank table (section CI set). Processor times are the sum over the
process and its children, so a loaded machine changes them far less than
wall times.
