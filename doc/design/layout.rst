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
routing, and hold from the clock tree on. The last repair works from the wires
of global routing, while the final figures are timed on the parasitics
extracted from the detailed routes. The routed hold slack at the fast corner
came out up to 11 ps below the repair's own figure. Hold is therefore repaired
with a margin of 25 ps (``HOLD_SLACK_MARGIN``), so that every routed unit keeps
at least 10 ps. The root-of-trust register port is the one exception (section
Hold margin).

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
about 204 ps late at the fast corner (the registers of the operand memory). The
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
at its limit of 3,526 buffers with 7.1 ps missing. With the split, and the
repair margin of 10 ps used then, the same unit needed 1,901 hold buffers and
met hold by 32.6 ps.

Units and sizes
===============

The engine holds 1.48 million cells after synthesis (``make synth``), far more
than one layout run takes on the project's machines, so it is laid out unit by
unit. The operand memory, key store, queue manager, completion unit, DMA, host
and root-of-trust register ports, entropy unit, thread controller, sequencer,
microcode ROM and ALU lane ran whole, with the parameters of the engine, and
so did the queue manager's weighted round-robin arbiter and the PE's word
multiplier (``ipk_mul64``) on their own. The DMA and the operand memory are
the only ones of them past 40,000 cells (57,704 and 44,551 after synthesis),
and they ran whole because the flow took them in 1.7 and 4.5 minutes. The
smaller modules inside these units (the DMA's read and write engines, the
thread's stages, the register ports' AXI4-Lite subordinate, the sequencer's
counter, decoder, train and scoreboard modules, the ALU lane's execution
stage) were laid out as part of them.

The microcode ROM (``ipk_ucode_rom``) is instantiated in the top level beside
the two sequencers, which reach it only through their ports ``o_rom_addr`` and
``i_rom_data``. The sequencer's netlist keeps these as ports and holds no ROM
logic (24,895 cells after synthesis), so its layout does not cover the ROM. The
ROM is therefore a unit of its own in ``make pnr``, with both read ports, and
holds 12,532 cells after synthesis, 198 of them registers. It has no reset.

The PE (64,249 cells after synthesis) and the Montgomery array (1.1 million)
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
     - 29,650
   * - ``ipk_mont_array``
     - ``WORD_W`` = 16, ``NUM_PE`` = 4
     - ``WORD_W`` = 64, ``NUM_PE`` = 16
     - 92,865

Halving the word width of the PE shrinks its two word multipliers (12,467 cells
each at 64 bits) and its word-wide registers and adders, and leaves its
pipeline stages and queue depths as in the engine. The array keeps
``MAX_WORDS`` = 64 and ``LINK_DEPTH`` = 16, so its feed, scheduler and result
writer keep the engine's depths, and with four PEs it still runs the two lanes
of a train, the second two places after the first. Its 92,865 cells (27,137
registers) still make it the largest unit laid out. Note that the multiply and
add paths at a reduced word width are shorter than in the engine, so the slack
of a reduced unit does not bound the full-size one.

The PE was also laid out whole, at the engine's parameters, with
``make pnr-unit PNR_UNIT=ipk_mont_pe PNR_PARAMS_ipk_mont_pe=`` and
``make eq-unit EQ_UNIT=ipk_mont_pe EQ_PARAMS=``, and it passed every check
that the reduced run passed (section Results). ``make pnr`` keeps the reduced
size, which the flow takes in 2.2 minutes instead of 3.0.

Results
=======

Every unit below was laid out with ``make pnr-unit PNR_UNIT=unit`` and then
checked with ``make eq-unit EQ_UNIT=unit EQ_NEED_ROUTED=1``, the two steps that
``make pnr`` runs for each unit in turn, with the settings of this release
and against the 2.777 ns clock. The units were run one at a time rather than
through ``make pnr`` itself. The thread controller, the root-of-trust port,
the sequencer and the microcode ROM were laid out on the RTL of this release,
and the completion unit on a tree whose RTL differs from it in two assertions
only. The other units were laid out on an earlier tree whose synthesized
logic for them is the same, as the DMA differs from it in assertions alone. Cells are
the standard cells after layout, hold buffers included. Slack is the worst of
each check at each corner, in ps. DRC counts the router's violations, and
the run time is the wall time of the flow on 2 cores, with other jobs loading
the machine to a load average of between about 2 and 45.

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
     - 63,269
     - 35.4
     - 41.4
     - 244.9
     - 25.2
     - 0
     - equal
     - 4.5
   * - ``ipk_keystore``
     - 5,692
     - 298.7
     - 47.1
     - 381.7
     - 23.5
     - 0
     - equal
     - 0.7
   * - ``ipk_wrr_arb``
     - 497
     - 34.2
     - 87.7
     - 255.6
     - 28.3
     - 0
     - equal
     - 0.6
   * - ``ipk_qmgr``
     - 10,739
     - 133.9
     - 57.2
     - 298.6
     - 15.9
     - 0
     - equal
     - 0.7
   * - ``ipk_cmpl``
     - 37,698
     - 405.7
     - 41.5
     - 769.7
     - 12.8
     - 0
     - equal
     - 1.4
   * - ``ipk_dma``
     - 87,242
     - 712.2
     - 48.4
     - 864.7
     - 24.6
     - 0
     - equal
     - 1.7
   * - ``ipk_host_regs``
     - 26,432
     - 816.5
     - 41.8
     - 918.9
     - 18.8
     - 0
     - equal
     - 0.9
   * - ``ipk_rot_regs``
     - 7,721
     - 126.6
     - 32.4
     - 298.3
     - 7.4
     - 0
     - equal
     - 0.9
   * - ``ipk_entropy``
     - 16,660
     - 718.5
     - 28.7
     - 908.4
     - 20.2
     - 0
     - equal
     - 0.7
   * - ``ipk_thread``
     - 11,110
     - 210.7
     - 43.0
     - 342.3
     - 13.0
     - 0
     - equal
     - 1.1
   * - ``ipk_mul64``
     - 13,679
     - 240.3
     - 45.3
     - 1,229.9
     - 16.7
     - 0
     - equal
     - 0.6
   * - ``ipk_seq``
     - 29,714
     - 487.7
     - 39.5
     - 1,041.6
     - 20.1
     - 0
     - equal
     - 1.4
   * - ``ipk_ucode_rom``
     - 14,581
     - 497.0
     - 94.4
     - 1,068.8
     - 17.0
     - 0
     - equal
     - 0.9
   * - ``ipk_alu``
     - 39,523
     - 236.4
     - 46.5
     - 369.8
     - 21.6
     - 0
     - equal
     - 1.6
   * - ``ipk_mont_pe`` (``WORD_W`` = 32)
     - 43,565
     - 347.1
     - 37.7
     - 963.1
     - 18.3
     - 0
     - equal
     - 2.2
   * - ``ipk_mont_pe`` (whole)
     - 88,601
     - 247.9
     - 32.1
     - 931.1
     - 21.4
     - 0
     - equal
     - 3.0
   * - ``ipk_mont_array`` (``WORD_W`` = 16, ``NUM_PE`` = 4)
     - 131,456
     - 164.4
     - 38.7
     - 313.9
     - 19.1
     - 0
     - equal
     - 4.0

Every net of every unit was routed, and no unit has a setup or hold violation,
a slew, capacitance or fan-out violation or a port without both a minimum and
a maximum delay. Apart from the root-of-trust port, every unit keeps at least
12.8 ps of hold slack at the fast corner (section Hold margin). The multiplier
and the ROM have no reset, so the reset's lines of the constraints find no
port and are passed by with a warning. RAM macros are placed in the operand
memory (32, one per bank), the key store (2), the thread controller (3, the
columns of its result staging buffer) and the array (8, the result and
modulus buffers of both threads).

The equivalence column covers both netlists of a unit. ``make eq-unit`` proved
the netlist of synthesis and the routed netlist each equal to the RTL, with the
RAM macros compared at their pins.

Operand memory
==============

The operand memory holds 32 macros and 4,096 parity registers, and it is the
one unit whose layout needed a change of its RTL and of its settings. Three
runs were made with ``make pnr-unit PNR_UNIT=ipk_opmem`` against a clock of
2.78 ns, and their figures are listed below. Slack is in ps. The first two
ran at a load average of about 45 and the last at about 25, so their times
are not comparable.

.. list-table::
   :header-rows: 1
   :widths: 34 11 9 9 9 9 9 10

   * - Run
     - Cells
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Minutes
   * - Parity registers written in the request cycle, 40%
     - 67,811
     - 48.1
     - −327.7
     - 249.4
     - −142.0
     - 0
     - 13.6
   * - Registered port, 40%
     - 64,618
     - 26.1
     - 33.6
     - 238.2
     - 25.2
     - 0
     - 45.8
   * - Registered port, 55%
     - 62,607
     - 39.5
     - 45.4
     - 252.1
     - 25.1
     - 0
     - 6.1

In the first run the clock tree reached the latest registers 486 ps after the
clock pin at the slow corner. The paths
from the input ports through the bank arbitration into the write enables of
the parity registers needed hold buffers that their setup slack could not
take, and the hold repair stopped at its buffer limit twice (9,934 and 11,637
buffers), leaving 1,123 endpoints short. The wrapper now registers the port
of its parity registers, so the arbitration drives only 10 registers per
bank. The second run met hold and setup but left one pin 1.6 ps over its
slew limit (an output buffer of the unit). ``pnr/config.mk`` therefore gives
the operand memory 55% utilization, which makes its core 174 um wide in
place of 202 um. The third run passes every check, with 9,502 hold buffers
inserted by the repairs. Its clock tree reaches the macros after 155 ps and
the latest registers after 363 ps at the slow corner, and after 90 ps and
204 ps at the fast corner.

Hold margin
===========

With the earlier repair margin of 10 ps, the routed hold slack at the fast
corner ended under 10 ps in most units. The units below were laid out at
both margins against a clock of 2.78 ns, and the table gives their cells after
layout and their hold slack at the fast corner in ps.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Unit
     - Cells, 10 ps
     - Hold BC, 10 ps
     - Cells, 25 ps
     - Hold BC, 25 ps
   * - ``ipk_seq``
     - 26,957
     - 5.8
     - 29,607
     - 20.4
   * - ``ipk_ucode_rom``
     - 13,595
     - 5.0
     - 13,931
     - 19.8
   * - ``ipk_alu``
     - 17,099
     - 6.1
     - 20,343
     - 17.1
   * - ``ipk_mont_pe`` (``WORD_W`` = 32)
     - 38,544
     - 8.4
     - 41,798
     - 17.7
   * - ``ipk_mont_array`` (``WORD_W`` = 16, ``NUM_PE`` = 4)
     - 104,049
     - 6.3
     - 127,458
     - 18.9
   * - ``ipk_rot_regs``
     - 7,505
     - 6.9
     - 7,868
     - −25.3

The larger margin is paid for in hold buffers, most of them on the ports,
whose minimum delays ask for 120 ps. The array grows by 22 % and the other
units by 2 % to 19 %. Setup slack at the slow corner falls by up to 44 ps (ALU
lane) and stays above 57 ps in every unit.

The root-of-trust register port drives 864 outputs (slot metadata, owner tags
and key-store writes) from a clock tree that reaches its registers in about
45 ps at the fast corner, so every output needs hold buffers. With a 25 ps
margin the repair reaches its buffer limit after the clock tree (1,139
buffers) and again after global routing (1,367), and leaves the unit 25.3 ps
short. ``pnr/config.mk`` therefore gives this unit a margin of 15 ps. The
repair after the clock tree still stops at its limit (1,154 buffers), and the
one after global routing stays within it (1,130 buffers). The unit then meets
hold by 7.4 ps at the fast corner, under the 10 ps that every other unit
keeps.

Gate-level simulation
=====================

``make test-gate`` simulates the netlist of ``make synth``, the whole engine
of 1.48 million cells, with the simulation models of the RAM macros. The cell
models act on their function alone, without timing, and every register and
RAM word starts unknown. The netlist runs under two benches, listed below,
and both passed on the netlist of ``make synth`` from a tree whose RTL
differs from this one in two assertions of the completion unit only. The
target took 3.1 minutes on that netlist.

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
       cycle counts (6,576 and 13,313 from the start of the run) equal those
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

The engine was laid out whole only with two PEs (section Reduced engine).
The array was laid out alone
at the reduced size of section Units and sizes, so no routed figure covers
it at 64-bit words and sixteen PEs, and no layout checks hold across the unit
boundaries or the skew between the units' clock trees at that size.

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
``make synth-unit SYN_UNIT=ipk_top SYN_PARAMS="NUM_PE=2"`` against the
2.777 ns clock, and the layout of this section was timed against the same
clock. The runs of this section were made on a tree whose RTL differs from
this one in two assertions of the completion unit only.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 521,536
   * - Registers
     - 115,033
   * - Area
     - 106,624 um², RAM macros included
   * - RAM macros
     - 80 (64 of the operand memories, 2 of the key store, 8 array buffers,
       6 staging buffers)
   * - Slack at the estimate
     - 8 ps, in thread 1's sequencer (``x_r[10]`` to ``x_r[158]``)

The engine takes the shared settings of ``pnr/config.mk`` with one exception.
Its core is 491 um square at 40% utilization, and the macro placer put every
macro without settings of its own. With the shared 10 ps margin an earlier
layout missed hold at the fast corner by 1.6 ps on two endpoints, the worst
of them a write data pin of a result buffer macro of the array, which the
clock tree reaches about 300 ps after the clock pin. The engine therefore
repairs hold with a 20 ps margin (``HOLD_SLACK_MARGIN`` in
``pnr/config.mk``), after the clock tree and after global routing alike.

The result of ``make pnr-unit PNR_UNIT=ipk_top`` is listed below. Cells are
the standard cells after layout, hold buffers included, and slack is in ps.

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
   * - Hold margin 20 ps
     - 714,085
     - 84.6
     - 44.5
     - 577.6
     - 14.5
     - 0
     - 0

The run passes every check of the sign-off report. It has no setup or hold
violation, no slew, capacitance or fan-out violation and no port without
both delays, every net is routed, and the GDS was written. The flow took
26.6 minutes on 2 cores at a load average of 7 to 27, 7.7 of them in the
router's two stages, and used 7.4 GB at most.

Because the engine is laid out whole, every path between two units is timed
through one clock tree, and its ports alone carry the 120 ps minimum delays
of section Port constraints. The run therefore checks hold and setup across
the unit boundaries and the skew between the units, which no unit run checks.
The clock tree reaches the registers from 393 to 692 ps after the clock
pin, with a skew of 298.7 ps. The clock tree stage inserted 120,304 hold
buffers, and global routing 22,005 more. Note that a die of two PEs is
smaller than the engine's, so the wires between units are shorter than at
sixteen PEs and the figures do not bound the full-size engine.

``make eq-unit EQ_UNIT=ipk_top EQ_NEED_ROUTED=1`` proved the synthesized
and the routed netlist of the engine equal to the RTL, in 9.5 and 8.5
minutes on two threads (``EQ_THREADS``), using 9.4 GB at most. The engine
is not in the layout list of ``make pnr``, which lays out the units.
