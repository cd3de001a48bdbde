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

The stored parity bit is the XOR of the 64 data bits. Every returned word is
checked, and a bad word is reported one cycle after its data appear.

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
4      ALU writes 0 and 1           grant low, the ALU repeats it
5      ALU reads 0 to 3             grant low, the ALU repeats it
6      thread port                  ready low, the thread holds it
=====  ===========================  ==========================================

The array is never stalled. Its accesses of one cycle must lie in different
banks, and it must be idle while ``o_clear_busy`` is high. Both rules are
asserted. Two ALU writes of one cycle always lie in different banks, which is
asserted as well.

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

A testbench can change one stored bit through the RAM model's array, which
is ``g_bank[b].u_ram.mem[row][bit]`` below the partition instance, with
b = addr[3:0], row = addr[11:4], and bit 64 for the parity bit.

Verification
============

The partition is tested by ``dv/opmem/tb_opmem.sv`` under ``make
test-opmem``. A model in the bench holds every word and its injected bit
flips, predicts each grant and ready from the priority order, and checks every
grant, ready, read word, ``o_perr``, ``o_perr_port`` and ``o_clear_busy`` in
every cycle. ``LONG=1`` runs ten times the random traffic.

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
     - every pair of requesters on one bank in one cycle
   * - ``random_all_banks``, ``random_four_banks``, ``random_one_bank``
     - random requests on every port, 20,000, 20,000 and 5,000 cycles
   * - ``clear_in_traffic``, ``clear_restart``
     - clear during traffic, and a second pulse 100 cycles into a sweep
   * - ``parity_injection``
     - one data or parity bit flipped, then read by an array, ALU or thread
       port, then healed by a write
   * - ``reset_in_traffic``
     - reset for three cycles during random traffic, then traffic again

Results
=======

The runs below were made on the partition at its current state. The bench
also builds and passes in Verilator 5 with assertions enabled, and every line
of ``ipk_opmem`` is reached.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - ``make test-opmem``
     - 10 cases passed, 0 failed
   * - ``make test-opmem LONG=1``, bench seeds 1 to 5
     - 10 cases passed, 0 failed, in every run
   * - the simulator with random register start values
     - 10 cases passed, 0 failed
   * - synthesis with the ALU lane, RAM banks as black boxes, slow corner
     - 2.78 ns met by the layout estimate

The RAM banks have not yet been mapped to the PDK's macros in synthesis, so
the path from the bank arbitration to the macro pins is timed against an
assumed macro setup only.

