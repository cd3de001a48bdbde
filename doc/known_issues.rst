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
   * - ``tb_top: ecdsa_timing``
     - The P-256 signatures take 369,044 to 369,504 cycles from the doorbell
       write to the record in host memory, against the limit of 150,000 that
       the script checks. Their counts are equal across the ten jobs, so only
       the limit fails (see the P-256 row below).
   * - ``tb_top: long_rsa_latency``
     - In the LONG set. RSA-2048 CRT with an inline key takes 165,887 cycles
       from the doorbell to the record, over the limit of 160,000 (see the
       RSA-2048 row below). The slot key's 156,996 cycles meet it.
   * - ``tb_top: long_rsa_crt_timing``
     - In the LONG set. Its fifty RSA-2048 jobs with inline keys keep equal
       counts (exec 164,200, total 165,885) but take 165,899 to 166,360
       cycles from the doorbell to the record, over the limit of 160,000 that
       the script checks.
   * - ``tb_top: long_ecdsa_timing_p256``
     - In the LONG set. Its P-256 signatures take about 372,000 cycles each,
       over the limit of 150,000 that the script checks (see the P-256 row
       below).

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
     - The array tasks (MMX with *s* rows and MM at *s* = 2 and 3, MMX with
       *s* + 3 rows at *s* = 2), the multiplier and the exact, low-word and
       word-product row-step tasks pass. The bound of the row sum
       (``sum_s2``) is proved for every column, but its last step, which adds
       T and compares the sum with 2^8·(B + M), stayed undecided, and the
       other three ``sum`` tasks were not run. ``mmx_s3_full`` was not run.
       The target therefore fails. The bounds hold in simulation
       (``tb_mont_fv`` in ``make test-mont``).
   * - Coverage target ``make coverage``
     - 98.7 % of lines and 97.5 % of branches were measured, but the target
       failed: the run took about an hour, over its budget, the sequencer's
       ``tb_core`` bench failed under Verilator through a race in the bench
       (fixed since, not yet measured again in a full run), and two cover
       points of the plan need the long set. Coverage and formal proofs are
       not yet part of the CI set.
   * - MMX row spacing of the array
     - MMX rows start eight slots apart against five in the architecture,
       because the n0' multiply of the quotient follows T_0 of the previous
       row (Montgomery array design, section Quotient loop). MM rows start
       two slots apart, each row waits only for its own PE, and every MM row
       still carries a quotient pre-cell. The 2,048-bit rate target is met
       (160 cycles in ``make test-mont``, limit 240).
   * - RSA-2048 CRT within 160,000 cycles
     - ``make test-seq`` measured 163,278 execute cycles with an inline key
       and 156,195 with a slot key (``tb_core``), with verify-after-sign.
       From the doorbell to the record, ``long_rsa_latency`` of ``make
       test-top LONG=1`` gave 165,887 cycles with an inline key and 156,996
       with a slot key before that check, so only the slot key meets the
       limit. The exponentiation runs 1,308 dependent products per half, and
       the two halves go as alternating one-operation trains. A program that
       issues both halves as one two-operation train per product, with
       ``chain=1`` on every squaring and on the window product (B the
       accumulator, A the table entry), was run on ``tb_core``. All its
       RSA_CRT jobs passed, but RSA-2048 took 163,202 execute cycles with
       an inline key and 156,117 with a slot key, under 0.1 % below the
       alternating trains, and L = 192 took 132,519 against 110,093. Only the
       small keys gained (17,411 against 19,317 at L = 16, 29,564 against
       32,206 at L = 64). The program keeps the alternating trains.
   * - RSA_CRT in ``formal-seq``
     - Not run. The smallest RSA_CRT job takes about 21,000 cycles, far past
       the depth at which the bounded two-copy proof decides. The two-copy
       equal-count check runs in both sequencer benches instead.
   * - P-256 ECDSA signature within 150,000 cycles
     - 369,044 to 369,504 cycles from the doorbell to the record
       (``ecdsa_timing`` of ``make test-top``) and 367,083 execute cycles
       (``make test-seq``, ``tb_core``), against 279,102 in the assembler's
       schedule. A ladder step takes about 1,000 cycles against 734 in the
       schedule. Its ten trains form four waves of dependent products, each
       wave waits about 100 cycles at s = 4 for the results of the one
       before and for the additions between them, and the lane loses banks
       to the array, which the schedule leaves out. The second to fourth
       squarings of each window of the inversion mod p are chained. The
       squarings of the inversion mod n and the first squaring of each
       window mod p are not chained yet. The R^2 derivation uses MMX
       squarings, which the chaining rule does not cover.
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
   * - Prepared constants in ECC slot jobs
     - SLOT_PREP of an ECC slot writes n0' and R^2 of p and of n to the
       prepared area, but ECDH and ECDSA_SIGN with KEY_SLOT still derive them
       again from the slot's curve instead of reading them.
   * - Complete formulas for a = -3
     - The formulas for any a serve every curve. A schedule of the a = -3
       formulas came out 3 % shorter in the assembler's estimate but about
       40 % longer on the real units, so it was left out.
   * - Chained squarings in RSA_CRT
     - MODEXP, DH and MODINV chain every squaring, and the sequencer and
       assembler take chained trains of up to four operations, with B from
       the previous train and A free. RSA_CRT still issues its two halves as
       alternating one-operation trains without ``chain``, because the
       paired chained program was no faster at RSA-2048 and slower at
       RSA-1536 (see the RSA-2048 row).

Weaknesses
----------

The points below were found by reasoning or probes and have no failing test.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Detail
   * - A fault in m before verify-after-sign of RSA_CRT copies it
     - The check reduces m without R^2 and with n0' derived again and
       checked, so a change of R^2, of n0' or of the prepared area of a slot
       ends the job with FAULT (Sequencer and Microcode, section
       Verify-after-sign). A change of m in the operand memory before the
       check copies it at the start of the recombination stays unseen,
       because the signature is then correct for the changed message.
   * - Key-dependent input checks of RSA_CRT
     - Parity of p and q, qinv below p and the top word of each prime are
       checked on key values. Each check is taken once at a fixed point and
       only ends the job, so its status tells the caller about the key it
       supplied and nothing more. A slot whose key fails them still becomes
       usable if the key store marks it READY, and every job with it then
       ends with the same status.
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
   * - Schedule estimate of the ECC programs
     - The assembler's array model follows the array's scheduler, and its
       RSA_CRT, MODEXP, DH, MODINV and X25519 estimates lie within about
       11 % of the counts of ``tb_core``, while the short MODMUL, MODRED and
       SLOT_PREP jobs come out up to 28 % low. It models no bank conflicts
       between the ALU lane and the array, so its ECC estimates lie about a
       quarter below the real units (279,102 against 367,083 cycles for a
       P-256 signature), and a schedule tuned against it can run slower
       there.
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
