=========
Synthesis
=========

.. sectnum::

Design
======

The engine is synthesized flat at the slow corner of ASAP7 (SS, RVT standard
cells) against one clock of 2.777 ns (360.1 MHz). Every unit is also
synthesized alone with the same constraints, so that a unit's own paths can be
judged before the top level is assembled. The commands, options and tool versions are
described in ``tools/README.rst``.

Slack is taken from the synthesis result, which times the netlist with
estimated wires, an estimated clock tree and buffers at the ports. Hold is not
timed in synthesis and is left to layout.

Constraints
===========

The constraints in ``syn/ipk.sdc`` are listed below. Every port but the clock
is timed, and no timing exception is set.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 2777 ps
     - ``i_clk`` (``core_clk``)
   * - Clock uncertainty, setup
     - 100 ps
     - ``core_clk``
   * - Clock uncertainty, hold
     - 20 ps
     - ``core_clk``
   * - Input delay, maximum
     - 1110.8 ps
     - every input but ``i_clk`` and ``i_rst_n``
   * - Input delay, maximum
     - 555.4 ps
     - ``i_rst_n``
   * - Input delay, minimum
     - 120 ps
     - every input but ``i_clk``
   * - Output delay, maximum
     - 1110.8 ps
     - every output
   * - Output delay, minimum
     - −120 ps
     - every output

The period is the longest whole number of picoseconds that gives 360 MHz,
which needs 2,777.78 ps or less. Data ports get 40% of the period on each
side. The reset gets 20%, the budget of a register output, because it comes
from the reset synchronizer of the chip and not through logic of a
neighbouring block. Every valid, ready and interrupt output is gated by the
reset in the same cycle, as the interface requires, so the reset reaches the
outputs through one gate. With 40% on the reset, these paths missed the clock
at the top level by 160 ps.

The port budgets hold for a unit synthesized alone as well, so a path from an
input of a unit to one of its outputs has 455.4 ps. Such paths are shorter at
the top level, where the neighbouring unit launches or captures them in a
register.

The minimum delays split hold between neighbouring units. An output must not
change until 120 ps after the clock edge, and an input is taken to hold that
long. Synthesis does not time hold, so they act in layout alone (Layout,
section Port constraints).

RAM macros
==========

Synthesis defines ``IPK_RAM_MACROS``, and the RAM wrapper (``ipk_ram_sp``) then
builds every array of more than 4,096 bits from the ASAP7 fakeram macros
listed in ``syn/ram_macros.txt``. Smaller arrays, and every array in
simulation and in formal proofs, use the wrapper's register model. The macros
are single-port and have no write mask, so a word is always written whole and
unused columns are written with zero. An array deeper than its macro is split
into rows, and a register loaded on each read selects the row whose output is
returned.

The arrays of the engine and their macros are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 14 22 14 22

   * - Array
     - Words x bits
     - Macro
     - Macros
     - Instances
   * - Operand memory bank
     - 128 x 65
     - ``fakeram7_128x64``, parity bit in registers
     - 1 column
     - 32 per thread
   * - Key store
     - 2048 x 65
     - ``fakeram7_2048x39``
     - 2 columns
     - 1
   * - Array result buffer
     - 512 x 128
     - ``fakeram_256x128``
     - 2 rows
     - 1 per thread
   * - Array modulus buffer
     - 512 x 64
     - ``fakeram_256x64``
     - 2 rows
     - 1 per thread
   * - Result staging buffer
     - 64 x 65
     - ``fakeram_64x22``
     - 3 columns
     - 1 per thread
   * - DMA read buffer bank
     - 32 x 128
     - registers
     -
     - 2 per read context

The wrapper returns read data one cycle after a read and holds them until the
next read. A macro must therefore keep its output through idle and write
cycles. The simulation models in ``syn/models`` behave that way, and a real
memory compiler must be configured to match, or the wrapper needs a holding
register. The fakeram Liberty models are characterized at the typical corner
only (218 ps from clock to data), and synthesis uses them unchanged beside the
slow-corner cells.

Results
=======

Synthesis
---------

The figures below come from ``make synth-unit`` for the units (all of them in
turn with ``make synth-units``) and ``make synth`` for the top level, at high
effort. The top level, the completion unit, the thread controller, the
root-of-trust port, the sequencer and the microcode ROM were synthesized on
the RTL of this release (the top level and the completion unit on a tree
that differs from it in two assertions only), and the other units on an
earlier tree. Areas are in square micrometres and
include the RAM macros. Slack is the worst setup slack of the synthesis
estimate at the slow corner, against the 2.777 ns clock.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 12 36

   * - Unit
     - Cells
     - Area
     - Slack (ps)
     - Target
   * - ``ipk_host_regs``
     - 16,700
     - 1,968
     - 68
     - ``make synth-unit SYN_UNIT=ipk_host_regs``
   * - ``ipk_rot_regs``
     - 4,108
     - 521
     - 4
     - ``make synth-unit SYN_UNIT=ipk_rot_regs``
   * - ``ipk_qmgr``
     - 5,392
     - 605
     - 2
     - ``make synth-unit SYN_UNIT=ipk_qmgr``
   * - ``ipk_cmpl``
     - 24,918
     - 3,461
     - 1
     - ``make synth-unit SYN_UNIT=ipk_cmpl``
   * - ``ipk_dma``
     - 57,704
     - 9,071
     - 14
     - ``make synth-unit SYN_UNIT=ipk_dma``
   * - ``ipk_wrr_arb``
     - 289
     - 26
     - 3
     - ``make synth-unit SYN_UNIT=ipk_wrr_arb``
   * - ``ipk_keystore``
     - 3,507
     - 7,063
     - 11
     - ``make synth-unit SYN_UNIT=ipk_keystore``
   * - ``ipk_entropy``
     - 11,365
     - 1,832
     - 1
     - ``make synth-unit SYN_UNIT=ipk_entropy``
   * - ``ipk_thread``
     - 6,345
     - 1,029
     - 2
     - ``make synth-unit SYN_UNIT=ipk_thread``
   * - ``ipk_seq``
     - 24,895
     - 2,872
     - 2
     - ``make synth-unit SYN_UNIT=ipk_seq``
   * - ``ipk_alu``
     - 30,442
     - 4,198
     - 5
     - ``make synth-unit SYN_UNIT=ipk_alu``
   * - ``ipk_opmem``
     - 44,551
     - 15,832
     - 7
     - ``make synth-unit SYN_UNIT=ipk_opmem``
   * - ``ipk_mul64``
     - 12,469
     - 1,667
     - 8
     - ``make synth-unit SYN_UNIT=ipk_mul64``
   * - ``ipk_mont_pe``
     - 64,249
     - 9,577
     - 8
     - ``make synth-unit SYN_UNIT=ipk_mont_pe``
   * - ``ipk_mont_array``
     - 1,137,563
     - 172,429
     - 11
     - ``make synth-unit SYN_UNIT=ipk_mont_array``
   * - ``ipk_ucode_rom``
     - 12,532
     - 960
     - 2
     - ``make synth-unit SYN_UNIT=ipk_ucode_rom``
   * - ``ipk_top``
     - 1,483,671
     - 245,961
     - 44
     - ``make synth``

A unit that is synthesized alone sees the 40% port budgets on its own ports,
so its figure is a bound for paths that start or end at those ports. The
estimate leaves the clock to the netlist and trades spare time for area, so a
small positive slack is the usual result of a met clock. Two runs of the ALU
lane on nearly equal RTL once differed by 14 ps, which is the spread to expect
between such runs of a unit. At the top level, runs on the same RTL of the
ALU lane have given its add stage (``head_prep_r`` to ``u_exec.a_sum01_r``)
2 ps and at least 14 ps of slack.

The top level holds 349,679 registers. Its latest paths are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - Start
     - End
   * - 44
     - ``u_mont_array.g_pe[5].u_pe.pipe_thread_r``
     - ``u_mont_array.g_pe[5].u_pe.o_qlink_word``
   * - 46
     - ``u_mont_array.g_pe[3].u_pe.pipe_thread_r``
     - ``u_mont_array.g_pe[3].u_pe.o_qlink_word``
   * - 99
     - ``i_rst_n``
     - ``o_axi_wvalid``

The PE paths run from the thread select of the last multiplier stage to the
quotient word passed to the next PE.

The array alone meets the clock by 11 ps, on the quotient multiplier of PE 7
(``u_mul_qm``, ``high_sum_r`` to ``product_r``), with the quotient of the next
row (``o_qlink_word``) at 28 ps. The add stage of each PE takes its cell 0
test from a register loaded with the item (``acc_idx_zero_r``), because the
index compare in front of the carry-propagate add made the array miss by 6 ps
on the row carry. Runs of nearly equal array RTL have ranged from −75 ps to
+97 ps, with the latest path moving between the multiplier adds, the quotient
of the next row and the result writer. The paths below head the timing report
of the array netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Start
     - End
   * - ``u_feed.u_sched.cand_r``
     - ``u_feed.u_sched.group_r``, through the group maxima of the candidates
   * - ``u_out.u_wq.addr_r``
     - ``u_out.u_wq.cand_data_r`` and ``u_out.u_wq.cand_addr_r``, through the
       search for the oldest word whose bank is free
   * - ``u_feed.u_sched.write_term_r``
     - ``u_feed.u_sched.best_r``, through the maximum of the group terms

The timing report of the netlist with ideal clocks and unrepaired wires
(``TOP.paths``) is more pessimistic than the estimate, because it drives each
wide select from a single gate. For the array alone it lists up to 503 ps of
negative slack, on the group maxima of the scheduler. At the top level it
lists up to 509 ps on the add stage of the ALU lanes (``a_sum01_r`` and
``a_sum11_r``), 409 ps on the array's scheduler and write queue, 390 ps on
the packing queues of the DMA read contexts (``u_ctx.pk_q_r``), and less on
the DMA's write engine and the SHA-512 core of the ALU lane. The DMA and the
ALU lane meet the clock by wide margins when laid out alone (Layout, section
Results), so the estimate is the figure that is judged. For the ALU lane
alone the report lists 312 ps of negative slack on the add stage.

Layout and equivalence
----------------------

The layouts of the units, the equivalence of their netlists with the RTL and
the simulation of the engine netlist are given in the layout document
(Layout, sections Results and Gate-level simulation).

Not run
-------

The RAM wrapper relies on each macro holding its read data between reads,
which the models in ``syn/models`` assume and nothing checks.
