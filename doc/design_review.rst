=============
Design Review
=============

.. sectnum::

Findings
========

The plan of the engine was reviewed before design work started, and its second
version was reviewed again. Reviewers who had no part in the plan worked
concrete cases through it, recomputed its budgets and reported only faults they
could show with a failing case. Every finding below changed the plan, except
where the fix column gives a reason for none. A test name without "planned"
exists in the repository. A planned test is named as it will be added.

The findings of the review of the plan are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - With one extra word in the scaled modulus, the quotient of a row waits
       for q·n1 of the row before, so rows start six cycles apart. RSA-2048
       CRT then takes about 154,000 cycles with a slot key and 166,000 with an
       inline key, against a limit of 160,000.
     - high
     - The modulus is scaled by -N^-1 mod 2^128, so the two low words of N^
       are all ones and the quotient loop needs no multiply. R^2 is built by a
       few doublings and s-row squarings.
     - test-mont (row spacing printed; MM rows start two slots apart, and
       each row waits only for its own PE, 4 to 14 cycles apart in the
       2,048-bit stream; the chained 1,024-bit pair chain takes 106 cycles
       per pair); ``long_rsa_latency`` of test-top with LONG=1 (RSA-2048 CRT
       from the doorbell to the record with an inline and with a slot key,
       both within the limit)
   * - 2
     - A P-256 ladder step needs 27 products and about 50 additions. On a
       one-word ALU whose two reads share a bank it takes 395 to 620 cycles, so
       ECDSA signing exceeds 150,000 cycles.
     - high
     - The ALU lane handles two words per cycle. Sixteen banks with start banks
       chosen by the assembler, which reports the remaining conflicts. The ECC
       budget comes from the assembler's static schedule.
     - make ucode (the assembler's schedule of ECDH and ECDSA at s = 3, 4, 6
       and 9), test-seq (tb_core measures ECDSA_SIGN and ECDH on the real
       array and ALU lane, and prints the ladder step starts) and
       ``ecdsa_timing`` of test-top (P-256 signature from doorbell to
       record). The P-256 signature misses its limit, see the known-issues
       list
   * - 3
     - The ladder bit selects which register the next step reads. The two
       registers finish at different cycles, so a scoreboard wait on the
       selected one reveals adjacent bits of the nonce.
     - high
     - The scoreboard waits on every register a secret address can select.
     - formal-seq (two copies, DH at the smallest size, bounded) and
       test-seq (every job run as a pair with equal end cycles, including
       ECDH and ECDSA_SIGN pairs with different scalars, digests and entropy
       on the behavioral models and on the real units). formal-seq does not
       take the ladder yet. test-top scripts ``ecdsa_timing`` (P-256 over 10
       scalars) and, with LONG=1, ``long_ecdsa_timing_p256``,
       ``long_ecdsa_timing_p521``, ``long_ecdh_timing_p256``,
       ``long_ecdh_timing_p521`` and ``long_x25519_timing`` (50 scalars each,
       other thread idle and busy, both counts equal)
   * - 4
     - The complete formulas sum up to about 15 Montgomery results before the
       next product (for example brainpoolP256t1), which exceeds a bound of
       two spare bits.
     - medium
     - The redundant bound is 2^(64(s+2)+16) in s+3 words, so sums of up to
       2^15 results are valid inputs. The array asserts the bound at issue.
     - test-mont (issue-time bound check, values near X); test-seq, whose
       array model checks the bound at every product of the ECC programs,
       with brainpoolP256r1 and secp256k1 under LONG=1. formal-mont proves
       the row-sum bound for any number of words (tasks sum and sum_small)
       and the array against its row reference at s = 2 and 3. The test-top
       scripts ``ecdsa``, ``ecdh`` and ``ecc_slot`` and their long versions,
       brainpoolP256r1 and secp256k1 among their curves, run with the
       design's assertions on
   * - 5
     - Identical counts were checked on the execute phase only. A key read or
       burst of the other thread delays the load phase, so the count from
       fetch to record differs with the other thread busy.
     - medium
     - Fetch, load, store and record end at deadlines from public lengths and
       a bus budget. Each thread owns four read IDs and alternate issue
       cycles, and the key store alternates by cycle. Both counts are
       reported.
     - test-top scripts top_dh_timing (256-bit DH, other thread idle and
       busy) and top_long_dh_timing (2,048-bit DH, 50 keys, LONG=1), both
       counts equal over every job
   * - 6
     - A train of k operations writes a result word every k slots, so a
       consumer started after the first word overtakes the producer.
     - medium
     - The scoreboard counts the words written to each destination, and a
       consumer waits word by word.
     - test-mont (k = 2 and k = 4 producers feeding k = 1 consumers) and
       test-seq (feature program with multi-operation trains)
   * - 7
     - After SLVERR on the first of several bursts, the next job reuses the
       read ID and receives the old job's remaining beats as operands. A record
       could also be written before the last write response.
     - high
     - After a read error the thread keeps its IDs until every outstanding
       burst has returned and discards the data. The record follows the last
       write response and carries the worst response.
     - test-dma (SLVERR and DECERR on first, middle and last bursts with
       bursts outstanding, then a command of the same thread); test-top
       scripts top_operand_error and top_write_error
   * - 8
     - A failed record write holds every later record of the queue and leaks
       completion-buffer entries, until no queue is eligible and the engine
       hangs.
     - high
     - A failed write retires the record. Later records of the queue are
       dropped, counted and free their entries. ERROR keeps the ring index.
     - test-cmpl (failed record write with a later record waiting; failed
       record write reported behind two thread errors); test-top script
       top_record_error
   * - 9
     - ZEROIZE during SLOT_PREP lets the old job write constants of the erased
       key or mark a new key READY. ZEROIZE during a key read mixes key words
       and zeros.
     - high
     - Each slot has a generation count. Constants and READY are accepted only
       in PREPARING with the current generation. ZEROIZE closes the read port,
       lets a read under way finish and aborts SLOT_PREP.
     - test-keystore (ZEROIZE during a read burst, while a preparation is
       pending, while it runs and in the middle of a constants write; stale
       generation against the next key; failed preparation); test-thread
       (key read after the generation changed, ZEROIZE during a key read and
       between jobs, constants write under a stale generation, abort from
       the key store); formal-keystore (constants writes and READY only for
       the slot's own job under the current generation, unbounded); test-top
       scripts ``rsa_slot_life`` (ZEROIZE while PREPARING followed by a job
       on the slot and a new key, ZEROIZE right after a record, and ZEROIZE
       at four delays after the thread takes a slot job, either outcome) and
       ``queues_isolation`` (ZEROIZE of the slot a waiting job names)
   * - 10
     - SLOT_PREP must read its slot in PREPARING, but the read port opens only
       for READY slots owned by the job's queue, so no slot reaches READY.
     - high
     - The slot's own SLOT_PREP job may read the slot and write its constants
       in PREPARING. The ownership proof states the exception.
     - formal-keystore (ownership with the preparation exception and its
       generation, unbounded); test-keystore (preparation rights and
       dispatch); test-thread (preparation job, SYS_KPUT refused for a host
       job); test-top script top_rot_access (LOCK reaches READY through the
       preparation job); test-seq (SLOT_PREP of RSA and ECC slots, prepared
       area compared); test-top scripts ``rsa_slot_life``, ``rsa_crt``,
       ``rsa_crt_slot_128`` and ``long_rsa_crt`` (load, lock, preparation and
       RSA_CRT use of slots of 128 to 4,096 bits)
   * - 11
     - A queue's owner tag is rewritten while its descriptors wait, so a
       waiting job runs with the new tenant's key.
     - high
     - Tag writes are accepted only while the queue is DISABLED with nothing
       in flight, reset the ring pointers, and each job latches its tag at
       fetch.
     - test-regs (owner-tag writes refused while the queue is not idle);
       test-qmgr (owner tag latched at grant; owner tag write only while
       idle, and beside an enable); formal-qmgr (a ring reset never meets a
       held job); test-top scripts top_owner_tag, top_rot_access and
       top_queues_isolation (tag write refused while DRAINING with a job in
       flight, a tag written just before enable used by the first job,
       another tenant's slot giving KEY_ACCESS); test-keystore and
       formal-keystore (the latched tag is the one compared)
   * - 12
     - A parity error found while the result streams out leaves the first
       burst in host memory.
     - medium
     - The result is read once into a staging buffer with parity checked
       before the first write address, which also waits for the parity
       report of the last operand-memory read of the job.
     - test-thread (parity error in the last stored word and one to four
       cycles after SYS_END, FAULT and nothing written; staging RAM flip
       during write-out, the listed exception); test-top script
       top_parity_flip (a flip in live words mid-DH, FAULT and nothing
       written)

The findings of the review of the second version are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 13
     - A tenant supplies its own weak curve together with a slot scalar, and
       learns the private key modulo small primes from the results.
     - high
     - With KEY_SLOT the curve is taken only from the slot, and the
       descriptor supplies none.
     - test-seq (ECDH and ECDSA_SIGN with KEY_SLOT take the curve and d only
       from the slot image by SYS_KEY, and their input buffers hold no
       curve); test-top scripts ``ecc_slot`` and ``long_ecc_slot`` (a curve
       over the same p after the operands of ECDH and ECDSA_SIGN is never
       read, and a point of order 2 on it ends with INVALID_POINT)
   * - 14
     - One queue fills the shared completion buffer with finished jobs held
       behind a slow one, and every other queue stops.
     - high
     - Two completion-buffer entries are reserved for each queue, and
       eligibility depends only on the queue's own entries.
     - test-qmgr (queue with both entries busy does not block others; full
       completion ring stalls only its own queue); test-cmpl (room of every
       queue checked against the model in every cycle of the random cases);
       formal-qmgr (at most two reservations per queue, each retired once);
       test-top scripts top_cq_full, top_queues_mixed (sixteen queues with
       rings of two and three entries on both threads) and top_queues_error
       (a long job whose record is held while fifteen queues keep running)
   * - 15
     - The ring pointers after error recovery are undefined, so software and
       the engine disagree on where the next descriptor and record lie.
     - medium
     - Enabling a queue sets both rings' pointers to 0 and the phase to 1.
       Software clears its completion ring and reposts unfinished jobs first.
     - test-top scripts top_queue_enable and top_queues_error (recovery
       from MALFORMED, DMA_ERROR and WRITE_ERROR beside running queues);
       test-cmpl (failed record write with a later record waiting, recovered
       by a ring reset; the interrupt timer stops at a ring reset); test-qmgr
       (SQ and CQ pointers checked after every enable and owner-tag write in
       every case)
   * - 16
     - X25519 has no scalar blinding and no check of its result.
     - high
     - The scalar is blinded as k + t·h with a fresh 64-bit t, h the order of
       the curve group or of the twist group as a fixed-trace Legendre symbol
       of u^3 + A·u^2 + u decides, and the ladder runs over 320 bits. The
       start point gets a random projective Z. Before release the ladder
       outputs kP and (k+1)P must be proper points that satisfy the x-only
       addition relation with u, the symbol must be 0, 1 or p-1 and the
       result must satisfy x·Z2 = X2, otherwise the job ends with FAULT.
     - test-seq, ``tb_seq`` and ``tb_core``: RFC 7748 vectors, points on the
       curve and the twist with t = 2^64-1 and t = 0 giving the RFC result,
       u = 0, 1, p-1 and points of order 8, equal counts for different
       scalars and entropy; ``tb_core``: the same count with the other
       thread idle; ``tb_seq``: inverted array result words in the ladder,
       in u·R, in the symbol's power chain, in the inversion and in the
       result, each ending with FAULT and no store; test-alu: XCONST of both
       group orders; test-top scripts ``x25519`` and ``x25519_small_order``
       (RFC 7748 vectors, twist points, u of 0 and 1, points of small
       order), ``x25519_blinding`` (every entropy word 0 and then all ones,
       so t = 0 and t = 2^64-1, with the model's results) and
       ``ladder_force`` (array result words inverted in the ladder, FAULT and
       nothing written)
   * - 17
     - A job waiting for entropy inside its counts waits longer while the
       other thread's pool is refilled, so its counts depend on the other
       thread.
     - medium
     - Entropy words are dealt to the two pools in fixed alternation, and a
       thread takes a job only with a full pool.
     - test-entropy (alternation, drop when full); test-top script
       top_dh_timing (other thread busy)

The review of the two feeder lanes of the array, the exact release of array
reads and the revised budgets gave the findings below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 18
     - An inline RSA key whose primes have 1,022 and 1,024 bits runs a
       different number of R^2 doublings from one whose primes have 1,024
       and 1,023 bits when the chain starts at 2^b - N, because b belongs to
       the key. The counts then differ for equal public lengths.
     - high
     - Each prime starts at the word boundary and runs a doubling count fixed
       by the public length. A doubling is one ALU pass (DBLSTEP) that applies
       the previous pass's borrow, and one DBLEND corrects the end of the
       chain, so the fixed count is cheap.
     - test-seq (``tb_core`` pair of such keys, equal counts); test-alu
       (doubling chains of 1 to 200 steps at 2 to 64 words, a reset inside a
       chain); ``formal-seq`` tasks ``rsa`` and ``rsa_slot``; test-top scripts
       ``rsa_crt_prime_lengths`` (ten 512-bit keys with primes of 193 to 256
       bits, equal counts with the other thread idle and busy) and
       ``rsa_crt_short_primes``
   * - 19
     - With one-pass doublings and shared MMX trains the inline RSA-2048
       estimate still comes to about 160,200 cycles, because each dependent
       s-row MMX squaring at s = 16 takes about 330 cycles.
     - high
     - The budget states the real figure. The primes are derived side by
       side, and the shared path gains in the table builds, the first window
       and Garner.
     - ``long_rsa_latency`` of test-top with LONG=1 (inline and slot key
       against 160,000)
   * - 20
     - A two-lane MM followed by a one-row MUL, or a two-lane MM behind a
       two-lane MMX, brings three or four result words into one slot, against
       a writer of two.
     - medium
     - The scheduler's write term covers both lanes, so a train writes only
       after the previous train's writes have ended.
     - test-mont (two-lane MMX, MM and one-row MUL in a row at s = 4, at most
       two result words in a slot)
   * - 21
     - A 33-product step needs 17 feeds, and a one-operation train between
       two-lane trains leaves feeder slots idle while PEs are still held.
     - low
     - The odd product rides in a three-operation train, and the next train's
       row 0 follows the current one in the next feeder slot.
     - test-seq (``tb_core`` ladder step figure at s = 3, 4, 6 and 9);
       ``ecdsa_timing`` of test-top. The P-256 step misses its limit, see the
       known-issues list
   * - 22
     - Different start banks do not keep the lanes apart. In a four-operation
       train lane 0 writes the first result words of operation 0 while lane 1
       reads the last B words of operation 3, a fixed number of words apart.
     - low
     - The assembler checks both lanes' banks slot by slot, reads and writes,
       and refuses a train whose lanes meet. It also refuses lane partners
       with one start bank. The array runs a train whose lanes would read one
       bank in one cycle on one lane.
     - test-seq-asm (refused sources ``seq_lanes_meet.uc`` and
       ``seq_lanes_partners.uc``); the array's assertion against two reads
       of one bank in a cycle, active in test-mont, test-seq and test-top

The review of the operand memory's held ALU writes, the result writer's
yield to the ALU lane and the X25519 product of the doubled X values gave the
findings below. The fixes of rows 23, 24 and 26 were built in the release
after it, and row 25 stays in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 23
     - During the output of a two-lane train words reach the result
       writer's queue at one per cycle and leave at most at one per cycle,
       so every cycle in which the head waits stays in the queue until the
       burst ends. A yield at four words followed by four cycles in which
       the next train's reads hold the head's bank takes the queue past its
       eight entries, and the array does not wait. A cycle model of
       two-lane trains at s = 4 with random start banks and a busy ALU lane
       went past eight entries with the yield in 498 of 2,000 placements
       that stay within eight without it.
     - high
     - The write queue writes the oldest word whose bank no read of the
       cycle uses, so a blocked word no longer holds the words behind it,
       and it yields to the ALU lane only while it holds one word. The cycle
       model (``dv/mont/wq_model.py``) and a search over start banks reach
       at most five of the eight entries. A word that finds the queue full
       is dropped and ends the job with FAULT, so no wrong result can leave.
       The depth is not proved for every program (known issues)
     - test-mont (six placements of the cycle model with a busy ALU lane);
       formal-mont ``wq_queue`` (unbounded), ``wq_order`` (depth 8) and
       ``wq_room`` (depth 20); test-top ``wq_force``
   * - 24
     - An X25519 job with k = 4l' - 4 on the twist point u = 3, whose order
       is 4l', and an odd blinding word t reaches the point of order 2 as a
       doubled point at bit e + 1, where 2^e divides 1 + t, so the product
       of the doubled X values is 0 while Z2 is not, and the job ends with
       FAULT although its result is correct.
     - medium
     - Twist points are blinded with 8·l' and curve points with 8·l as
       before, so no clamped scalar doubles a ladder point into the point of
       order 2 for any t. With 4·l' this happened exactly for odd t and
       k - 4l' within 2^(e+1) of 0, where 2^e is the largest power of 2 that
       divides t + 1. The blinded scalar stays below 2^320
     - test-top ``x25519_twist_blinding`` (five of its jobs end with FAULT
       on the ROM before the fix), ``x25519_order_corners``,
       ``long_x25519_twist_blinding``; ``test_blinding_multipliers`` of the
       model's self-test
   * - 25
     - A fault in the swap bit of one step, in the carry that gives it or in
       a held word of X0, moves the ladder onto another scalar with the pair
       one P apart, a product that is not 0 and Z2 not 0, so the job ends
       with OK and a wrong result.
     - medium
     - None in this release. The point is listed among the known issues as
       an X25519 fault in the scalar path.
     - none
   * - 26
     - A held ALU write keeps its word in a register, which the operand
       memory's parity does not cover, so a bit that flips there is written
       back with fresh parity.
     - low
     - The held word keeps the parity formed at the ALU port, is written
       with it and is checked when it is written back
     - test-opmem ``held_parity``; test-top ``held_flip`` (FAULT and nothing
       written)
   * - 27
     - The X25519 count of the schedule table came from a program without
       the product of the doubled X values.
     - low
     - The count was measured again on the merged program (131,714 cycles)
       and the table corrected.
     - test-seq (``tb_core``)

The review of the plan for Ed25519 signing gave the findings below. The
feature is not built in this release, whose engine answers UNSUPPORTED for
both job types (Interface Specification, section Ed25519 job types), so each
fix stands in the specification and the reference model, and the tests of the
design are still to be written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 28
     - A fault flips a bit of s after clamping, before A is computed from an
       inline seed, or the sign bit of A_enc. A', A'_enc and S = r + k'·s'
       agree with each other, so a plain verification passes, and with a
       fault-free signature of the same message s follows from the two
       signatures after a few hundred guesses.
     - high
     - The check hashes an inline seed again and compares s and the prefix,
       and compares A_enc with the encoding of the point it uses. The
       preparation of a slot hashes the seed twice and computes A twice
     - model self-test ``test_ed25519`` (FAULT for a changed s, A_enc or A);
       forced faults in the design's benches not yet written
   * - 29
     - Two bits of a message-region word flip between the nonce hash and the
       challenge hash, which one parity bit per word misses, or a fault hits
       the register that holds r. R and S use one r while k comes from
       another message, and the signature verifies for that message, so s
       follows from two signatures.
     - medium
     - The message is read once, and the check hashes the prefix and the
       message again and requires the r that was used
     - model self-test ``test_ed25519``; forced message and r faults in the
       design's benches not yet written
   * - 30
     - ED25519_PUBKEY with an inline seed releases the A of a faulted
       y-recovery, which need not lie on the curve.
     - medium
     - A is checked on the curve and against its encoding before release
     - model self-test ``test_ed25519`` (FAULT for a changed x or y of A);
       a forced y-recovery fault in the design's benches not yet written
   * - 31
     - r = 0 or L - 1 mod L (also S, k, or a clamped s such as 5L - 1) puts
       a ladder output at infinity, y-recovery gives (0 : 0 : 0), and R_enc
       becomes 32 zero bytes, so a valid job ends with FAULT.
     - low
     - Branch-free selects on constant-time zero tests give the identity
       (encoded as 1) or the negated ladder input
     - model self-test ``test_ed25519`` (corner scalars against the plain
       group law and the cryptography package); the sequencer bench not yet
       written

The review of the per-program start banks, the parity of held ALU writes,
the blinding of X25519 twist points by 8·l' and the decoding of the Ed25519
descriptors worked cases through each and found no fault. It checked that
every register a secret can select keeps one start bank, that no scope's
banks move when another program is added, that a held word is checked at
write-back and when it is forwarded, that k + t·8·l' stays below 2^320 for
every 64-bit t and never doubles a ladder point into the point of order 2,
and that an Ed25519 descriptor reads nothing past itself before UNSUPPORTED.

The review of the operand memory of 32 banks per partition and of the result
writer that writes the oldest queued word whose bank is free gave the findings
below. Each fix is built in this tree.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 32
     - A two-lane train writes D0 from bank 0 and D1 from bank 16 while the
       next train's reads hold banks 0, 1, 16 and 17 in turn. Word 2 of D1
       (bank 18) passes word 1, the destination's count reaches 2, and an
       ALU operation released by that count reads bank 17 and gets the old
       word 1. A feeder stream released the same way reads the old word as
       well.
     - high
     - A queued word waits while the previous word of its register is
       queued, so a blocked word holds back only the later words of its own
       register. Each register is written low word first, and the count of a
       destination is always a written prefix
     - test-mont cases ``row32_banks``, ``pass_seed1`` and ``wq16_seed7``
       (every count of a destination checked at the write that reaches it,
       a consumer released at count two; the cases failed on the writer
       without the register order); formal-mont ``wq_queue`` (``f_in_order``
       and ``a_register_prefix``, unbounded); assertion ``a_register_order``
       in every bench that holds the array
   * - 33
     - The plan's P-256 row (350 cycles a step, 133,000 in all) is not the
       measured 393 a step and 149,040, so one more register stage in the
       partition, about four cycles a step, would take the signature past
       150,000. RSA-2048 CRT can lose up to two cycles per chained squaring
       of its margin.
     - medium
     - The partition keeps its read latency and no stage was added. The
       choice of 32 banks over sixteen was made on the measured figures with
       the new writer (Montgomery array design, section Banks)
     - test-top ``ecdsa_timing``; test-top LONG=1 ``long_rsa_latency``
   * - 34
     - The writer skips a bank that any read of the cycle holds, while the
       priority ranks the result write above ALU reads. ALU reads then block
       the writer in the cycles it counted on, and a queue depth taken from a
       model of the array's streams alone ends a valid job with FAULT.
     - low
     - The writer defers to the array's reads only and outranks every ALU
       request. Its one-cycle yield to the ALU lane, taken only while one
       word is queued, is part of the queue's bound, derived with the lane's
       requests free
     - formal-mont ``wq_room`` with free lane requests (formal proofs
       document, section Write queue); test-top ``wq_force`` (FAULT and
       nothing written with the queue held full by the bench)
   * - 35
     - The two registers of a ladder pair share a start bank, so a product of
       the two would read digit j of one and B word j of the other from one
       bank in one slot.
     - rejected
     - The feeder reads B words in the thread's cycle and digits in the
       other cycle, ahead of their items (Montgomery array design, section
       Feeder), so the two never meet
     - test-top ``ecdsa_timing`` and the X25519 scripts; the assembler's
       slot-by-slot bank check (test-seq-asm)

Faults found at the ports after release 1.0 were worked through in the same
way, each with its failing case. Their repairs change the deadlines, the ECDH
program, the R^2 derivation and the slot commands, so they are recorded below.
Each fix is built in this tree.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 36
     - A MODADD at L = 505 writes bursts of 16, 3 and 13 beats. SLVERR on the
       first burst arrives after the second is issued, the DMA ends the
       command at the burst boundary, and the stage, which waits for every
       word, never writes the record. The thread is lost until reset.
     - high
     - The stage's write state ends on the DMA's done alone, and the
       read-ahead is cleared whenever no write runs, so no word of the job
       reaches a later write-out
     - test-top ``write_error_early``, ``write_error_stalled``; test-thread
       cases of write errors that end the command early; test-dma early
       write errors in integer and stream mode
   * - 37
     - ECDH on W-25519 (cofactor 8) with a point outside the subgroup of G
       returns d·P + k·(n·P) with status OK, because the scalar is blinded by
       t·n. A point of order 2 ends with FAULT.
     - high
     - Without GEN_POINT, ECDH checks that n·P is the point at infinity,
       after the curve check and before the scalar check, and ends with
       INVALID_POINT otherwise
     - test-top ``ecdh_subgroup``; test-seq W-25519 pairs; formal-seq
       ``ecdh``, ``ecdh_gen`` and ``ecdh_cut``
   * - 38
     - At read latency exactly B, with the other thread's beats ahead of the
       descriptor, and for jobs that read no operand, the fetch deadline of
       grant + B + 16 leaves out the fetch's own pipeline and the other
       thread's traffic, so OVERRUN rises and the counts differ from an idle
       other thread.
     - medium
     - Every phase holds the engine's own cycles, counted from traces, and
       the other thread's traffic: 64 cycles of read data, 108 of writes, a
       dispatch allowance and an entropy term
     - test-top ``deadline_latency``, ``deadline_busy``,
       ``deadline_busy_dh``, ``deadline_store``, ``deadline_no_operand``;
       test-thread deadline totals
   * - 39
     - MODMUL at L = 25 takes 264 cycles less with an 8-byte modulus than
       with a 25-byte one, and DH, ECDH and ECDSA move by 88 cycles for each
       word that p or n lacks, because R^2 is derived over the modulus's own
       word count.
     - medium
     - R^2 is derived in a trace fixed by s, starting from a multiple of N
       shifted to the top word
     - test-top ``counts_modulus_length``, ``counts_curve_length``;
       test-seq count pairs of full and short moduli
   * - 40
     - MODINV with E of 529 or more in its low ten bits takes E into its
       loop counts and issues ALU operations of up to 130 words.
     - medium
     - E reaches the counts only for the job types that read it
     - test-top ``modinv_e``; test-seq MODINV cases with large E
   * - 41
     - An ECC slot locked with SLOT_BITS of 1,400 reads p and n past their
       nine-word fields, and its preparation never ends. Values from 1 to
       1,200 give READY slots that no job can use.
     - high
     - LOCK is refused with SLVERR unless SLOT_BITS[12:0] lies in 128 to
       4,096 with an even byte count for RSA_CRT or 192 to 521 for ECC. A
       slot exponent length of 8,185 bits or more is held at eight bytes
     - test-top ``slot_bits``; test-regs LOCK sizes; test-seq slot exponent
       lengths
   * - 42
     - After a failed load the thread withdraws its offered read, which its
       own assertion allows, while the DMA's assertion of the same handshake
       demands that the command stay until taken.
     - low
     - The DMA's ready never depends on valid, so a withdrawn command is
       allowed at that interface and the DMA's check forbids only a change
       while it is offered
     - test-top ``read_error_offered``; test-dma read withdrawal
   * - 43
     - The clock constraint of 2,780 ps is 359.7 MHz, below the required
       360 MHz.
     - medium
     - The period is 2,777 ps. The array missed by 6 ps at it, and the PE's
       cell 0 test is now registered beside its item
     - make synth, make synth-units, make pnr-unit and make eq-unit of the
       changed units (layout document, section Results)
   * - 44
     - A driver that polls the phase reads a record and writes CQ_HEAD one
       past it before the record's write response returns. The count reads
       CQ_SIZE - 1 until the response, and the timer keeps running after
       it, so the interrupt rises with every record acknowledged.
     - medium
     - Such a CQ_HEAD write, or one past a failed record, acknowledges the
       record. A failed record is never counted, and a job whose record was
       acknowledged this way takes no room in the ring
     - test-top ``cq_head_early``, ``cq_head_early_error``,
       ``cq_head_early_room``, ``cq_head_early_random``; test-cmpl
       acknowledgement cases; formal-qmgr task ``ack``

Reviewed and found sound
========================

The reviewers also checked the items below and found no fault: the bounds of
MM and MMX and their derivation, the row and cell counts, the partition and key
slot sizes, the two-thread throughput at 2048 bits, the four-stage 64x64
multiplier and the one-cycle 64-bit accumulate at 2.78 ns, and the absence of
shared arbitration during execute.
