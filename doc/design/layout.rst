======
Layout
======

.. sectnum::

Design
======

The engine is placed and routed unit by unit with the stock
OpenROAD-flow-scripts on ASAP7. Every unit is first synthesized alone at the
slow corner (``make synth-unit``), and the flow takes that netlist through
floorplan, macro placement, power grid, placement, clock tree, global and
detailed routing and fill. All units share one set of settings
(``pnr/config.mk``) and the constraints of synthesis (``syn/ipk.sdc``). The
commands and tool versions are described in ``tools/README.rst``.

Timing is analysed at two corners, listed below. The ASAP7 RAM macros are
characterized at the typical corner only, and that model is used at both.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Corner
     - Libraries
   * - WC
     - standard cells SS, RVT (slow corner of synthesis)
   * - BC
     - standard cells FF, RVT

Timing is repaired after placement, after the clock tree and after global
routing, and hold from the clock tree on. Hold is repaired with a margin of
10 ps, because the routed wires differ from the estimate that the repair works
from.

Sign-off
========

After the flow's final report, ``pnr/signoff.tcl`` writes one sign-off report
per unit (``6_signoff.rpt``), with one figure on each line. Its keys are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Key
     - Figure
   * - ``cells``, ``macros``
     - standard cells without taps, fillers and decaps, and RAM macros
   * - ``setup WC``, ``hold WC``, ``setup BC``, ``hold BC``
     - worst slack of each check at each corner, in ps
   * - ``setup_violations``, ``hold_violations``
     - endpoints with negative slack over both corners
   * - ``slew_violations``, ``capacitance_violations``, ``fanout_violations``
     - pins over their limits
   * - ``check_setup_lines``
     - input ports without a minimum or maximum delay, output ports without
       either, and untimed endpoints
   * - ``unrouted_nets``
     - signal nets with two or more pins and no wire
   * - ``drc_markers``
     - violations that the router left in the layout

``tools/pnr_summary.py`` reads this report and the router's DRC report. It
fails a unit on a missing report or key, on a line it cannot parse, on negative
slack and on any count above zero.

Port constraints
================

A unit laid out alone has its ports timed against an ideal clock edge, while
its own registers and RAM macros are clocked through its clock tree, up to
about 145 ps late at the fast corner (the macros of the operand memory). The
minimum delays of the ports therefore split hold between neighbouring units.
An output must not change until 120 ps after the clock edge, and an input is
taken to hold that long. Units with a deep tree meet the output figure with
their registers alone, and units with a shallow one (the arbiter's reaches its
registers in about 20 ps at the slow corner) get hold buffers on their
outputs. The values are given in the synthesis document (Synthesis, section
Constraints).

Before this split, inputs had a minimum delay of 50 ps and outputs none. An
input of the operand memory then needed 146 ps of delay in front of the
address pins of a macro, whose hold time is 50 ps, and the hold repair stopped
at its limit of 3,526 buffers with 7.1 ps missing. With the split, the same
unit needs 1,901 hold buffers and meets hold by 32.6 ps.

Units and sizes
===============

The engine holds 1.36 million cells after synthesis (``make synth``), far more
than one layout run takes on the project's machines, so it is laid out unit by
unit. The operand memory, key store, queue manager, completion unit, DMA, host
and root-of-trust register ports, entropy unit, thread controller, sequencer
and ALU lane ran whole, with the parameters of the engine, and so did the
queue manager's weighted round-robin arbiter and the PE's word multiplier
(``ipk_mul64``) on their own. The DMA is the only one of them past 40,000
cells (56,891 after synthesis), and it ran whole because the flow took it in
8.8 minutes. The smaller modules inside these units (the DMA's read and write
engines, the thread's stages, the register ports' AXI4-Lite subordinate, the
sequencer's counter, decoder, train and scoreboard modules, the ALU lane's
execution stage) were laid out as part of them. The microcode ROM was not laid
out.

The PE (64,227 cells after synthesis) and the Montgomery array (1.1 million)
are past 40,000 cells, so they were laid out at reduced sizes through their
parameters, with the same settings and constraints as every other unit. The
parameters are set per unit in the layout list of ``make pnr``
(``PNR_PARAMS_ipk_mont_pe`` and ``PNR_PARAMS_ipk_mont_array``) and are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Unit
     - Parameters laid out
     - Parameters of the engine
     - Cells after synthesis
   * - ``ipk_mont_pe``
     - ``WORD_W`` = 32
     - ``WORD_W`` = 64
     - 29,668
   * - ``ipk_mont_array``
     - ``WORD_W`` = 16, ``NUM_PE`` = 4
     - ``WORD_W`` = 64, ``NUM_PE`` = 16
     - 89,898

Halving the word width of the PE shrinks its two word multipliers (12,467 cells
each at 64 bits) and its word-wide registers and adders, and leaves its
pipeline stages and queue depths as in the engine. The array keeps
``MAX_WORDS`` = 64 and ``LINK_DEPTH`` = 16, so its feed, scheduler and result
writer keep the engine's depths, and with four PEs it still runs the two lanes
of a train, the second two places after the first. Its 89,898 cells (26,927
registers) still make it the largest unit laid out. Note that the multiply and
add paths at a reduced word width are shorter than in the engine, so the slack
of a reduced unit does not bound the full-size one.

The PE was also laid out whole, at the engine's parameters, with
``make pnr-unit PNR_UNIT=ipk_mont_pe PNR_PARAMS_ipk_mont_pe=`` and
``make eq-unit EQ_UNIT=ipk_mont_pe EQ_PARAMS=``, and it passed every check
that the reduced run passed (section Results). ``make pnr`` keeps the reduced
size, which the flow takes in 4.0 minutes instead of 10.7.

The sequencer, the ALU lane, the PE and the array were being changed on this
release. They were laid out from commit f760577, which joins the sequencer at
8fd880e, the ALU lane at 90baa07 and the array with its PE at 4fdf43a. The
array there also carries the source-read report (``o_src_done``) of baceb9d.
The figures hold for that RTL alone.

Results
=======

Every unit below was laid out and checked with ``make pnr``, which runs
``make pnr-unit PNR_UNIT=unit`` and then ``make eq-unit EQ_UNIT=unit`` for each
unit in turn. The sequencer, the ALU lane, the PE and the array were run with
these two targets one unit at a time, as ``make pnr`` runs them, with
``PNR_CORES=4``. Cells are the standard cells after layout, hold buffers
included. Slack is the worst of each check at each corner, in ps, against the
2.78 ns clock. DRC counts the router's violations, and the run time is the
wall time of the flow on 3 cores (4 for the last five rows), with other jobs
sharing the machine.

.. list-table::
   :header-rows: 1
   :widths: 19 9 9 9 9 9 7 12 9

   * - Unit
     - Cells
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Minutes
   * - ``ipk_opmem``
     - 17,759
     - 33.8
     - 34.9
     - 248.6
     - 32.6
     - 0
     - equal
     - 5.0
   * - ``ipk_keystore``
     - 5,648
     - 328.5
     - 24.1
     - 396.1
     - 12.6
     - 0
     - equal
     - 3.4
   * - ``ipk_qmgr``
     - 10,164
     - 105.4
     - 40.1
     - 290.7
     - 1.5
     - 0
     - equal
     - 4.4
   * - ``ipk_wrr_arb``
     - 494
     - 81.9
     - 86.1
     - 281.5
     - 14.5
     - 0
     - equal
     - 2.7
   * - ``ipk_cmpl``
     - 33,167
     - 413.2
     - 18.7
     - 798.9
     - 5.7
     - 0
     - equal
     - 6.4
   * - ``ipk_dma``
     - 67,998
     - 692.0
     - 30.6
     - 865.4
     - 9.5
     - 0
     - equal
     - 8.8
   * - ``ipk_host_regs``
     - 25,115
     - 884.5
     - 25.3
     - 944.3
     - 6.7
     - 0
     - equal
     - 4.2
   * - ``ipk_rot_regs``
     - 7,505
     - 103.7
     - 35.8
     - 283.7
     - 6.9
     - 0
     - equal
     - 2.2
   * - ``ipk_entropy``
     - 12,457
     - 795.2
     - 18.3
     - 940.0
     - 13.0
     - 0
     - equal
     - 2.6
   * - ``ipk_thread``
     - 9,407
     - 184.8
     - 15.9
     - 331.3
     - 0.4
     - 0
     - equal
     - 2.6
   * - ``ipk_mul64``
     - 13,329
     - 193.5
     - 44.5
     - 1,231.8
     - 1.3
     - 0
     - equal
     - 3.9
   * - ``ipk_seq``
     - 26,957
     - 393.7
     - 32.2
     - 990.7
     - 5.8
     - 0
     - equal
     - 3.8
   * - ``ipk_alu``
     - 17,099
     - 309.8
     - 21.1
     - 413.2
     - 6.1
     - 0
     - equal
     - 5.6
   * - ``ipk_mont_pe`` (``WORD_W`` = 32)
     - 38,544
     - 372.8
     - 23.2
     - 970.3
     - 8.4
     - 0
     - equal
     - 4.0
   * - ``ipk_mont_pe`` (whole)
     - 84,509
     - 258.9
     - 23.1
     - 917.7
     - 8.4
     - 0
     - equal
     - 10.7
   * - ``ipk_mont_array`` (``WORD_W`` = 16, ``NUM_PE`` = 4)
     - 102,537
     - 547.0
     - 39.8
     - 1,035.7
     - 3.8
     - 0
     - equal
     - 9.2

Every net of every unit was routed, and no unit has a slew, capacitance or
fan-out violation or a port without both a minimum and a maximum delay. The
smallest hold slacks, 0.4 ps in the thread controller, 1.3 ps in the
multiplier, 1.5 ps in the queue manager and 3.8 ps in the array at the fast
corner, are below the repair margin of 10 ps, because the routed wires differ
from the estimate that the repair worked from. The multiplier has no reset, so
the reset's lines of the constraints find no port and are passed by with a
warning. The array holds 8 RAM macros, the result and modulus buffers of both
threads, and the other new units hold none.

The equivalence column covers both netlists of a unit. ``make eq-unit`` proved
the netlist of synthesis and the routed netlist each equal to the RTL, with the
RAM macros compared at their pins.

Gate-level simulation
=====================

``make test-gate`` simulates the netlist of ``make synth``, the whole engine
of 1.36 million cells, with the simulation models of the RAM macros. The cell
models act on their function alone, without timing, and every register and
RAM word starts unknown. The netlist runs under two benches, listed below,
and both passed. The target took 6.4 minutes and about 2 GB.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Bench
     - Checks
     - Result
   * - ``tb_gate`` (``dv/gate``)
     - Reset is held for 8 cycles from the unknown start. After the first two
       clock edges of reset every valid, ready, interrupt and response output
       of the host port, the root-of-trust port, the AXI4 manager port and
       the entropy port equals its reset value, and from the end of reset to
       the end of the run none is unknown. Both register ports are ready in
       the first cycle after reset, read ID, VERSION, STATUS, BUS_BUDGET,
       IRQ_STATUS, SLOT_SEL, SLOT_STATUS and a queue's SQ_BASE_LO at their
       reset values and read back what was written, and STATUS.SWEEP_BUSY
       falls after the reset sweep (about 2,700 cycles).
     - 19 passed, 0 failed
   * - ``tb_top`` (``dv/top``), scripts ``top_desc_error`` and
       ``top_irq``
     - Bus errors on descriptor fetches, with a job completed beside them
       and a doorbell taken in ERROR, then the interrupt count and timer
       thresholds. Expected values come from the reference model, and the
       cycle counts (6,162 and 12,480 from the start of the run) equal those
       of the RTL.
     - 2 passed, 0 failed

The expected register values of ``tb_gate`` are those of the specification.
The same bench passes on the RTL with ``make test-gate-rtl``. The top-level
bench's fault scripts write into RAM arrays by name, which the netlist does
not have, so on the netlist those names point at stand-in arrays
(``dv/gate/ipk_tb_gate_mem.sv``) and only scripts without fault injection
are run.

Not run
=======

The microcode ROM was not laid out, and neither was the whole engine. The array
was laid out at the reduced size of section Units and sizes only, so no routed
figure covers it at 64-bit words and sixteen PEs. No layout of the engine
checks hold across the unit boundaries or the skew between the units' clock
trees.

The netlist was simulated without timing, on two top-level scripts, and the
routed netlists of the units were not simulated. ASAP7 has no design rule
deck beyond the router's own checks, so no separate DRC was run on the GDS.

Reduced engine
==============

The whole engine (``ipk_top``) is laid out in one run at a reduced size. The
top level has a parameter ``NUM_PE`` (16 by default), which it passes to the
Montgomery array, and ``PNR_PARAMS_ipk_top`` sets it to 2 for
``make pnr-unit`` and ``make eq-unit``. The word width stays at 64 bits, so
both PEs and every other unit are those of the engine, and only fourteen PEs
and the wiring of a longer ring are missing. Two is the smallest size at which
the engine elaborates, and the array's proofs run at that size too.

The figures of synthesis are listed below. They were measured with
``make synth-unit SYN_UNIT=ipk_top SYN_PARAMS="NUM_PE=2"``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 399,146
   * - Registers
     - 98,268
   * - Area
     - 94,716 um², RAM macros included
   * - RAM macros
     - 80 (64 of the operand memories, 2 of the key store, 8 array buffers,
       6 staging buffers)
   * - Slack at the estimate
     - −10 ps, in the first PE's ``ipk_mul64`` (``upper_sum_r`` to
       ``mid_r``)

Note that the estimate misses the clock by 10 ps, so ``make synth-unit`` fails
and ``make pnr-unit PNR_UNIT=ipk_top`` stops after synthesis. The same netlist
was therefore handed to the router by the flow command that ``pnr-unit`` runs,
with ``PNR_CORES=4``. After layout the whole engine meets setup at the slow
corner by 99 ps, so the miss of the estimate did not carry over.

The engine takes the shared settings of ``pnr/config.mk`` with one exception.
Its core is 491 um square at 40% utilization, and the macro placer put every
macro without settings of its own. The first run repaired hold with the
shared 10 ps margin and missed hold at the fast corner by 1.6 ps on two
endpoints, the worst of them a write data pin of a result buffer macro of the
array, which the clock tree reaches about 300 ps after the clock pin. The
engine therefore repairs hold with a 20 ps margin (``HOLD_SLACK_MARGIN`` in
``pnr/config.mk``). The second run took
the first run's clock tree and was repeated from global routing on, so its
clock tree was repaired at 10 ps and its routing at 20 ps. A run of
``make pnr-unit`` from the start repairs both at 20 ps, and that was not run.

The results of both runs are listed below. Cells are the standard cells after
layout, hold buffers included, and slack is in ps.

.. list-table::
   :header-rows: 1
   :widths: 28 12 10 10 10 10 10 10

   * - Run
     - Cells
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
   * - Hold margin 10 ps
     - 516,338
     - 121.4
     - 33.7
     - 594.0
     - −1.6
     - 0
     - 0
   * - Hold margin 20 ps from global routing
     - 581,728
     - 99.0
     - 45.8
     - 586.4
     - 12.7
     - 0
     - 0

The second run passes every check of the sign-off report. It has no setup or
hold violation, no slew, capacitance or fan-out violation and no port without
both delays, and every net is routed. The router's two stages took
23 minutes, and the whole flow from global routing to the final report 27.

Because the engine is laid out whole, every path between two units is timed
through one clock tree, and its ports alone carry the 120 ps minimum delays
of section Port constraints. The run therefore checks hold and setup across
the unit boundaries and the skew between the units, which no unit run checks.
At the slow corner the clock tree reaches its latest registers (in an ALU
lane) 594 ps after the clock pin, and its setup skew after the clock tree was
259 ps. The clock tree stage inserted 67,388 hold buffers at 10,150
endpoints, and global routing 6,702 more at the 10 ps margin and 72,092 at
20 ps.

The first run took 58 minutes to its final report on 4 cores, with other
jobs sharing the machine, and the flow used 7.0 GB at most (detailed routing
of the second run). The GDS merge of
the first run was stopped after 7 minutes, because the machine ran short of
memory, so that run has no GDS. Note that a die of two PEs is smaller than
the engine's, so the wires between units are shorter than at sixteen PEs and
the figures do not bound the full-size engine.

Neither netlist of the engine is proved equal to the RTL. With the units'
budget of 1,200 s the check of the synthesized netlist ended without an
answer. ``make eq-unit EQ_UNIT=ipk_top`` then ran with a budget of 3,600 s on
four threads (``EQ_BUDGET_ipk_top`` and ``EQ_THREADS_ipk_top``), and its check
of the synthesized netlist was stopped after 44 minutes without an answer,
before the routed netlist was reached. Its first attempt was ended by the
machine at about 8 GB, while the layout ran beside it, and the checker then
started again with less memory. Only the units are proved equal
(section Results), and ``ipk_top`` is therefore not in the layout list of
``make pnr``.
