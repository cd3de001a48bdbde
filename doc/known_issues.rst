============
Known Issues
============

.. sectnum::

Open Items
==========

This list holds every failing test case, missed target, unfinished check and
feature not yet built, with its reason. A failing case is written as
``BENCH: CASE`` exactly as the bench names it, and the bench's make target
accepts that failure and no other. A case that passes again must leave the list.

Failing test cases
------------------

The cases below fail and stay in their benches.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Reason
   * - ``tb_cmpl: interrupt by timer after a partial acknowledgement``
     - The timer restarts when a CQ_HEAD write leaves records unacknowledged,
       so the interrupt comes late after a partial acknowledgement. The rule of
       the specification needs the write time of every unacknowledged record,
       up to 4,095 per queue, which the completion unit does not keep.
   * - ``tb_mont: 1024-bit MM pair chain period within 110 cycles``
     - A dependent chain of two-operation 1,024-bit MM trains takes 128
       cycles per pair with both threads busy. The last of the 19 rows
       starts 46 slots after the first, and the next train then waits about
       18 slots for the result to be written back, read and fed again,
       because the array has no B forwarding. Forwarding alone would still
       leave about 116 cycles, because the rows of the next train meet PEs
       that are busy until the wrap of the ring. Meeting the limit also needs
       each row to wait for its own PE rather than for the whole pass, or
       rows without the pre-cell.

Surviving mutants
-----------------

The planted faults below survive their unit's tests. Each is written as
``mutant: ID`` from the mutant table, and the mutant run accepts it and no
other survivor.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Mutant
     - Reason
   * - ``mutant: M18`` (``ipk_thread.sv``, reset value of ``error_r``)
     - Believed equivalent: every path from reset to the states that read
       ``error_r`` passes the grant, which clears it. A two-copy proof ran past
       its 600 s limit without an answer, and two waivers are already used
       (M06 and M26), so the row stays open until an equivalence proof
       settles it.

Missed targets and unfinished checks
------------------------------------

The targets and checks below are not met or did not finish. Each names the
make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason and best figure
   * - Hold at the fast corner in the operand-memory layout
     - ``make pnr-unit PNR_UNIT=ipk_opmem`` ends with one hold violation of
       -7.1 ps from an input to a RAM macro address pin, because the unit is
       laid out alone with ideal input timing. The whole engine has not been
       laid out.
   * - Array proof ``formal-mont``
     - The MMX task at 8-bit words, two PEs and depth 112 stayed undecided for
       50 minutes and counts as failed. The property holds in simulation
       (``tb_mont_fv`` in ``make test-mont``).
   * - Coverage target ``make coverage``
     - 98.7 % of lines and 97.5 % of branches were measured, but the target
       failed: the run took about an hour, over its budget, the sequencer's
       ``tb_core`` bench failed under Verilator through a race in the bench
       (fixed since, not yet measured again in a full run), and two cover
       points of the plan need the long set. Coverage and formal proofs are
       not yet part of the CI set.
   * - Eight reads outstanding at the top level
     - A thread reads one operand at a time, so at most six reads were seen
       outstanding in ``top_dma_stress``. The DMA alone keeps eight in flight
       (``make test-dma``).
   * - Row spacing of the array
     - MM rows start two slots apart, as in the architecture, but every MM
       row still carries a quotient pre-cell, and MMX rows start eight slots
       apart against five. Rows of a pass over the ring wait for the PEs
       together (``make test-mont``, 4 to 14 cycles apart in the 2,048-bit
       stream). The 2,048-bit rate target is met (170 cycles in ``make
       test-mont`` and 189.5 in ``top_long_mm_rate`` of ``make test-top
       LONG=1``, limit 240).
   * - RSA-2048 CRT within 160,000 cycles
     - Not built. At the measured 128 cycles per pair of 1,024-bit products
       (``make test-mont``) the pair products alone come to about 171,000
       cycles, so the array needs B forwarding and a finer PE wait first.
   * - P-256 ECDSA signature within 150,000 cycles
     - Not built.

Features not yet built
----------------------

The features below are specified but not built in this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Current behaviour
   * - RSA_CRT, MODINV, ECDSA_SIGN, ECDSA_VERIFY, ECDH, X25519
     - The job answers UNSUPPORTED after its descriptor checks.
   * - SLOT_PREP
     - A locked slot moves from PREPARING to READY by itself one cycle later,
       and its prepared-constants area stays zero.
   * - B forwarding between trains (``b_chain``)
     - Not supported by the array; an assertion flags it, and no program
       issues it. The sequencer's decode still waits for A of a chained
       train, so forwarding also needs A to be exempt there.
   * - Verify-after-sign, curve checks and scalar blinding
     - Belong to the job types above.

Weaknesses
----------

The points below were found by reasoning or probes and have no failing test.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Detail
   * - Key requests carry no generation
     - The key store grants any request marked as slot preparation on a
       PREPARING slot and relies on the thread never marking a host job so.
   * - Parity error during write-out
     - Once the first result write has started, words already sent stay in
       host memory and the rest go out as zeros with status FAULT.
   * - Sequencer timing proof
     - ``formal-seq`` covers DH at the smallest size with fixed public inputs
       to full depth, and with free public inputs only to depth 26.
   * - Reset to outputs
     - Valid, ready and interrupt outputs are gated by ``i_rst_n`` so they are
       low in the first cycle of reset. The reset input therefore has a budget
       of 20 % of the period in ``syn/ipk.sdc``, on the ground that it comes
       from the chip's reset synchronizer.
