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

No test case of this tree fails.


Missed targets and unfinished checks
------------------------------------

The targets and checks below are not met or did not finish. Each names the
make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason and best figure
   * - Layout of the array at the engine's size, and of the whole engine
     - ``make pnr`` lays out the other units alone, the array at 16-bit words
       with four PEs (Layout, section Units and sizes), so the array has no
       routed figure at 64-bit words and sixteen PEs. The whole engine, at
       1.48 million cells after ``make synth``, is beyond one layout run on
       the project's machines. It was laid out with two PEs (``NUM_PE`` = 2,
       521,536 cells after synthesis; Layout, section Reduced engine) at
       2.777 ns with ``make pnr-unit PNR_UNIT=ipk_top``. It has 714,085
       cells, meets setup by 84.6 ps and hold by 14.5 ps, has no router
       violation, and both netlists were proved equal to the RTL with
       ``make eq-unit EQ_UNIT=ipk_top``. It is not in ``make pnr``.
   * - Hold across unit boundaries
     - Each unit is laid out with 120 ps minimum delays on its ports
       (Layout, section Port constraints). The engine with two PEs was laid
       out whole, with one clock tree, and meets hold at both corners
       (44.5 ps at WC, 14.5 ps at BC) with a 20 ps repair margin. At 10 ps
       an earlier layout missed by 1.6 ps inside the array (Layout, section
       Reduced engine). At sixteen PEs the die and the array's ring are larger, and
       no layout checks the unit boundaries or the skew between units at
       that size.
   * - Processor time of ``make check`` on this tree
     - The aim is 200 processor-minutes. The clean-clone run of ``.ci/run``
       on this tree took 278 minutes (16,706 s), on 8 processors at a load
       average of about 25 to 45 with the long set running beside it, and
       50.1 minutes of wall time. A quiet run was not made on this tree. The
       mutant runs inside it took 2,165 s against 1,236 s for two rows fewer
       in the quiet run of the tree before, which took 163 minutes in all,
       so most of the difference is the load. The tests added on this tree
       take about two processor-minutes.
   * - Whole coverage set on this release
     - ``make coverage COV_ALL=1`` was not run to its end on this tree. On
       an earlier tree of this release it was stopped after 83 minutes at
       ``-j3`` with 82 runs ended, leaving four top-level scripts,
       ``test-seq`` and ``test-mont`` unrun. The runs that had ended reach
       99.4 % of the lines and 98.8 % of the branches. The coverage set
       inside ``make check`` gives the figures of section 3 of the README.
   * - Cover points reached only by the long set
     - The coverage report names the points of the verification plan that no
       default script reaches: RSA_CRT with slot keys at 2,048 to 4,096 bits
       (``long_rsa_crt``), the RSA-2048 limit of 160,000 cycles
       (``long_rsa_latency``, ``long_rsa_crt_timing``) and equal counts over
       50 keys (the comparisons of the split ``long_*_timing`` scripts). The
       1,536-bit slot key and the long round-robin window now have default
       scripts (``rsa_crt_slot_1536``, ``queues_wrr_window``). Every script
       of the long set passed on this tree, but its logs are not judged by
       ``make coverage``.
   * - MMX row spacing of the array
     - MMX rows start eight slots apart against five in the architecture,
       because the n0' multiply of the quotient follows T_0 of the previous
       row (Montgomery array design, section Quotient loop). MM rows start
       two slots apart, each row waits only for its own PE, and every MM row
       still carries a quotient pre-cell. The 2,048-bit rate target is met
       (160 cycles in ``make test-mont``, limit 240).
   * - RSA_CRT in ``formal-seq``
     - Proved over the whole job only at L = 16, with an inline and a slot
       key and one choice of public inputs each (tasks ``rsa`` and
       ``rsa_slot`` of ``make formal-seq``). Sizes with a half length below s or five-bit CRT
       tables rest on the two-copy checks of the sequencer benches.
   * - Sequencer timing proof of the ladder
     - Bounded. ECDSA_SIGN (inline and slot key), ECDH with GEN_POINT at
       P-192 and X25519 are proved into the third ladder step, that is two
       of 256 and two of 320 steps. ECDH with an input point is proved on
       the committed ROM only into the third step of its ladder over n,
       which works on public values, so its ladder over the secret scalar is
       proved only on a ROM copy whose ladders run six steps (``ecdh_cut``).
       The rest of each job is proved on that copy alone (the ``_cut`` tasks
       of ``make formal-seq``). The whole committed job would need about
       45 GB in the bounded check. ECDSA_VERIFY, the ECDH slot path, MODEXP,
       MODINV and SLOT_PREP are not in the proof. Every task of ``make
       formal-seq`` passed on the committed ROM of this tree and the planted
       branch was found (formal proofs document, section Sequencer Timing
       Isolation).

Features not yet built
----------------------

The features below are specified but not built.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - State
   * - ED25519_SIGN and ED25519_PUBKEY
     - The format, the slot layout, the policy bits and the checks are
       specified (Interface Specification, section Ed25519 job types), and the
       reference model computes both job types. The engine checks their
       descriptors and answers UNSUPPORTED (``ed25519_formats`` of ``make
       test-top``). Built and tested as parts: each ALU lane holds the hash
       core ``ipk_sha512`` and runs BSWAP, HSEG and HASH (ALU Lane document,
       section Hash instructions; ``make test-alu``), the DMA has the stream
       packing mode (DMA document; ``make test-dma``), and the base-point
       product with y-recovery, the birational map, one inversion and the
       encoding is a subroutine in ``ucode/ipk_ed25519.uc`` (Sequencer and
       Microcode, section Ed25519 base-point product; ``make
       test-seq-ed25519``), which is not in the shipped ROM. Not built: the
       message region, the load of the message and seed in stream mode by
       the thread, the Ed25519 slot type and its SLOT_PREP, the reductions
       mod L, the job programs with the check of step 6, their top-level
       tests and proofs. The sequencer has no source for a hash byte count
       from the job's E, whose job parameter holds 10 bits, so HASH takes
       its count from the instruction alone.

Weaknesses
----------

The points below were found by reasoning or probes and have no failing test.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Detail
   * - Depth of the result writer's queue
     - The write queue writes the oldest word whose bank no read of the
       cycle uses and behind which no older word of its register waits, and
       it yields to the ALU lane only while it holds one word.
       Its eight entries are not proved enough for every program. The cycle
       model (``dv/mont/wq_model.py``) and a search over start banks reach
       at most five entries at 32 banks, the array bench at most four
       (``make test-mont``), and ``wq_room`` of ``make formal-mont`` checks
       room only for 20 cycles from reset, which on this tree's writer was
       reached only to step 11 before the run was stopped. A search of the harness's stream
       model (``formal/mont/wq_search.py``) reaches six entries, and nine
       only where the lanes' registers share a start bank and a digit
       segment starts during the B pre-cells (Formal Proofs, section
       Occupancy), which the assembler refuses. A
       word that finds the queue full is dropped and ends the job with
       FAULT with nothing written (``wq_force`` of ``make test-top``), so an
       overflow cannot release a wrong result, but it would end a valid job
       with FAULT.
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
       key. A changed n gives a signature that does not verify, and an
       ECDH job with an input point ends with INVALID_POINT, because n·P is
       then not the point at infinity. These points lie on the curve, so the curve check cannot see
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
   * - Force times of ``x25519_order4_force``
     - The force waits for the thread's fetch of ``x25519_step``, so a change
       of the program before the ladder no longer moves it. Its offsets
       within the step (291 and 281 cycles) were read from a write trace
       (``+fetch_trace=420``) and move with a change of the ladder step, the
       array or the operand memory, where they must be read again.
   * - Schedule estimate of the ECC programs
     - The assembler's array model follows the array's scheduler, and its
       RSA_CRT, MODEXP, DH, MODINV and X25519 estimates lie within about
       11 % of the counts of ``tb_core``, while the short MODMUL, MODRED and
       SLOT_PREP jobs come out up to 28 % low. It models no bank conflicts
       between the ALU lane and the array, so its ECC estimates on two
       lanes lie below the real units (139,181 against 146,618 cycles for a
       P-256 signature), and a schedule tuned against it can run slower
       there.
   * - SIG_ZERO at two points
     - ECDSA_SIGN ends with SIG_ZERO after the ladder when kG is at infinity,
       and at the end when r or s is zero, so the count tells the two cases
       apart. Both need a nonce of negligible probability or a curve that
       breaks the specification's rules.
   * - ECDSA counts and the bit length of n
     - The digest is truncated to the bit length of n by one halving pass
       per bit that 8E exceeds it, so ECDSA_SIGN and ECDSA_VERIFY take more
       cycles on a curve whose n is shorter than 8L bits at the same L and E
       (P-192 given at L = 32 against P-256, for example). n is public, so no
       secret reaches the count, but the counts of these two job types then
       depend on the curve as well as on L, E and the flags. A fixed-time
       shift by a public count would remove it.
   * - Log check after a failing case
     - The log check of a bench run takes the simulator's exit status as a
       failure only when no case of the run failed. A design assertion in a
       run whose listed known failure also fires would therefore not be
       reported on its own. No case is listed as failing today, and every
       top-level script runs as a simulation of its own.
   * - CQ_SIZE written with records unacknowledged
     - A DISABLED queue keeps its CQ head and tail until it is enabled, and
       the completion unit takes the count of unacknowledged records modulo
       the CQ_SIZE in force. A CQ_SIZE written while records of the queue
       are still unacknowledged therefore gives a count of the old pointers
       over the new size, so ``o_irq`` of that queue can rise or fall at the
       write. The specification does not say what the interrupt of a
       DISABLED queue does. The acknowledgement proof changes a ring's size
       only right after its ring reset and leaves this state out.
   * - Reordered bursts of the other thread
     - The fetch and operand-read deadlines hold 64 cycles of the other
       thread's read data. A bus that returns a later burst of the other
       thread ahead of the job's own still keeps the specification's
       latency, but it can delay the job's beat by up to about 128 cycles,
       so a phase can overrun. The specification names this case.
   * - Command check of the hash core
     - The hash core's ``cmd_stable`` assertion requires ready low while the
       core is idle, where ready is always high, so it can never fire. The
       ALU lane's ``hash_command_taken_at_once`` covers the handshake.
   * - Reset to outputs
     - Valid, ready and interrupt outputs are gated by ``i_rst_n`` so they are
       low in the first cycle of reset. The reset input therefore has a budget
       of 20 % of the period in ``syn/ipk.sdc``, on the ground that it comes
       from the chip's reset synchronizer.
