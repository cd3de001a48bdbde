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
     - The P-256 signatures take 258,772 to 259,232 cycles from the doorbell
       write to the record in host memory, against the limit of 150,000 that
       the script checks. Their counts are equal across the ten jobs, so only
       the limit fails (see the P-256 row below).
   * - ``tb_top: long_rsa_latency``
     - In the LONG set (``make test-top LONG=1``). RSA-2048 CRT with an inline key takes 164,369 cycles
       from the doorbell to the record, over the limit of 160,000 (see the
       RSA-2048 row below). The slot key's 157,601 cycles meet it.
   * - ``tb_top: long_rsa_crt_timing``
     - In the LONG set (``make test-top LONG=1``). Its sixty RSA-2048 jobs
       with inline keys, twenty with the other thread idle, fifteen pairs
       and ten beside a MODEXP of 512 to 4,096 bits on the other thread, keep
       equal counts (exec 162,670, total 164,355). The twenty jobs alone take
       164,369 cycles from the doorbell to the record for the first after
       reset and 164,830 for the others, over the limit of 160,000 that the
       script checks (see the RSA-2048 row below).
   * - ``tb_top: long_ecdsa_timing_p256``
     - In the LONG set. Its fifty P-256 signatures keep equal counts (exec
       256,810, total 258,758) but take 258,772 to 259,232 cycles from the
       doorbell to the record, over the limit of 150,000 that the script
       checks (see the P-256 row below). These figures were measured again,
       unchanged, on this release with the script of ``make test-top
       LONG=1`` run alone.
   * - ``tb_top: ladder_force``
     - Fails since the scoreboard releases array reads at the array's
       report. The script holds the array's result data inverted for 200
       cycles 20,000 cycles into an X25519 job. The shorter schedule moves
       that window from the first products of the first ladder step to the
       products of its Z values (ROM addresses 1368 and 1374 when the
       forced words first appear), and the job then ends with OK and writes
       a u-coordinate that differs from the reference model's. Before the
       change it ended with FAULT and wrote nothing. So a fault at that
       point of the ladder passes the x-only check of the X25519 program
       and a wrong result leaves the engine. The cause within the check has
       not been found, and nothing else of the script changed (its other
       three forces still end with FAULT).
   * - ``tb_top: ecdh_zero_entropy``
     - With every entropy word 0 from reset on, P-256 ECDH with an input
       point and with GEN_POINT ends with FAULT and writes nothing. The
       specification makes the shared secret independent of the s + 1 words
       that ECDH draws, so the script expects OK with the model's result.
       The words give the projective Z of the ladder's start point, and a Z
       of 0 mod p leaves no valid start point, so the result fails its
       check. X25519 forces bit 0 of its Z, but the ECC program does not.
       Forcing it would move every ECC cycle count, and it was not done in
       this release. No wrong result leaves the engine. Other curves were not
       tried. ECDSA_SIGN with fixed nonzero words signs exactly as the
       specification's nonce rule predicts (``ecc_fixed_entropy``).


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
     - Equivalent, proved by ``make formal-m18``: both grants clear
       ``error_r`` before any logic reads it, and a two-copy induction shows
       every output equal from reset (formal proofs document, section Thread
       Reset Equivalence). The row is not waived, because the two waivers
       allowed are used by M06 and M26, so it stays listed here.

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
   * - Coverage target ``make coverage``
     - The target measured 99.4 % of lines and 98.8 % of branches, but it
       takes about an hour of wall time on 8 processors (about 157 minutes of
       processor time), against the half hour that the CI set aims at, so it
       runs outside ``make check``. The sequencer test runs its four
       simulations one after another, about 65 minutes of processor time
       with 46 in ``tb_core`` alone, and ``top_ecdsa`` takes 18 minutes.
       Splitting the sequencer test into its four runs, ``tb_core``'s
       vectors into several runs and ``top_ecdsa`` into two would bring the
       chain near the budget (coverage closure document, section Results).
       ``tb_regs`` stopped under Verilator at a ``wait`` on a variable
       written by a forked branch. The bench now polls it on the clock and
       passes under Verilator, but the whole target was not run again.

       The cover points below need scripts of the long set and stay unmet in
       a run without ``LONG=1``. Each script is listed as ``cover: NAME``, and the coverage
       report accepts its absence and no other. A CI-sized case that would
       reach the point is named with it.

       - ``cover: long_modexp``, ``cover: long_dh``: moduli of 1,536, 3,072
         and 4,096 bits, and ``cover: long_rsa_crt``: RSA_CRT at 1,536 to
         4,096 bits. One MODEXP and one DH with a one-byte exponent at each
         size would reach the moduli.
       - ``cover: long_mm_rate``: the 2,048-bit product rate at the top
         level. The same measurement with exponents of 8 and 16 bytes would
         fit.
       - ``cover: long_ecdsa``, ``cover: long_ecdh``,
         ``cover: long_ecc_slot``, ``cover: long_ecdsa_timing_p521``:
         P-521's nine-word field and the inline curve beside a slot scalar
         on the other curves. One P-521 ECDH would reach the field.
       - ``cover: long_dh_timing``, ``cover: long_rsa_crt_timing``,
         ``cover: long_ecdsa_timing_p256``, ``cover: long_ecdh_timing_p256``,
         ``cover: long_ecdh_timing_p521``, ``cover: long_x25519_timing``,
         ``cover: long_rsa_latency``: equal counts over 50 keys and the
         2,048-bit cycle limits, which need their full size.
       - ``cover: long_queues_wrr``: rings of 4,096 entries wrapping and the
         long arbitration window.
       - ``cover: long_store_flip``, ``cover: long_prep_faults``: the
         flips around the end of execute and the ECC slot constants.
   * - ``long_ecdsa`` of ``make test-top LONG=1``
     - Not run to its end on this release. After 61 minutes the simulator
       reported an internal fault and started the run again at a lower
       level, and the run was stopped without a result. Every other script
       of the long set was run on this release.
   * - MMX row spacing of the array
     - MMX rows start eight slots apart against five in the architecture,
       because the n0' multiply of the quotient follows T_0 of the previous
       row (Montgomery array design, section Quotient loop). MM rows start
       two slots apart, each row waits only for its own PE, and every MM row
       still carries a quotient pre-cell. The 2,048-bit rate target is met
       (160 cycles in ``make test-mont``, limit 240).
   * - RSA-2048 CRT within 160,000 cycles
     - ``make test-seq`` measured 162,227 execute cycles with an inline key
       and 155,742 with a slot key (``tb_core``), with verify-after-sign,
       443 fewer than before the scoreboard released array reads at the
       array's report. From the doorbell to the record, ``long_rsa_latency``
       of ``make test-top LONG=1``, run alone before that change, gave
       164,369 cycles with an inline key and 157,601 with a slot key, so only
       the slot key meets the limit. The exponentiation runs 1,308 dependent products per half, and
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
     - Proved over the whole job only at L = 16, with an inline and a slot
       key and one choice of public inputs each (tasks ``rsa`` and
       ``rsa_slot`` of ``make formal-seq``). Sizes with a half length below s or five-bit CRT
       tables rest on the two-copy checks of the sequencer benches.
   * - P-256 ECDSA signature within 150,000 cycles
     - 258,772 to 259,232 cycles from the doorbell to the record
       (``ecdsa_timing`` of ``make test-top``, before the release of array
       reads described below) and 256,730 execute cycles (``make test-seq``,
       ``tb_core``), against 233,017 in the assembler's
       schedule. A signature with KEY_SLOT takes 253,809 execute cycles
       there, 470 of them in the checks of the prepared constants. The 320
       ladder steps take 719 cycles each, 231,600 in all, against about 300
       planned. The array's feeder takes one item per
       slot and an MM at s = 4 has nine, so the 33 products of a step hold
       it for at least 594 cycles, and the ladder alone for at least 190,000.
       The trains add three slots each, and the step's outputs are sums of
       its last products, which the next step's first products read, so the
       array drains once per step. The two cost 125 cycles per step. The
       step was scheduled while the scoreboard held an ALU write to a
       register the array had read until the array was quiet. The scoreboard
       now releases it at the array's report of the last train that reads
       the register, which took 80 cycles off a signature, but the step keeps
       its order and its 719 cycles, so the drain stays until the step is
       scheduled again.
       Meeting the limit needs a step of at most about 380 cycles, which
       takes fewer items per product or a second item per slot, beyond what
       the schedule can change. Chained squarings, built and tried beside
       this release, made the two inversions about 2,700 cycles slower,
       because a chained train must follow its producer, so the two chains
       could no longer alternate.
   * - Sequencer timing proof of the ladder
     - Bounded. On the committed ROM, ECDSA_SIGN (inline and slot key) and
       ECDH at P-192 and X25519 are proved into the third ladder step, that
       is two of 256 and two of 320 steps. The rest of each job is proved only
       on a ROM copy whose ladders run six steps (the ``_cut`` tasks of ``make formal-seq``). The
       whole committed job would need about 45 GB in the bounded check.
       ECDSA_VERIFY, GEN_POINT jobs, the ECDH slot path, MODEXP, MODINV and
       SLOT_PREP are not in the proof.

Features not yet built
----------------------

The features below are specified but not built in this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Current behaviour
   * - Complete formulas for a = -3
     - The formulas for any a serve every curve. The a = -3 formulas,
       scheduled like the shipped step, took 717 cycles per step against
       719 at s = 4 (``tb_core``), so they were left out.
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
   * - Arithmetic mod n of ECDSA_SIGN after the ladder
     - The prepared constants of p and n are checked before use (Sequencer
       and Microcode, section Prepared constants of an ECC slot), and the
       curve check covers kG. The inverse of k and the products that form s
       are not checked, and the signature is not verified before release, so
       a fault in the array or the lane during those products would release
       a signature that does not verify. Operand-memory bit flips are still
       caught by parity.
   * - ECC slot key words changed with parity kept
     - Only the prepared constants are checked against the slot's own
       values. A word of p, a, b or G changed with its parity kept gives
       INVALID_POINT at the check of G or of the input point in nearly every
       case. A changed d gives the signature or shared point of another
       key. A changed n gives a signature that does not verify, and a wrong
       ECDH point, because the blinding term t n is then no multiple of the
       order. These points lie on the curve, so the curve check cannot see
       them. The check of R^2 is exact only for a
       prime modulus, which the specification requires of p and n.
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
       first write. ``stage_flip`` of ``make test-top`` checks exactly this
       outcome, so a change to it shows.
   * - Computation before SYS_EXEC
     - A SYS_LOAD completes when the DMA takes its command, and its words
       land later. The thread holds every other request until all loaded
       words are written, but the sequencer does not wait for them. The
       assembler refuses an ALU or array instruction that reads or writes a
       loaded register on any path before the next other service (Sequencer
       and Microcode, section Assembler), and ``make test-seq`` checks three
       such sources. The hardware still does not check the rule, so a ROM
       not built by the assembler could read a register that is still
       loading.
   * - Job grants during another thread's clear
     - The queue manager makes no decision while either thread clears its
       partition after a job, which is stricter than the definition of a free
       thread in the specification. The top-level scripts depend on this
       timing.
   * - Sequencer timing proof
     - Every ``formal-seq`` task but ``bmc`` fixes the public inputs, and
       ``bmc`` leaves them free only to depth 26 (DH). Key checks that end
       the job with an error are taken as passed, so the proof covers valid
       keys only. The curve words of an ECC slot are taken as public. A run of
       the ECDSA slot task with every key word secret, on the ROM before the
       checks of the prepared constants, failed at cycle 300,
       because the digest truncation counts from the bit length of n read
       from the slot, which depends on the curve and not on the key.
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
