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
   * - ``tb_top: unsupported``
     - The X25519 job of the script now completes with status OK and 32
       result bytes, where the script from the reference model expects
       UNSUPPORTED, and the UNSUPPORTED jobs report ``exec_cycles`` of 1
       where the script expects 0. The case fails in the same way without the
       overlapped loads (11 errors either way), so the reference model and
       the scripts have to follow the X25519 program and the count rule for
       UNSUPPORTED.
   * - ``tb_top: queues_isolation``
     - RSA_CRT jobs on their own slots end with UNSUPPORTED, because the
       RSA_CRT program is not built, while the script expects OK with 64
       result bytes. The case fails in the same way without the overlapped
       loads (29 errors either way).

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
     - Not built.

Features not yet built
----------------------

The features below are specified but not built in this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Current behaviour
   * - RSA_CRT, MODINV, ECDSA_SIGN, ECDSA_VERIFY, ECDH
     - The job answers UNSUPPORTED after its descriptor checks.
   * - Slot preparation program
     - LOCK starts a preparation job that runs a stub program ending OK, so
       the slot becomes READY with its prepared-constants area zero. The job,
       its dispatch, the constants write service and the access rules are
       built.
   * - X25519 in the reference model and the top-level tests
     - The sequencer runs X25519, but the reference model still answers
       UNSUPPORTED for it, so no top-level test checks an X25519 result or its
       counts. The script ``top_unsupported`` still expects UNSUPPORTED for
       its X25519 job and still passes, because it ends about 3,000 cycles
       after its doorbell, long before an X25519 job can finish, so that
       job's record is never checked.
   * - B forwarding between trains (``b_chain``)
     - Not supported by the array; an assertion flags it, and the assembler
       never issues it.
   * - Verify-after-sign, curve checks and scalar blinding of RSA_CRT and
       the Weierstrass curves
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
   * - Parity error in the staging RAM during write-out
     - A bit that flips in the staging RAM after its word was checked on the
       way in is found only when the word is read for the write channel. The
       words already sent stay in host memory and the rest go out as zeros,
       with status FAULT. Operand-memory parity errors end the job before the
       first write.
   * - Computation before SYS_EXEC
     - A SYS_LOAD completes when the DMA takes its command, and its words
       land later. The thread holds every other request until all loaded
       words are written, but the sequencer does not wait for them, so an
       ALU or array instruction placed between the loads and SYS_EXEC could
       read a register that is still loading. No program has one, and the
       assembler does not check for it.
   * - SYS_KPUT in the sequencer
     - The sequencer does not yet count SYS_KPUT among its blocking requests,
       so a program could change the register a constants write is still
       reading. The thread completes SYS_KPUT with ``o_sys_done`` already.
   * - Job grants during another thread's clear
     - The queue manager makes no decision while either thread clears its
       partition after a job, which is stricter than the definition of a free
       thread in the specification. The top-level scripts depend on this
       timing.
   * - Sequencer timing proof
     - ``formal-seq`` covers DH at the smallest size with fixed public inputs
       to full depth, and with free public inputs only to depth 26.
   * - X25519 faults in the scalar path
     - A fault that changes the clamped scalar, the blinding product t·h, its
       Gray code or a swap bit gives a consistent ladder for another scalar,
       which the x-only check cannot see. A wrong choice of h with a valid
       symbol would do the same. Only a disturbed symbol is caught.
   * - X25519 faults in the core testbench
     - Only the behavioral array model can corrupt a result word, so the
       forced ladder faults run in ``tb_seq`` and not in ``tb_core``.
   * - Reset to outputs
     - Valid, ready and interrupt outputs are gated by ``i_rst_n`` so they are
       low in the first cycle of reset. The reset input therefore has a budget
       of 20 % of the period in ``syn/ipk.sdc``, on the ground that it comes
       from the chip's reset synchronizer.
