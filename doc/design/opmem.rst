==============
Operand Memory
==============

.. sectnum::

Design
======

Each thread owns one operand memory partition (``ipk_opmem``) of 4096 words of
64 bits with one even-parity bit. The partition is built from sixteen
single-port banks of 256 words of 65 bits behind the RAM wrapper
(``ipk_ram_sp``). Word address bits 3:0 select the bank and bits 11:4 the row,
so consecutive words lie in consecutive banks.

Every cycle each bank is given to at most one request. The requests of a cycle
are compared by bank in the cycle they are made, and the bank's winner drives
the RAM in that cycle. A read's data are selected from its bank's output in the
next cycle and registered, so read data appear two cycles after the request
cycle (``OPMEM_RD_LAT``) on every port. A write is complete at the end of its
cycle, and a read of the same word in any later cycle returns the new value.
Which request wins depends only on the valid bits and the addresses, never on
data.

Two ALU reads of the same word in one cycle share the bank's read and are
both granted, so an addition of a register to itself takes as many beats as
any other addition.

An ALU write that loses its bank to the array is not refused. It is granted
and taken into a holding register of its port, one word per port, and is
written in a later cycle in which no array request takes its bank. A held
word ranks above every other ALU and thread request, so ALU and thread reads
of that bank wait until it is written and never see the old word. An array
read of a held word takes the held word instead of the RAM's output. An array
write of the same word replaces the held one, which is then dropped. A write
is refused, as before, when its port already holds a word or when the other
port holds a word of the same bank, which keeps two writes of one word in
order. The holding registers are emptied by reset and by ``i_clear``, whose
sweep would overwrite their words.

The stored parity bit is the XOR of the 64 data bits. Every returned word is
checked, and a bad word is reported one cycle after its data appear. A held
ALU word keeps the parity bit formed from the data at the ALU port in its
holding register, and that bit is written with it, so a bit that changes
while the word is held is not given fresh parity.

Ports
=====

The partition's ports are listed below. Arrays are packed.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Type
     - Use
   * - ``i_clear``
     - in
     - 1
     - pulse, starts a sweep that clears every word
   * - ``o_clear_busy``
     - out
     - 1
     - sweep running, or reset asserted
   * - ``i_arr_rd_valid``
     - in
     - [2]
     - array reads
   * - ``i_arr_rd_addr``
     - in
     - [2][12]
     - array read addresses
   * - ``o_arr_rd_data``
     - out
     - [2][64]
     - array read data, two cycles after the request
   * - ``i_arr_wr_valid``
     - in
     - 1
     - array write
   * - ``i_arr_wr_addr``
     - in
     - 12
     - array write address
   * - ``i_arr_wr_data``
     - in
     - 64
     - array write data
   * - ``i_alu_rd_valid``
     - in
     - [4]
     - ALU reads
   * - ``i_alu_rd_addr``
     - in
     - [4][12]
     - ALU read addresses
   * - ``o_alu_rd_grant``
     - out
     - [4]
     - ALU read served in this cycle
   * - ``o_alu_rd_data``
     - out
     - [4][64]
     - ALU read data, two cycles after the grant
   * - ``i_alu_wr_valid``
     - in
     - [2]
     - ALU writes, always to two different banks
   * - ``i_alu_wr_addr``
     - in
     - [2][12]
     - ALU write addresses
   * - ``i_alu_wr_data``
     - in
     - [2][64]
     - ALU write data
   * - ``o_alu_wr_grant``
     - out
     - [2]
     - ALU write done in this cycle
   * - ``i_tp_valid``
     - in
     - 1
     - thread port request
   * - ``o_tp_ready``
     - out
     - 1
     - thread port request taken in this cycle
   * - ``i_tp_we``
     - in
     - 1
     - write when high
   * - ``i_tp_addr``
     - in
     - 12
     - thread port address
   * - ``i_tp_wdata``
     - in
     - 64
     - thread port write data
   * - ``o_tp_rvalid``
     - out
     - 1
     - thread read data valid, two cycles after the handshake
   * - ``o_tp_rdata``
     - out
     - 64
     - thread read data
   * - ``o_perr``
     - out
     - 1
     - one-cycle pulse, a word with bad parity was returned
   * - ``o_perr_port``
     - out
     - ``opmem_perr_t``
     - with ``o_perr``, which port kinds returned it (array, alu, thread)

``o_tp_ready`` is computed from ``i_tp_addr`` and the other requests of the
cycle, and it does not depend on ``i_tp_valid``. Grants and ready are low while
a sweep runs and while ``i_rst_n`` is low.

Priority
========

When requests of one cycle meet in a bank, the first in the order below is
served and the others are refused for that cycle. The order is fixed.

=====  ===========================  ==========================================
Rank   Request                      Refused request
=====  ===========================  ==========================================
1      clear sweep                  every other request, all banks
2      array write                  never refused
3      array reads 0 and 1          never refused
4      held ALU writes 0 and 1      kept until the bank is free
5      ALU writes 0 and 1           held, or grant low and the ALU repeats it
6      ALU reads 0 to 3             grant low, the ALU repeats it
7      thread port                  ready low, the thread holds it
=====  ===========================  ==========================================

The array is never stalled. Its accesses of one cycle must lie in different
banks, and it must be idle while ``o_clear_busy`` is high. Both rules are
asserted. Two ALU writes of one cycle always lie in different banks, which is
asserted as well. A held word is asserted to stay unchanged until it is
written, replaced or cleared, and a port is asserted to take a word only
while it holds none.

The array's result writer, outside the partition, lets a result word wait one
cycle when an ALU request of that cycle wants the same bank and the word is
the only one in its write queue (Montgomery array design), so the ALU lane
loses a bank to the array write whenever that queue holds more.

Clear and reset
===============

A pulse on ``i_clear`` starts a sweep that writes zero with good parity to row
r of all sixteen banks in its cycle r, so the sweep takes 256 cycles and
``o_clear_busy`` is high for exactly those cycles. A pulse during a sweep
starts it again from row 0. Reset starts the same sweep. ``o_clear_busy`` is
high while ``i_rst_n`` is low and for 256 cycles after its release, and a
request in the first cycle after that is served normally.

Parity
======

A read whose 65 stored bits have odd parity raises ``o_perr`` for one cycle,
in the cycle after its data appear (three cycles after the request), with the
bit of its port kind set in ``o_perr_port``. Reads of several ports in one
cycle give one pulse with several bits set. A word written again has good
parity. The data of a bad word are returned unchanged.

A held ALU word is checked against its kept parity bit in the cycle it is
written back. A bad word raises ``o_perr`` in the next cycle with the alu bit
set, and it is written with the kept bit, so every later read of it reports
it again. An array read of a held word returns the word with the kept bit and
is checked like any other read.

A testbench can change one stored bit through the RAM model's array, which
is ``g_bank[b].u_ram.mem[row][bit]`` below the partition instance, with
b = addr[3:0], row = addr[11:4], and bit 64 for the parity bit.

Verification
============

The partition is tested by ``dv/opmem/tb_opmem.sv`` under ``make
test-opmem``. A model in the bench holds every word and its injected bit
flips, predicts each grant and ready from the priority order, the shared reads
and the holding registers, and checks every grant, ready, read word,
``o_perr``, ``o_perr_port`` and ``o_clear_busy`` in every cycle. The model
counts a held word as written when it is taken, so every later read, from the
RAM or from the holding register, must return it. ``LONG=1`` runs ten times
the random traffic.

The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - ``reset_sweep_length``
     - 256 busy cycles after the reset is released
   * - ``first_access_and_zero_fill``
     - a thread write and read in the first cycle after the sweep, then all
       4096 words read back as zero
   * - ``priority_pairs``
     - every pair of requesters on one bank in one cycle, the holding
       registers included
   * - ``random_all_banks``, ``random_four_banks``, ``random_one_bank``
     - random requests on every port, 20,000, 20,000 and 5,000 cycles
   * - ``clear_in_traffic``, ``clear_restart``
     - clear during traffic, and a second pulse 100 cycles into a sweep
   * - ``parity_injection``
     - one data or parity bit flipped, then read by an array, ALU or thread
       port, then healed by a write
   * - ``held_parity``
     - an ALU write held behind an array write and an array read of its
       bank, one data bit of the holding register inverted by the bench,
       then the report at write-back and again at a thread read, on both
       ALU ports
   * - ``reset_in_traffic``
     - reset for three cycles during random traffic, then traffic again

Results
=======

The runs below were made on the partition with the holding registers and
the shared reads. In ``make test-opmem`` the holding registers took 10,343
words, and held words lost their bank 12,586 times.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - ``make test-opmem``
     - 11 cases passed, 0 failed
   * - ``make test-opmem LONG=1``
     - 10 cases passed, 0 failed, before the held parity
   * - ``make lint`` (Verilator and slang on the whole design)
     - no warnings
   * - ``make synth-unit SYN_UNIT=ipk_opmem``, slow corner, with the kept
       parity of held words
     - 2.78 ns met with 1 ps to spare, 12,825 cells, 798 registers. The
       worst path runs from an ALU read address to an ALU read grant.

Before the holding registers, the bench passed with bench seeds 1 to 5 under
``LONG=1`` and with random register start values, and it built and passed in
Verilator 5 with assertions enabled, with every line of ``ipk_opmem`` reached.
These runs were not repeated. Synthesis with the ALU lane, the RAM banks as
black boxes, met 2.78 ns at the slow corner by the layout estimate on that
earlier partition. The path from an ALU request through the result writer's
yield and the arbitration to the ALU grant crosses three units and is timed
only by a synthesis of the whole design, which was not run on this change.
The RAM banks have not yet been mapped to the PDK's macros in synthesis, so
the path from the bank arbitration to the macro pins is timed against an
assumed macro setup only.

