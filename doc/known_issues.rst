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
   * - 360 MHz for ``ipk_mont_array`` synthesized alone
     - ``make synth-unit SYN_UNIT=ipk_mont_array`` misses by 235 ps on the
       scheduler's search for the earliest start (``ipk_mont_feed``,
       ``best_r``). The whole design meets the clock by 41 ps in ``make
       synth``, which trades area differently. Four RTL fixes were made on
       this path and its neighbours, and the miss moved each time.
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
     - Rows of one MM start three slots apart and MMX rows eight, against two
       and five in the architecture. The 2,048-bit rate target is met
       regardless (236.9 cycles per product per thread in
       ``top_long_mm_rate``, 188 in ``make test-mont``, limit 240).
   * - RSA-2048 CRT within 160,000 cycles
     - Not built. At the measured 144 cycles per pair of 1,024-bit products
       the pair products alone come to about 192,000 cycles, so the array
       needs shorter row spacing and B forwarding between trains first.
   * - P-256 ECDSA signature within 150,000 cycles
     - 385,748 execute cycles on the real array and ALU lane (``make
       test-seq``, ``tb_core``), and 278,644 in the assembler's schedule. A
       ladder step takes about 1,000 cycles against about 300 planned. Its
       ten trains form four waves of dependent products, each wave waits
       about 100 cycles at s = 4 for the results of the one before and for
       the additions between them, and the lane loses banks to the array,
       which the schedule leaves out. Shorter MM rows and B forwarding are
       needed first. The squarings of the Fermat inversions and of the R^2
       derivation are the trains that could take ``chain=1``. The count from doorbell to record was not
       measured, since no top-level ECC test runs in this release.
   * - Sequencer timing proof of the ladder
     - Not done. ``formal-seq`` does not take an ECC program, so the equal
       timing of the ladder rests on the paired runs of ``make test-seq``.

Features not yet built
----------------------

The features below are specified but not built in this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Current behaviour
   * - RSA_CRT, MODINV, X25519
     - The job answers UNSUPPORTED after its descriptor checks.
   * - ECC branch of SLOT_PREP (``slot_prep_ecc``)
     - The program is in the ROM and runs in the sequencer benches from the
       feature ROM's dispatch. The shipped dispatch of SLOT_PREP on the slot
       type is not yet in the ROM, and the ECC jobs derive their constants
       themselves instead of reading the prepared area.
   * - Complete formulas for a = -3
     - The formulas for any a serve every curve. A schedule of the a = -3
       formulas came out 3 % shorter in the assembler's estimate but about
       40 % longer on the real units, so it was left out.
   * - SLOT_PREP
     - A locked slot moves from PREPARING to READY by itself one cycle later,
       and its prepared-constants area stays zero.
   * - B forwarding between trains (``b_chain``)
     - Not supported by the array; an assertion flags it, and the assembler
       never issues it.
   * - Verify-after-sign of RSA and the X25519 checks and blinding
     - Belong to the job types above.

Weaknesses
----------

The points below were found by reasoning or probes and have no failing test.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Detail
   * - MUL consumers
     - A MUL writes its low words one per D slots. The sequencer starts a
       consumer after two result words, so a consumer of a MUL with more than
       about eight rows could read words too early. The programs use MUL only
       with two rows.
   * - Key requests carry no generation
     - The key store grants any request marked as slot preparation on a
       PREPARING slot and relies on the thread never marking a host job so.
   * - Parity error during write-out
     - Once the first result write has started, words already sent stay in
       host memory and the rest go out as zeros with status FAULT.
   * - Sequencer timing proof
     - ``formal-seq`` covers DH at the smallest size with fixed public inputs
       to full depth, and with free public inputs only to depth 26.
   * - Schedule estimate of the ECC programs
     - The assembler models no bank conflicts between the ALU lane and the
       array, so its ECC estimates lie about a quarter below the counts of the
       real units, and a schedule tuned against it can run slower there.
   * - SIG_ZERO at two points
     - ECDSA_SIGN ends with SIG_ZERO after the ladder when kG is at infinity,
       and at the end when r or s is zero, so the count tells the two cases
       apart. Both need a nonce of negligible probability or a curve that
       breaks the specification's rules.
   * - Reset to outputs
     - Valid, ready and interrupt outputs are gated by ``i_rst_n`` so they are
       low in the first cycle of reset. The reset input therefore has a budget
       of 20 % of the period in ``syn/ipk.sdc``, on the ground that it comes
       from the chip's reset synchronizer.
