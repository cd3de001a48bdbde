=================
Coverage Closure
=================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is taken from the runs of ``make test``.
The runs of the coverage set (section Coverage set) are built by Verilator
5.052 with line coverage points (``--coverage-line --assert --timing``) in
place of the simulator, which counts no coverage, and every other run of
``make test`` runs once in the simulator. The runs keep the generated vectors,
scripts, seeds, plusargs and log checks of the tests, and every log is judged
by ``tools/check_sim_log.py`` under either simulator. ``make coverage``
depends on ``make test``, merges the data that the coverage runs wrote with
``verilator_coverage`` and judges it with ``dv/coverage/coverage.py``, and it
judges the cover points from the logs of every top-level script. Both are part
of ``make check``, so no case is simulated twice. With ``COV_ALL=1`` every run
of ``make test`` is a coverage run, which is the whole set.

The runs are divided between the two simulators as listed below.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Runs
     - Simulator
     - Target
   * - the coverage set (``COV_TOP_RUNS`` and ``COV_UNIT_RUNS`` in
       ``dv/coverage/unit.mk``)
     - Verilator with coverage
     - ``make test``
   * - every other run of ``make test``
     - the simulator
     - ``make test``
   * - every run of ``make test``, the array's proof bench ``tb_mont_fv``
       excepted
     - Verilator with coverage
     - ``make coverage COV_ALL=1``
   * - the proof benches (``tb_fv_seq``, ``tb_fv_keystore``, ``tb_fv_qmgr``,
       ``tb_fv_thread_m18``, ``tb_mont_fv``)
     - the simulator
     - ``make formal-ci``, ``make formal``
   * - the mutant runs
     - the simulator
     - ``make mutants``
   * - the netlist under ``tb_gate`` and ``tb_top``
     - the simulator
     - ``make test-gate``
   * - a test named on its own (``make test-alu``, ``make test-top``)
     - the simulator
     - that target

Every bench of ``make test`` runs in Verilator under ``COV_ALL=1``, so no
bench is left to the simulator for want of support. ``tb_mont_fv`` takes its
reset from a counter that its proof assumes to start at zero, so it fails
from a random initial state and runs in ``formal-ci`` only.

Coverage set
============

Verilator runs the top-level bench two to three times slower than the
simulator (section Build options), so running every test under coverage
would take ``make check`` to about 300 to 370 minutes of processor time. The
coverage set therefore holds the runs that reach the points, and the others
run in the simulator. It was chosen from the rank table of the whole set
(section Reading the report), which named 20 of 82 runs as reaching every
point that the 82 reach, in 1,841 s of their 7,934 s of processor time. The
set holds those runs less ``top_dh_large`` (908 s for nine points of its
own), the unit benches named there, the sequencer feature runs, and the
scripts and benches that joined after that table, which have no rank yet
(``store_flip``, ``x25519``, ``wq_force``, ``held_flip``,
``ed25519_formats``, ``tb_sha512``). The sequencer and array benches were not
ranked, because their runs had not ended, and they run in the simulator. The
figures of the set are therefore below those of the whole set by the points
that only ``top_dh_large``, ``tb_seq``, ``tb_core`` and ``tb_mont`` reach.
A run joins the set again when a whole-set rank table shows that it reaches
points that the set does not.

Points are switched off in testbench and proof files
(``dv/coverage/coverage.vlt``), so only the RTL is counted. The report is
written to ``build/cov/report.txt`` and every missed line and branch is listed
in ``build/cov/missed.txt``.

Builds and runs
===============

Each file list and top module is built once by ``dv/coverage/cov_run.py``,
and every run of it writes its own data file. Where several runs share a
build, the fragment compiles it first through ``sim_build``, a make macro that
does nothing under the simulator, so that no run holds a job slot while it
waits for the build. The first coverage run of each make invocation empties
the build and data folders under ``build/cov``, so a build of an earlier
tree or the data of an earlier run is never used.

A run starts with ``+verilator+seed+N`` on the seed that the simulator is
given (``SEED``, 1 by default) and with ``+verilator+rand+reset+2``, so every
variable without a reset or an initial value starts from a random value of
that seed. The benches give their own seeds in plusargs, which are passed
unchanged.

The build rules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Part of the build
     - Rule
   * - Benches that run long (``tb_top``, ``tb_core``, ``tb_seq``,
       ``tb_mont``, listed in ``COV_OPTIMIZE``)
     - C++ at ``-O1``
   * - Other benches
     - C++ at ``-O0``, because their compile outweighs their run
   * - C++ files that hold nothing but tasks of the bench's top module
     - ``-O0``. The script interpreter of ``tb_top`` is one function of about
       70,000 lines that runs once per script command
   * - Verilator runtime objects
     - compiled once and copied into every build with the time of the copy
   * - Coverage
     - line and branch points only. Toggle, expression and user points are
       not built
   * - Timing
     - ``--timing`` in every build, because every bench drives its clock
       with a delay and waits on clock edges in tasks

The long tests are split into runs that share one build, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Test
     - Runs
     - Split
   * - test-seq, ``tb_seq``
     - ``SEQ_PARTS`` (4)
     - job pairs dealt in turn to the parts by
       ``dv/coverage/split_vectors.py``
   * - test-seq, ``tb_core``
     - ``SEQ_CORE_PARTS`` (8)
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
     - those in ``TOP_FIRST`` first, because they run longest

A pair that runs with one copy idle is checked against the pair before it,
and a slot job without a slot image of its own reads the image of the pair
before it, so the splitter keeps such a pair in the part of its predecessor.

Build options
=============

Verilator ran the top-level bench two to three times slower than the
simulator. A profile of ``tb_top`` on rsa_crt_large showed about a third of
the time in the Verilator runtime's shift of wide vectors, called from the
partial-product rows of the PEs' multipliers (``ipk_mul64``), which shift
a 72-bit operand by a constant for every row.
The options below were measured on builds of ``tb_top`` and runs of
rsa_crt_large, at a load average of 25 to 45 on the 8 processors. The runs
of the earlier tree stopped at cycle 890,136 on an assertion that Verilator
mis-sampled (since rewritten), and the others ran to the end at cycle
892,110. Because the load changed the processor time by up to a fifth, each
option was run beside the one it is compared with, as the last column says.

.. list-table::
   :header-rows: 1
   :widths: 40 12 14 34

   * - C++ options of the long benches
     - Build
     - Run
     - Compared with
   * - ``-O1`` (used)
     - 285 s
     - 279 s, 322 s, 331 s
     - three windows of load
   * - ``-O2``
     - 686 s
     - 278 s
     - ``-O1`` at 279 s
   * - ``-O1 -finline-small-functions``,
       ``max-inline-insns-single=1000``
     - 258 s
     - 335 s
     - ``-O1`` at 279 s in a lighter window
   * - ``-O1 -finline-small-functions``, ``max-inline-insns-single=2000``,
       ``large-function-growth=1000``, ``inline-unit-growth=1000``
     - 426 s
     - 409 s
     - ``-O1`` at 322 s
   * - ``-O1`` without coverage points
     - 266 s
     - 270 s
     - ``-O1`` at 331 s

``-O2`` more than doubled the build and left the run as it was, because the
wide shift is a runtime function that neither level inlines. The stronger
inlining moved it into the PE functions, where the profile no longer shows
it, but the larger code ran about a quarter slower. The coverage points cost
about a fifth of the run, so Verilator without them is still about 2.4
times slower than the simulator. ``-O1`` is kept. ``--x-assign`` and
``--x-initial`` keep their defaults (``fast`` and ``unique``), because
``unique`` is what lets ``+verilator+rand+reset+2`` randomize the initial
state. Every bench needs ``--timing`` (section Builds and runs), and every
bench is built once and shared by all its runs.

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
assignments alone and the packages have no figures, while the
arms of a ``?:`` in an assignment count as branches. Assertions carry no
points, but the shadow registers that some assertions read are ordinary logic
and are counted. The limit is 90 % for each measure over the whole RTL.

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
report reads the plan's table and the log of every script of ``make
test-top``, and judges each point as listed below.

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
point with long-set scripts only is then MET, LISTED or UNMET as well. A
50-key script of the long set is judged by the comparison of its parts
(verification plan, section Running), whose log carries the script's name.

Reading the report
==================

The last line of the report is ``coverage PASS`` or ``coverage FAIL`` with
the totals and the reasons, and the target fails with it. A run that leaves
no data, a missing report section or coverage data, a stale exclusion, a
total below the limit, a file with an ``always`` block but no points (which
no run reached) and an unmet cover point that the known-issues list does
not name each fail the target. A test that fails stops ``make test``
first, so the coverage target does not run on a failed set.

The report gives the processor time of every build and run. With
``COV_RANK=1`` it adds a table of the points that each run reaches and that
no other run reaches, and a set of runs found to reach every point of all
runs: first the runs with points of their own, then, until every point is
reached, the run that adds most points per processor second. A run that the
later ones made redundant is dropped from the set again. The table shows
which runs simulate what others already reach, and it is read before a run
is shortened.

Results
=======

The figures of this release are given in the verification plan (section
Running), with the processor time of ``make check``.
