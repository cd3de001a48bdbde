============================
Iwanai-PKA Verification Plan
============================

.. sectnum::

Top-level testbench
===================

The top-level testbench (``dv/top/tb_top.sv``) drives ``ipk_top`` through its
ports only. It reads test scripts written by the reference model and executes
them one command at a time, so every expected value in a script comes from the
model and none from the design. One simulation runs a list of scripts, each of
which starts with a reset, and the bench prints ``PASS`` or ``FAIL`` per script
and the closing line ``N passed, N failed``. It ends with ``$fatal`` when any
script fails, when a script cannot be opened or parsed, or when its cycle
watchdog expires.

The bench contains the models listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``ipk_tb_lite_master``
     - AXI4-Lite master, one for the host port and one for the root-of-trust
       port. Address and data are sent together, address first or data first.
       A transfer can be left open for a reset
   * - ``ipk_tb_axi_mem``
     - host memory as a sparse byte array behind an AXI4 subordinate. Read
       data returns 64 cycles after the address is accepted. Bursts of
       different IDs can be interleaved beat by beat. Optional random stalls
       on every channel. SLVERR or DECERR on chosen address ranges, separately
       for reads and writes. Tracks which bytes were written and read and the
       order of the writes
   * - ``ipk_tb_axi_check``
     - concurrent assertions on the AXI4 manager port
   * - ``ipk_tb_lite_check``
     - concurrent assertions on the responses of each register port
   * - ``ipk_tb_entropy``
     - entropy source with valid and ready, stalls of a given length, and a
       mode in which every word has a fixed value

The register masters and the script act on the falling clock edge, and the
memory and entropy models act on the rising edge as the design does, so the
two simulators that run the bench order events alike. Random choices of the memory and entropy models come from their own
xorshift generators, seeded by each script, so a run does not depend on the
simulator's seed.

The operand-memory bit flip reaches the bank arrays of a partition through the
macro ``IPK_TB_OPMEM_MEM(thread, bank)`` at the top of ``tb_top.sv``. Defining
``IPK_TB_NO_OPMEM`` leaves the flip out, and a test that needs it then fails.
The PE fault is forced on the signal named by the macro ``IPK_TB_PE_RESULT``,
which the bench's file list sets to the array's result write data. Without it
``FORCE_PE`` fails the test. Both faults break the design's own invariants
downstream, so the bench turns the design's assertions off from the fault to
the start of the next script.

The key-store RAM and the result staging RAM of each thread are reached in
the same way, through the macros ``IPK_TB_KEYSTORE_MEM`` and
``IPK_TB_STAGE_MEM(thread)``. A key-store word is addressed as 256 times the
slot plus the word of the slot layout, and its bit 64 is the even parity over
bits 63:0. A flip that keeps the parity consistent stands for a wrong value
written by the preparation, which no parity check can see.

A fault at the end of a job is timed from a reference job of the same type,
L and E. Its counts are equal across secrets, so the end of execute lies at a
fixed distance from the doorbell. The bench takes it as the cycle of the
record's write address less the store term of the specification's deadlines,
and the scripts place the flip at offsets from that cycle.

ECDSA signatures are checked in the bench by verification, because the engine
draws its nonce from its own entropy words and the specification does not fix
which words it uses. The package ``ipk_tb_ecc_pkg`` verifies r and s on 1,152-bit
integers against the curve, the digest and the public point Q = d·G that the
model writes into the script.

Reference model
===============

The reference model (``dv/model/ipk_model.py``) holds the registers of both
ports, the queues, the key slots and the host memory as Python integers and
bytes. A register write returns its response, a register read returns its value
and response, and a settle step runs every eligible job to completion queue by
queue. A job reads its descriptor and operands from the model's memory, checks
them in the order of the specification's status rules, computes its result
with Python integers and writes the result and the completion record. The
model predicts status, ``sq_index``, ``result_bytes``, phase and ring position
of every record, the order of the records of each queue, the result bytes, the
queue registers and the error handling. It does not predict cycle counts.
Scripts compare them between jobs instead.

Interrupt timers are kept as a lower bound of their age, from the idle time
of the script, and an upper bound that holds only from a CQ_HEAD write that
restarts the timer until the next job runs. A timer level that the two bounds
do not settle, with a margin of 500 cycles for register accesses, is left out
of the checks of ``IRQ_STATUS`` and ``o_irq``.

The job types computed by the model are a set of each model instance. It
holds the job types of this release by default, and the isolation script adds
RSA_CRT, which the model computes from an inline or a slot key with the check
against the public exponent. Jobs that name a slot are checked for KEY_ACCESS
in the order of the specification's status rules.
The public-key job types (RSA_CRT, MODINV, ECDSA_SIGN, ECDSA_VERIFY, ECDH and
X25519) are computed by a subclass of the engine model in
``dv/model/ipk_pk.py``, which also holds the curve table, the slot word layout
and the key-slot access rules. The model's own ECDSA nonce comes from a seeded
generator, so its signature bytes are never compared with the design's.

The Ed25519 job types answer UNSUPPORTED in both of these models, as in this
release. A further subclass in ``dv/model/ipk_ed25519.py`` computes them as
the release that runs them will, with inline and slot seeds, the slot type,
its preparation and the checks before release. Its blinding words come from a
seeded generator, but an Ed25519 signature does not depend on them, so its
bytes can be compared with the design's. The module also holds the engine's
intermediate values (the blinded ladder on u = 9, y-recovery, the map to
Edwards coordinates, the selects for a ladder output at infinity and both
check routes) for the sequencer benches.

The model runs jobs one at a time, so a script reads a register that depends
on the progress of jobs only after it has waited for the records that settle
it. Where two jobs of one queue are taken by both threads before an error
stops the queue, or a job is in flight when its queue is disabled, the script
tells the model, which then runs those jobs whatever the queue's state.

A script can hold a queue's next record at its write beat, so that a
register write falls before the record's write response. The model then
keeps CQ_TAIL where it is and runs no further job of the queue until the
script lets it take the response.

The script writer (``dv/model/ipk_script.py``) applies each host action to
the model and writes the command with the model's expected outcome. The
generator (``dv/model/gen_top_tests.py``) holds the tests, each with a fixed
seed, and writes ``dv/tests/cases/top_*.txt``. The tests of many queues,
isolation and interrupts are in ``dv/model/gen_top_queues.py``, which the
generator imports. ``make test-top`` writes the default set again, fails if
any script differs from the committed one, and runs the scripts. ``make top-scripts`` rewrites the committed scripts.

The model's arithmetic is checked by its self-test (``dv/model/test_model.py``
and, for the Ed25519 job types, ``dv/model/test_ed25519.py``) against code
outside the model, and its slot, owner-tag and interrupt rules by
``dv/model/test_queues.py``, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Check
     - Reference
   * - MODEXP at 128 to 512 bits, bases 0, 1 and N-1, exponents 0, 1 and 2
     - square-and-multiply written in the test
   * - MODEXP as raw RSA with e and with d at 1,024 bits
     - ``openssl pkeyutl`` without padding, keys built by the cryptography
       package from seeded primes
   * - DH shared secret at 512 bits
     - the cryptography package's DH exchange with custom group parameters
   * - primality of the generated DH primes, of the RFC 3526 MODP primes
       and of primes from the sieved search of the large RSA keys
     - ``openssl prime``
   * - MODMUL, MODADD, MODSUB, MODRED, job errors, malformed descriptors,
       ring wrap and phase, dropped records
     - values written in the test
   * - RSA_CRT from a slot key at 512 bits
     - m^d mod N, with the CRT parameters from the cryptography package
   * - KEY_ACCESS rules, UNSUPPORTED ahead of KEY_ACCESS, owner-tag writes,
       the interrupt timer and count rules
     - values written in the test (``dv/model/test_queues.py``)
   * - parameters of the seven curves
     - ``openssl ecparam -param_enc explicit``
   * - RSA_CRT PKCS #1 v1.5 signatures at 512 and 1,024 bits, and
       decryption at 1,024 bits
     - the cryptography package, and ``openssl pkeyutl`` without padding
   * - RSA_CRT PKCS #1 v1.5 signatures on SHA-256 digests at 512 and 2,048
       bits
     - ``openssl pkeyutl -sign``
   * - RSA_CRT with the inline keys of rsa_crt_short_primes at 128 to 4,096
       bits, whose primes leave most of their top word empty
     - the cryptography package's PKCS #1 v1.5 decryption, and its
       signatures on SHA-256 digests from 1,536 bits on
   * - RSA_CRT and MODINV status rules, a flipped dp giving FAULT
     - values written in the test
   * - ECDSA_SIGN and ECDSA_VERIFY on all seven curves, digests truncated to
       the bits of n
     - the cryptography package and ``openssl pkeyutl -verify``
   * - ECDH with an input point and with the generator on all seven curves
     - the cryptography package's ECDH exchange and public keys
   * - SIG_ZERO on curves whose generator has order 3
     - every nonce checked in the test
   * - X25519 on random scalars and u-coordinates, u with bit 255 set and not
       below p
     - the cryptography package
   * - X25519 vectors and iterations of RFC 7748, section 5.2
     - ``dv/tests/fixtures/rfc7748_x25519.txt``, which the sequencer
       benches read as well
   * - KEY_ACCESS for another owner, a clear policy bit, a wrong key type, a
       wrong L, an empty slot, and after ZEROIZE
     - values written in the test
   * - Ed25519 vectors of RFC 8032, section 7.1 (TEST 1, TEST 2, TEST 3,
       TEST 1024 and TEST SHA(abc)), by the plain route and as ED25519_SIGN
       and ED25519_PUBKEY jobs
     - ``dv/tests/fixtures/rfc8032_ed25519.txt``
   * - ED25519_SIGN and ED25519_PUBKEY with six named seeds, inline and from a
       slot, on messages of 0, 1, 111, 112, 127, 128, 239, 240, 256 and
       16,384 bytes, and the prepared words of an ED25519 slot
     - the cryptography package's Ed25519 signatures, verification and public
       keys
   * - the engine's route (blinded ladder on u = 9, y-recovery, map and the
       selects at infinity) at scalars 0, L - 1, L, 2L - 1 and 5L - 1, nonces
       r of 0 and L - 1, and both check routes with S and k of 0, 1 and L - 1
     - the plain group law in extended and in affine coordinates, and the
       package's verification of the signatures with forced nonces
   * - Ed25519 descriptor rules, UNSUPPORTED in this release, KEY_ACCESS, bus
       errors and FAULT for forced prepared-area words
     - values written in the test

Script format
=============

A script is a text file of one command per line. Numbers are hexadecimal
except counts, cycles and indices, which are decimal, and ``#`` starts a
comment. The commands are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Action
   * - ``TEST name`` ... ``END``
     - one test
   * - ``SEED n``
     - seed of the memory and entropy models
   * - ``RESET cycles``
     - reset for the given number of cycles. The next command starts in the
       first cycle after reset
   * - ``IDLE cycles``
     - wait
   * - ``HOST_WR addr data strb resp order``, ``ROT_WR ...``
     - register write with order ``BOTH``, ``AW_FIRST`` or ``W_FIRST`` and the
       expected response
   * - ``HOST_RD addr data mask resp``, ``ROT_RD ...``
     - register read, compared under the mask
   * - ``HOST_WR_RD waddr data wresp raddr rdata rmask rresp``
     - a write and a read of the host port in progress together
   * - ``HOST_POLL addr mask EQ|NE value timeout``, ``ROT_POLL ...``
     - read until the masked value matches
   * - ``HOST_WR_ABORT addr data order cycles``, ``ROT_WR_ABORT``,
       ``HOST_RD_ABORT addr cycles``
     - start a transfer and leave it open, for a reset in mid-transfer
   * - ``MEM addr bytes``
     - load host memory through the back door and clear its write marks
   * - ``CHECK_MEM addr bytes``
     - bytes must match and must have been written by the engine
   * - ``CHECK_NOWRITE addr length``, ``CHECK_NOREAD addr length``
     - no byte of the range was written, or read, since ``TRACK_CLEAR``
   * - ``ERR_INJECT RD|WR low high resp``, ``ERR_CLEAR``
     - answer beats that touch the range with SLVERR or DECERR. Writes there
       are not stored
   * - ``BACKPRESSURE ON|OFF percent``, ``INTERLEAVE ON|OFF``,
       ``ENTROPY_STALL cycles``
     - bus and entropy conditions
   * - ``READ_LATENCY low high``, ``B_LATENCY cycles``, ``W_READY percent``
     - read latency drawn from low to high cycles, write response the given
       cycles after the last W beat, and W ready on the given share of cycles
   * - ``ENTROPY_FIXED value|OFF``
     - every entropy word from the next clock edge on has the value, until
       ``OFF`` or the next ``SEED``. A ``RESET`` that follows empties the
       pools, so every word of the next jobs has the value
   * - ``WAIT_RECORD addr phase timeout``
     - wait until the engine writes a record with this phase at the address,
       then 32 cycles more for its write response to settle
   * - ``WAIT_RECORD_BEAT addr phase timeout``
     - wait until the engine's write beat of a record with this phase at the
       address is taken, whatever its response, and go on in the next
       cycle, before the write response
   * - ``CHECK_RECORD queue addr index status bytes phase group exec``
     - record fields, reserved bits zero, exec_cycles not above
       total_cycles, and written after the previous record of the queue. The
       counts join the group unless it is ``-``. ``exec`` is ``ZERO`` for jobs
       that end before execute (MALFORMED, UNSUPPORTED, KEY_ACCESS,
       DMA_ERROR), ``POSITIVE`` for OK and WRITE_ERROR, and ``ANY`` otherwise
   * - ``WAIT_BUS AW|AR timeout``
     - wait until the engine drives a write or read address, so that a
       following ``RESET`` lands in mid-transfer
   * - ``CHECK_WRITTEN_BEFORE addr addr``
     - the 16-byte line of the first address was last written before that of
       the second
   * - ``CHECK_READS_OUTSTANDING count``
     - at least this many reads were outstanding at once during the test
   * - ``CHECK_LATENCY_WITHIN cycles``
     - no read burst of the test had a read latency above this, so the bus
       kept within the budget. The latency is measured as the interface
       specification defines it (section Cycle counts and deadlines), from
       the address handshake to the first beat, less the unbroken run of
       other bursts' beats on R just before that beat. The bench prints the
       longest latency of every test
   * - ``CHECK_IRQ mask value``
     - level of ``o_irq``
   * - ``FLIP_OPMEM BUSY bit``
     - flip the bit in every live word of the busy thread's partition
   * - ``CHECK_ERROR_OVERLAP count``
     - an error beat since the test began met at least this many other
       reads of its thread outstanding
   * - ``CHECK_RECORD`` with ``00|11`` as status and ``64|0`` as bytes
     - the record may carry either outcome, for a race whose winner the
       specification leaves open
   * - ``IF_STATUS code command ...``
     - run the command only if the last checked record had this status
   * - ``CHECK_ECDSA addr bytes n p a Gx Gy Qx Qy e``
     - r and s at the address, each of the given bytes, were written by the
       engine and verify for the truncated digest e
   * - ``MARK``, ``REPORT_LATENCY label limit``
     - print the cycles from the mark (placed before a doorbell write) to
       the arrival of the last record waited for, checked against the limit
       unless it is 0
   * - ``FORCE_PE cycles``
     - hold the PE result signal at the inverse of its value at the command
       for the given cycles
   * - ``WAIT_FETCH addr count timeout``
     - wait until a thread's microcode fetch address turns to the ROM
       address for the count-th time, so that a force can follow a step of
       a loop however far the code before the loop moved. With
       ``+fetch_trace=N`` the bench prints the array's writes for N cycles
       after it
   * - ``EXPECT_EQUAL_COUNTS group members``
     - the group has exactly this many records, and both counts are equal
       across it
   * - ``EXPECT_COUNT_DELTA group group total exec``
     - differences of the two counts between the first records of two
       groups
   * - ``REPORT_RATE short long products label limit``
     - print the Montgomery product time from two groups, checked against
       the limit unless it is 0
   * - ``FETCH_RING queue addr bytes``, ``FETCH_CLEAR``
     - log every read address in the range as a descriptor fetch of the
       queue, and empty the log
   * - ``CHECK_FETCH_SHARE first count queue low high``
     - of the logged fetches from index ``first`` on, ``count`` are taken
       and the queue's number among them must lie from ``low`` to ``high``
   * - ``PORTS_RD haddr data mask resp raddr data mask resp``
     - a read of each register port, both started on the same edge
   * - ``SAVE_TIMING label store``
     - save the end of execute of the job just checked under the label, as
       the cycles from the mark to the record's write address less
       ``store``, and print the counts and write times
   * - ``FLIP_OPMEM_AT label offset bit``
     - flip the bit in every live word of the busy thread's partition at the
       saved end of execute plus the signed offset, counted from the mark
   * - ``FLIP_OPMEM_WORD bank ordinal bit``
     - flip the bit in one live word of one bank of the busy thread, the
       ordinal-th in row order modulo the number of live words
   * - ``FLIP_STAGE beats bit``
     - once the first result write address and the given number of write
       beats after it have been seen, flip the bit in every nonzero word of
       that thread's staging RAM
   * - ``KEY_FLIP slot word bit KEEP|PARITY``
     - flip the bit of a key-store word. ``KEEP`` flips the parity bit as
       well, so the word reads as a consistent wrong value
   * - ``KEY_WRITE slot word value``
     - write a key-store word with its parity
   * - ``CHECK_PREFIX addr bytes``
     - every byte was written, and the buffer holds a leading part of the
       bytes followed by zeros

Tests
=====

The default set runs with ``make test-top``. It keeps jobs above 512 bits to
one or a few per script, with short exponents where the job type allows, so
that every script stays short. The long set adds full-length exponents, more
keys and the 50-key timing runs with ``LONG=1``. The tests are listed below
with their seeds.

.. list-table::
   :header-rows: 1
   :widths: 20 7 73

   * - Script
     - Seed
     - Covers
   * - regs_reset
     - 101
     - an access on both ports in the first cycle after reset, SWEEP_BUSY, the
       reset value of every register of both ports and of every slot, and the
       interrupt lines
   * - regs_access
     - 102
     - the three write orders, a write and a read together, read-write
       fields, the refused values of
       SQ_SIZE, CQ_SIZE and WEIGHT, partial strobes on plain and side-effect
       registers, writes to read-only registers, undefined addresses, the two
       ignored address bits, doorbells beyond the ring size, ring registers
       refused while a queue is enabled
   * - rot_access
     - 103
     - slot registers outside LOADING, LOAD, word writes up to address 191 and
       the refused write at 192, LOCK, ZEROIZE and the generation count,
       refused commands and types, read-only and undefined addresses, owner
       tags of all queues while disabled
   * - reset_traffic
     - 104
     - reset with a host write half sent, with a read response held and with
       a root-of-trust write held, each followed by an access in the first
       cycle, a slot command during the sweep, back-to-back resets
   * - modexp_small
     - 105
     - MODEXP at 16, 17, 32, 47 and 64 bytes with exponents of 1 byte to L
       bytes, unaligned buffers
   * - modexp_corners
     - 106
     - base 0, 1 and N-1, exponents 0 and 1, 0^0, a slot field without
       KEY_SLOT, moduli with leading zero bytes
   * - dh_small
     - 107
     - DH at 128, 256 and 512 bits on seeded primes, base 2 and p-1
   * - modarith
     - 108
     - MODMUL, MODADD and MODSUB at 16 to 64 bytes with operands 0, 1 and N-1,
       MODRED with E from 1 to 2L, with a equal to N, and with E of 512
       bytes at L of 300
   * - job_errors
     - 109
     - EVEN_MODULUS and OPERAND_RANGE for every computed job type, nothing
       written, the queue goes on
   * - malformed
     - 110
     - every descriptor rule, including the formats of later job types, with a
       second job of the queue already taken, nothing read beyond the
       descriptor, recovery by disable and enable, fields ignored by a job type
   * - later_formats
     - 111
     - descriptors of MODINV, RSA_CRT, ECDSA_VERIFY, ECDH (with and without
       GEN_POINT) and X25519 with zero or small operands, each ending with the
       model's status, beside a MODADD, and the queue goes on
   * - out_of_order
     - 112
     - two jobs of one queue on both threads, the second finishing first (its
       result lands first), records in submission order
   * - cq_full
     - 113
     - a completion ring of two entries stalls its queue while another queue
       runs, acknowledgement one record at a time, phase wrap
   * - queue_enable
     - 114
     - several laps of three-entry rings, rings of two entries, disable and
       enable resetting the pointers and keeping the counters, a doorbell
       held while disabled
   * - owner_tag
     - 115
     - owner-tag write refused while active, accepted while disabled and
       resetting the ring pointers
   * - irq
     - 116
     - interrupt count and timer thresholds and their clearing by CQ_HEAD
   * - desc_error
     - 117
     - SLVERR and DECERR on a descriptor fetch, a doorbell taken in ERROR
       without a fetch, other queues go on
   * - operand_error
     - 118
     - SLVERR and DECERR on the first beat of a 1,536-byte input whose base
       takes three bursts, with the later bursts outstanding while the other
       thread is busy, then a job of another queue on the same thread
   * - write_error
     - 119
     - SLVERR and DECERR on a result write
   * - record_error
     - 120
     - DECERR on a record write with a later record of the queue waiting,
       dropped and counted, another queue goes on, recovery
   * - reset_busy
     - 121
     - reset with both threads busy, with operand reads outstanding and as a
       result write is issued, nothing written afterwards, an access in the
       first cycle, a fresh job
   * - parity_flip
     - 122
     - a bit flip in every live operand-memory word in the middle of a 512-bit
       DH ends in FAULT with nothing written, and the next job is clean
   * - dh_timing
     - 123
     - DH at 256 bits with three random bases and exponents, the other thread
       idle and then busy, and two more with the entropy source stalled, both
       counts equal over all eight, read latency within BUS_BUDGET, no overrun
   * - mm_rate
     - 124
     - Montgomery product time at 512 bits with both threads busy, printed
   * - backpressure
     - 125
     - random stalls on every channel, read interleaving, weights and an
       entropy stall with jobs on queues 0, 1 and 15, then an operand read error
       under the same conditions followed by a clean job
   * - draining
     - 126
     - CTRL.ENABLE = 0 with a job in flight: DRAINING, ring register and
       owner-tag writes refused, enable ignored, a doorbell held, the record
       written, then DISABLED with nothing more fetched
   * - dma_stress
     - 129
     - both threads load three 512-byte operands of three bursts each at the
       same time, with and without read interleaving, at least four reads
       outstanding together
   * - high_address
     - 128
     - rings near the top of the 64-bit space, operands and results that
       cross 4 GB boundaries, 2^63 and the last page
   * - deadlines
     - 127
     - DH at 256 bits with BUS_BUDGET at 0x60, 0x80 and 0x100. total_cycles
       grows by five budgets (one fetch, three operand reads, one result) and
       exec_cycles stays. A budget below the bus latency still completes
   * - queues_mixed
     - 301
     - all sixteen queues on both threads with weights from 1 to 255, rings
       of 2 to 64 entries that wrap, MODEXP, DH, MODMUL, MODADD, MODSUB and
       MODRED of 16 to 64 bytes, five rounds, every record in order
   * - queues_wrr
     - 302
     - sixteen queues of weights 1 to 8 kept eligible over a window of eight
       rounds (576 fetches), the share of each queue within 2w of its
       weight's part
   * - queues_error
     - 303
     - a malformed descriptor, an operand read error and a failed record
       write with a later record dropped, each on its own queue while the
       other queues finish every job, recovery of the three queues, DRAINING
       on two queues with jobs in flight on both threads, doorbell held,
       ring-register and owner-tag writes refused
   * - queues_drain_load
     - 308
     - CTRL.ENABLE = 0 at 0 to 1,000 cycles into a job, on a fresh queue and
       on queues with earlier records: DRAINING, owner-tag write refused, the
       record written, then DISABLED
   * - queues_isolation
     - 304
     - RSA_CRT jobs of two tenants on their own slots, a slot of the other
       tenant, a slot without the policy bit, an owner-tag write refused
       while DRAINING and accepted once DISABLED, a tag written just before
       enable, ZEROIZE of the slot a waiting job names, other queues' jobs
       checked each time
   * - queues_irq
     - 305
     - count and timer interrupts on six queues at once, partial
       acknowledgements restarting the timer, an acknowledgement written at
       six offsets around the record write of the next job
   * - queues_reads
     - 306
     - both threads load 1,536-byte unaligned inputs together, eight reads
       outstanding, both counts equal to those of the same job alone, no
       overrun
   * - queues_reset
     - 307
     - reset with both threads busy and sixteen queues holding jobs, reads of
       both ports in the first cycle after it, nothing written afterwards,
       registers at their reset values, a second reset as a write is
       issued, then a job on every queue
   * - queues_ring_4096
     - 309
     - submission and completion rings of 4,096 entries go round once with
       4,104 MODRED jobs at 16 bytes in batches of 1,024, each batch
       acknowledged before the next. The first job of a batch gives a
       checked result, and the others end with EVEN_MODULUS after their
       load to keep the run short. Every record is checked
   * - modexp_large
     - 130
     - MODEXP at 4,096 bits on one thread beside 1,536 and 3,072 bits on the
       other, each with a one-byte exponent
   * - dh_large
     - 131
     - DH in the same way on the MODP primes of RFC 3526 at 4,096, 1,536 and
       3,072 bits
   * - mm_rate_2048
     - 132
     - Montgomery product time at 2,048 bits with both threads busy, from
       exponents of 8 and 16 bytes, at most 240 cycles
   * - ed25519_formats
     - 133
     - ED25519_SIGN with messages of 0, 3 and 16,384 bytes and ED25519_PUBKEY,
       inline and with KEY_SLOT on slots that are not loaded, each ending with
       UNSUPPORTED beside a MODADD, and the queue goes on. Seven malformed
       Ed25519 descriptors (E above 16,384, L other than 32, GEN_POINT, a
       reserved bit) with nothing read beyond the descriptor. Slot type 2
       refused, policy bits 5 and 6 held
   * - cq_head_early
     - 135
     - CQ_HEAD written one past a MODADD record in the cycle after its
       write beat, with write responses 70 cycles after the last beat, on a
       ring of eight with a timer threshold of 150 and then a count
       threshold of 1. CQ_HEAD and CQ_TAIL read while the response is
       outstanding, and the interrupt lines low until at least 450 cycles
       after it. 28 jobs back to back on four queues with rings of 8, 4, 2
       and 8 entries, each acknowledged the same way, then a record that
       counts and starts the timer
   * - cq_head_early_error
     - 136
     - the same acknowledgement of a record whose write gets SLVERR, with a
       later job of the queue in flight. ERROR holds WRITE_ERROR and the
       record's index, the later record is dropped and counted, the
       interrupt stays low and another queue goes on. After recovery,
       CQ_HEAD one past a failed record written after its error response,
       then a failed record with a count threshold of 1 and no CQ_HEAD
       write, which is not counted, and CQ_HEAD at its own index, which
       starts no timer
   * - cq_head_early_room
     - 137
     - a ring of two with two jobs posted. The first record is acknowledged
       ahead of its response, and the second job then runs with no further
       CQ_HEAD write and its record counts, at three threshold settings and
       from both ring indices
   * - cq_head_early_random
     - 138
     - random traffic on six queues with completion rings of 2, 3, 4 and 8
       entries, IRQ_COUNT of 0, 1, CQ_SIZE - 1 and between, IRQ_TIMER of 0
       to 150, write responses 2 to 96 cycles after the last beat and W
       ready on 30 to 100 % of cycles. In 47 of 52 steps one queue's record
       is held at its write beat while other queues run, and CQ_HEAD is
       written one past it (37 times, 8 of them acknowledging earlier
       records too and 13 wrapping the head to 0), at the tail or not at
       all. CQ_HEAD and CQ_TAIL read while the response is outstanding, the
       interrupt lines watched through it and over the timer threshold
       after it, and a second job of a queue with one free entry run by the
       room rule. Four record writes fail, two with a later record dropped,
       and their queues recover. Records, interrupt lines and queue
       registers checked after every step
   * - rsa_crt_slot_1536
     - 141
     - RSA_CRT at 1,536 bits with a key from slot 1 and m of 0, 1, N-1, N and
       random, then ZEROIZE of the slot
   * - queues_wrr_window
     - 142
     - queues_wrr with the weights of long_queues_wrr (1 to 255) over three
       rounds (1,335 fetches), the share of each queue within 2w of its
       weight's part
   * - long_modexp
     - 201
     - MODEXP at 1,536, 2,048, 3,072 and 4,096 bits with full-length exponents
   * - long_dh
     - 202
     - DH at 1,536, 2,048, 3,072 and 4,096 bits
   * - long_dh_timing_part1 to long_dh_timing_part10
     - 2031 to 2040
     - DH at 2,048 bits with 50 random bases and exponents in ten parts, each
       on its own prime with five jobs while the other thread is idle and
       five while it is busy, and the last with two jobs behind stalled
       entropy. Both counts equal within each part and across the parts
       (long_dh_timing)
   * - long_mm_rate
     - 204
     - Montgomery product time at 2,048 bits with both threads busy, at most
       240 cycles
   * - long_modexp_corners
     - 205
     - modexp_corners at 1,536, 2,048, 3,072 and 4,096 bits: base 0, 1 and
       N-1, exponents 0 and 1, 0^0 and (N-1)^2
   * - long_queues_wrr
     - 401
     - queues_wrr with weights from 1 to 255 over six rounds (2,670
       fetches), then the ring of 4,096 entries of queue 0 wraps
   * - long_queues_mixed
     - 402
     - queues_mixed over forty rounds
   * - rsa_crt
     - 301
     - RSA_CRT at 128 and 512 bits with m of 0, 1 and N-1, m equal to N and
       above it, even p and even q, e of 1 and 2, qinv equal to p, a prime
       shorter than the key allows, a 512-bit slot key. MODEXP with exponents
       0 and 1 and MODINV with a of 0, 1 and p-1, a equal to p, an even prime
   * - rsa_slot_life
     - 302
     - load, lock, preparation and use of a 512-bit RSA slot. KEY_ACCESS after
       ZEROIZE, for another owner, a clear policy bit, L not equal to the key
       size, a wrong key type and a slot still LOADING, each on its own queue,
       which goes to ERROR with nothing written. LOCK of a key with an even p,
       which the preparation refuses so the slot returns to EMPTY. ZEROIZE
       right after a record and while PREPARING, reuse with a new key, a
       flipped dp word giving FAULT, and ZEROIZE at four delays after the
       thread takes a job (either outcome, then recovery)
   * - ecdsa_p192, ecdsa_p256, ecdsa_secp256k1
     - 303, 326, 327
     - ECDSA_SIGN on one curve each with d of 1, n-1 and random, digests of
       1, L and L+20 bytes, d of 0 and n. ECDSA_VERIFY with good and bad
       signatures, r of 0, s equal to n, and Q off the curve. The three
       scripts run side by side
   * - ecdh
     - 304
     - ECDH on the same curves with an input point and with GEN_POINT, d of 1,
       n-1, 0 and n, two points off the curve
   * - ecc_slot
     - 305
     - P-256 slot scalar for ECDSA_SIGN and ECDH. A curve over the same p with
       another b placed after the operands is not read, and its point of
       order 2 is refused with INVALID_POINT
   * - ecc_slot_access
     - 306
     - KEY_ACCESS on an ECC slot for a clear policy bit, another owner, an
       RSA_CRT job and an empty slot, and SCALAR_RANGE for a slot scalar of 0
   * - sig_zero
     - 307
     - SIG_ZERO with nothing written on curves y^2 = x^3 + b whose generator
       has order 3, one with x = 0 (r = 0 for every nonce) and two with
       d = -e/r mod 3 (s = 0 for every nonce)
   * - x25519
     - 308
     - the two vectors of RFC 7748, section 5.2, u on the twist, u of 0, 1,
       p, p+1 and 2^255-1, and u with bit 255 set
   * - pk_faults
     - 309
     - an operand-memory bit flip early and in the middle of a P-256
       signature, in a 512-bit RSA_CRT and in an X25519 ladder, each ending
       in FAULT with nothing written, then a clean signature
   * - pe_force
     - 310
     - the array result words held inverted for 200 cycles during a P-256 ECDH ladder end
       in FAULT with nothing written, and the queue goes on
   * - held_flip
     - 340
     - one data bit of an ALU write held for its bank in the operand memory
       inverted during a P-256 signature, FAULT with nothing written within
       10,000 cycles of the flip, then a clean signature on the same queue
   * - pk_reset
     - 311
     - reset with both threads in 512-bit RSA_CRT jobs and with both in P-256
       ECC jobs, nothing written afterwards, then a fresh signature
   * - rsa_crt_timing
     - 312
     - RSA_CRT at 512 bits over 13 keys, four with the other thread idle,
       three pairs started together on both threads, and three started
       together with a MODEXP of 256 to 1,024 bits on the other thread, both
       counts equal over all thirteen jobs
   * - ecdsa_timing
     - 313
     - P-256 ECDSA_SIGN over 10 scalars in the same way, and each of the first
       four at most 150,000 cycles from the doorbell write to the record. Two
       more signatures with a key from a slot, equal counts and the same
       limit
   * - rsa_crt_slot_128
     - 314
     - RSA_CRT at 128 bits with a slot key and m of 0, 1, N-1, N and random
   * - rsa_faults
     - 315
     - the array result words held inverted for 200 cycles at two points of a
       512-bit RSA_CRT, ending in FAULT through the check against e, and one
       live word flipped at four points, in a window-table entry or the
       accumulator, ending in FAULT with nothing written or OK with the
       model's result
   * - x25519_small_order
     - 316
     - X25519 on the points of order 4 and 8 of the curve and the twist, in
       canonical and non-canonical form, and twist points with scalars 0 and
       all ones
   * - store_flip
     - 317
     - every live operand-memory word flipped from 2,000 cycles before to 40
       cycles after the end of execute of 512-bit MODEXP and RSA_CRT, each
       ending in FAULT with nothing written or OK with the model's result,
       and the queue goes on
   * - stage_flip
     - 318
     - a staging-RAM word flipped at the first result write address and
       after two write beats of 512-bit RSA_CRT and MODEXP: FAULT with no
       result bytes, every byte written, the leading part of the result
       followed by zeros
   * - rsa_prep_probe
     - 319
     - one word of R^2 mod p changed and then the whole field cleared, with
       consistent parity, in the prepared area of a 512-bit RSA slot, and the
       same for R^2 mod q, each job ending in FAULT with nothing written, then
       the slot prepared again signs correctly
   * - prep_faults
     - 320
     - a prepared word of an RSA slot with broken parity ending in FAULT, and
       a word of R^2 mod p and of R^2 mod n of a P-256 slot changed with its
       parity kept under ECDH and ECDSA_SIGN, each ending in FAULT with
       nothing written or OK with a correct result or a signature that
       verifies
   * - x25519_blinding
     - 321
     - X25519 with every entropy word 0 and then all ones from a reset on, so
       that both threads blind with t = 0 and t = 2^64-1 and start from Z = 1
       and Z = 2^64-1. The two vectors of RFC 7748, section 5.2, its first
       iteration, a point of order 8, u of 9, 0 and 1 and two twist points,
       each with the model's result
   * - ladder_force
     - 322
     - the array result words held inverted for 200 cycles at two points of
       a P-256 ECDSA_SIGN and of an X25519 ladder (one on the curve, one on
       the twist), each ending in FAULT with nothing written, then a clean
       X25519 job. The points of the signature lie 20,000 and 60,000 cycles
       after the thread takes it, inside the ladder for any signature time
       from the specification's limit to that of this release
   * - x25519_force_sweep
     - 335
     - the array result words held inverted for 200 cycles in twenty X25519
       jobs on random u, the force starting 18,300 to 20,770 cycles after
       the thread takes the job in steps of 130 cycles. The points were
       chosen when the first ladder step started 18,443 cycles into the job
       (``tb_core`` on one X25519 vector of ``make test-seq``, with
       ``+step_addr`` at ``x25519_step``) and a step took 316 cycles, so
       that they ran from shortly before the ladder to about its sixth step.
       A step now takes 302 cycles. Each job must end in FAULT
       with nothing written or OK with the model's result
   * - wq_force
     - 337
     - the array's write queue of the busy thread held full for 400 cycles,
       20,000 cycles into a P-256 ECDSA_SIGN and 6,000 cycles into a 512-bit
       RSA_CRT, so that result words are dropped. Each job must end in FAULT
       with nothing written, and a clean P-256 signature follows
   * - x25519_order4_force
     - 336
     - two X25519 jobs from a reset with every entropy word
       0x0123456789ABCDEF, one on the curve and one on the twist, with the
       array result words held at all ones so that one ladder point ends a
       step with X = Z and the next step doubles it. For entry 1 the force
       starts one cycle after the first word of XP[0] and covers the step's
       last train but not the product into XPROD, and for entry 0 it ends
       one cycle before the last word of XP[1]. The step is the first from
       step 12 on whose successor doubles that entry, taken from the blinded
       scalar with h = 8·l or 8·l'. Each job must end in FAULT with nothing
       written, then a clean X25519 job follows. The force is timed from
       ``WAIT_FETCH`` at the ROM address of ``x25519_step``, which the
       generator takes from an assembly of the shipped sources, for the
       step's own fetch. It starts 291 cycles after that fetch for entry 1
       and 281 for entry 0. These offsets were read from the array's write
       port in a simulator trace of this script (first word of XP[0] 290
       cycles after the fetch in every step from the second on, 302 cycles
       a step), and they did not change when the ADD before the ladder
       moved it by 10 cycles. With a ROM whose final check on the doubled X
       values was disabled (one SEL word), both jobs ended with OK and wrote
       a result. A change of the ladder step, the array or the operand
       memory can still move the offsets. They are read again by running
       the script with the plusarg ``+fetch_trace=420``, with which the
       bench prints every array write address for 420 cycles after each
       ``WAIT_FETCH`` as cycles from the fetch
   * - x25519_twist_blinding
     - 337
     - the twist point u = 3, of order 4·l', with k = 4·l' - 4 on thread 0
       and k = 4·l' + 4 on thread 1 (4·l' + 2^65 - 4 for the word
       2^64 - 1), every entropy word 1, 3, 2^64 - 1 and 0 from a reset on,
       so that t and Z take that word (Z with bit 0 set). Each job must end
       with OK and the model's result. With the twist blinded by 4·l', as in
       release 1.0, the odd words double a ladder point into T for the
       scalars that the sequencer design document lists (section X25519),
       and those jobs end in FAULT
   * - x25519_order_corners
     - 338
     - X25519 on the points of order 4 (u = 1) and 8 of the curve, of
       order 4 (u = p - 1) on the twist and of order 2 (u = 0), each giving
       the all-zero result of RFC 7748, and on points of order 8·l, l,
       2·l' and 4·l', with the scalars 4·l ± 4, 2^255 - 8 and 4·l' ± 4. The
       orders and the results are checked against the cryptography package
       in the model's own tests. The twist has no point of order 8
   * - ecc_fixed_entropy
     - 323
     - P-256 ECDSA_SIGN and ECDH, with an input point and with GEN_POINT,
       with every entropy word 0x0123456789ABCDEF, all ones and 0 from a
       reset on. The nonce is then s + 1 equal words reduced mod n in either
       word order, so the signature bytes are compared with the model's, and
       the word 0 gives SIG_ZERO with nothing written. ECDH gives the model's
       result each time
   * - ecdh_zero_entropy
     - 324
     - ECDH with an input point and with GEN_POINT on each of the seven
       curves with every entropy word 0 from a reset on, each giving the
       model's result
   * - ecc_checks
     - 325
     - the input checks of P-256 jobs in the specification's order.
       EVEN_MODULUS for an even n in ECDSA_SIGN and ECDSA_VERIFY,
       INVALID_POINT for G off the curve in both and for ECDH with GEN_POINT,
       SCALAR_RANGE ahead of it for d of 0, and INVALID_POINT for Qx and Px
       that satisfy the curve equation only after reduction mod p
   * - rsa_crt_large
     - 328
     - RSA_CRT with an inline key at 4,096 bits on one thread beside 1,536
       and 3,072 bits on the other
   * - rsa_crt_short_primes
     - 329
     - RSA_CRT in the same way at 4,096, 1,536, 3,072 and 128 bits with
       inline keys whose primes fill their top 64-bit word with 1 to 57 bits
       (1,985 and 2,017, 705 and 740, 1,500 and 1,473, 40 and 57 bits). The
       keys come from seed 336, and the model's self-test checks them
       against the cryptography package
   * - rsa_crt_prime_lengths
     - 330
     - RSA_CRT at 512 bits over 10 inline keys whose primes have 193 to 256
       bits, p and q of different lengths in most, four with the other
       thread idle and three pairs on both threads, both counts equal over
       all ten
   * - ecdh_p521
     - 331
     - one P-521 ECDH with an input point
   * - ecc_slot_p224
     - 332
     - ecc_slot's weak curve placed after the operands of a P-224 slot job,
       not read, and its point of order 2 refused
   * - store_flip_ecc
     - 333
     - store_flip on P-192 ECDSA_SIGN at 300, 20 and 0 cycles before and 6
       cycles after the end of execute
   * - prep_faults_ecc
     - 334
     - the four disturbed constants of long_prep_faults in a P-192 slot,
       without the RSA slot
   * - write_error_early
     - 501
     - MODADD at L = 505 with results split 16, 3 and 13 beats at the 4 KB
       line and other splits, SLVERR or DECERR on the first or a middle write
       burst with responses 6 or 11 cycles after the last beat. The job
       writes no later burst and ends with WRITE_ERROR, both threads go idle,
       the queue drains to DISABLED, and a following job on each thread
       writes none of the first job's words
   * - write_error_stalled
     - 502
     - the same with write responses 7, 8, 9, 11, 20 and 24 cycles after the
       last beat and W ready on about 30 % of cycles
   * - read_error_offered
     - 507
     - SLVERR or DECERR on input byte 0, 29 or 63 of ECDH and ECDSA_VERIFY
       on inline P-192 and RSA_CRT with an inline 512-bit key, read latency
       20 to 40 cycles, while later operand reads wait to be issued.
       DMA_ERROR, nothing written, no later read, no assertion failure
   * - deadline_latency
     - 503
     - MODADD at L = 16 with every first read beat at half the budget, one
       cycle below it and exactly at it, for budgets of 44, 96 and 222, in
       one count group per budget, with OVERRUN unchanged
   * - deadline_busy
     - 504
     - MODADD at L = 16 posted at eleven distances behind a MODADD at L = 512
       on the other thread, whose 16-beat operand reads delay its descriptor,
       with counts equal to an idle other thread and no overrun
   * - deadline_busy_dh
     - 505
     - the same with DH at L = 16 at five distances
   * - deadline_store
     - 134
     - a short job's result written behind the other thread's 512-byte
       result, with write responses at the budget, with no overrun
   * - deadline_no_operand
     - 506
     - jobs that read no operand (ED25519_SIGN and ED25519_PUBKEY answered
       UNSUPPORTED, inline and with KEY_SLOT, KEY_ACCESS, MALFORMED, a P-192
       slot preparation and ECDH with KEY_SLOT and GEN_POINT), each with no
       overrun
   * - counts_modulus_length
     - 143
     - MODMUL, MODEXP, MODRED and MODINV at L = 25 with a 25-byte and an
       8-byte modulus, and DH at L = 24 with a 192-bit and a 62-bit prime,
       with equal counts in each group
   * - counts_curve_length
     - 343
     - ECDH with GEN_POINT and ECDSA_SIGN with d = 0 at L = 32 on P-256 and
       on P-192, with equal counts in each group
   * - modinv_e
     - 344
     - MODINV at L = 16 with E of 0, 529 and 65,535 and at L = 40 with E of
       0, 9,860 and 1,023, with equal counts and no assertion failure
   * - ecdh_subgroup
     - 341
     - ECDH on W-25519 (cofactor 8) with a random point outside the subgroup
       of G, the point of order 2 with odd d, an outside point with d = 0 and
       one from a slot, each ending with INVALID_POINT and nothing written,
       and a multiple of G giving d·P
   * - slot_bits
     - 342
     - LOCK of a P-192 slot with SLOT_BITS of 1,400, 1,536, 2,048, 4,096,
       8,191, 3,000, 191 and 522, each refused with the slot LOADING, then 192
       accepted and used by ECDSA_SIGN. A P-521 slot at 522 and 521, and an
       RSA_CRT slot at 127, 4,097 and 128
   * - long_rsa_crt
     - 401
     - rsa_crt at 1,536, 2,048, 3,072 and 4,096 bits, inline and slot keys
   * - long_rsa_latency
     - 402
     - RSA-2048 CRT with an inline key and with a slot key, each at most
       160,000 cycles from the doorbell write to the record
   * - long_ecdsa_p224, long_ecdsa_p384, long_ecdsa_p521,
       long_ecdsa_brainpoolp256r1
     - 403
     - ecdsa on P-224, P-384, P-521 and brainpoolP256r1, one script per
       curve. Every part draws from seed 403 as the single script of the
       four curves did, so each holds the same keys, digests and expected
       records as its quarter of that script
   * - long_ecdh
     - 404
     - ecdh on P-224, P-384, P-521 and brainpoolP256r1
   * - long_ecc_slot
     - 405
     - ecc_slot on the six other curves
   * - long_rsa_crt_timing_part1 to long_rsa_crt_timing_part5
     - 4061 to 4065
     - RSA-2048 CRT over 60 keys in five parts, each of four keys with the
       other thread idle, three pairs on both threads and two started
       together with a MODEXP of 512 to 4,096 bits on the other thread. Both
       counts equal within each part and across the parts
       (long_rsa_crt_timing), and the jobs alone at most 160,000 cycles from
       the doorbell to the record
   * - long_ecdsa_timing_p256_part1 to _part5, long_ecdsa_timing_p521_part1
       to _part5
     - 4071 to 4075, 4081 to 4085
     - ECDSA_SIGN on P-256 and P-521 over 50 scalars in five parts of ten
       in the same way (long_ecdsa_timing_p256, long_ecdsa_timing_p521)
   * - long_ecdh_timing_p256_part1 to _part5, long_ecdh_timing_p521_part1
       to _part5
     - 4091 to 4095, 4101 to 4105
     - ECDH on P-256 and P-521 over 50 scalars in the same way
       (long_ecdh_timing_p256, long_ecdh_timing_p521)
   * - long_x25519_timing_part1 to long_x25519_timing_part5
     - 4111 to 4115
     - X25519 over 50 scalars in the same way (long_x25519_timing)
   * - long_x25519_twist_blinding
     - 415
     - x25519_twist_blinding with the words 5, 7, 2^63 - 1,
       0x0123456789ABCDEF, 2 and 2^64 - 2
   * - long_store_flip
     - 412
     - store_flip on P-256 ECDSA_SIGN
   * - long_prep_faults
     - 413
     - prep_faults with the n0' words of p and n, and with broken parity in
       R^2 mod p and R^2 mod n of the P-256 slot
   * - long_zeroize_sweep
     - 414
     - ZEROIZE of a 512-bit RSA slot at fifteen delays from 160 to 640
       cycles after the thread takes the job, every two cycles from 290 to
       304, where the outcome turns from KEY_ACCESS to OK. Each job ends with
       KEY_ACCESS and nothing written or OK with the signature of the old
       key, and its queue recovers

The product time is the difference in exec_cycles between two MODEXP jobs
whose exponents differ by 8 * (L/2 - L/4) bits, divided by the number of
extra products. It counts one squaring per bit and one multiplication per
window of five bits (four above 2,048 bits).

SHA-512 core testbench
======================

The SHA-512 core is tested alone by ``dv/sha512/tb_sha512.sv`` under ``make
test-sha512``, with generator seed 7 (``SHA_SEED``) and bench seed 1
(``SEED``). Two cores run side by side on models of the lane ports that
refuse each request with the probability given per case. The expected
digests come from Python's hashlib, and the bytes past the message end are
random and nonzero. Every case checks the eight digest words, that exactly
eight words are written in address order at the destination, and, where
every grant is given, the cycle count 28 + 83·N of the SHA-512 core design,
section Timing. The groups are listed below. Within a group the cases of one
core run back to back and the two cores run at once.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Cases
     - Refused
     - Covers
   * - ``fips_abc``, ``fips_msg896`` and their ``_refused`` runs
     - 0 %, 50 %
     - the one-block and two-block SHA-512 examples of FIPS 180-4, with the
       digests of ``dv/tests/fixtures/fips180_sha512.txt``
   * - ``len_0`` to ``len_300``
     - 0, 25 and 60 % in turn
     - every message length from 0 to 300 bytes, hence every tail byte count
       and every position of the 0x80 byte and of the length in one, two and
       three blocks
   * - ``len_16384``, ``len_16384_refused``, ``len_16383``, ``len_16377``
     - 0 to 50 %
     - the longest message and two tails below it, 129 blocks
   * - ``split_W0_W1``
     - 0, 25 and 60 % in turn
     - one input of 203 bytes split into segment 0 of W0 words, segment 1 of
       W1 words and the message, for no segment, each segment alone at 1 to
       15 words and both at 1, 2, 4, 7, 8 and 15 words each
   * - ``starved_300``, ``starved_split_4_8``
     - 95 %, 97 %
     - reads refused so often that a block waits for its words
   * - ``timing_W0_W1_L_a`` to ``_d``
     - 40 %
     - four hashes of each of six sizes, from an empty input to 15 + 15
       words and 1,000 bytes, with other data and addresses but one grant
       pattern seeded in the handshake cycle, two back to back on each core.
       Copies b and c must take the cycles of copy a.
   * - ``seed_only``, ``prefix_message``, ``r_a_message``,
       ``r_then_a_message``, ``segments_only``, ``segment_only``
     - 0 to 60 %
     - the inputs of the signing steps, and segments with an empty message
   * - ``reset_cut_C`` and ``reset_after_C``
     - 0 %
     - reset for three cycles after cycle C of a three-block hash, at C = 5,
       90, 150 and 200 with no digest word written and at C = 269 and 272
       with exactly the first one and four written, every request, ready and
       idle low in reset, then a hash offered in the first cycle after reset

``make test-sha512-gate`` runs the same cases on the netlist of ``make
synth-unit SYN_UNIT=ipk_sha512``, whose registers
start unknown. It needs that netlist, so it is not part of ``make test``.

Cover points
============

The cover points of the requirements and the specification are listed below
with the scripts that reach them. A point is met when every script named for
it in the default set passes. The scripts of the long set reach the same
points at full size, and a point that names no default script is met only by
the long set.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Cover point
     - Default set
     - Long set
   * - moduli of 128, 1,536, 3,072 and 4,096 bits
     - modexp_small, dh_small, modexp_large, dh_large
     - long_modexp, long_dh
   * - base 0, 1 and N-1, exponents 0 and 1
     - modexp_corners, dh_small, rsa_crt
     - long_modexp_corners, long_rsa_crt
   * - even modulus, operand not below the modulus
     - job_errors
     -
   * - bit flip in operand memory during a private job, FAULT, nothing
       written
     - parity_flip
     -
   * - reset with both threads busy, access in the first cycle after
       reset
     - reset_busy, regs_reset, reset_traffic
     -
   * - reset in the middle of register traffic
     - reset_traffic
     -
   * - SLVERR and DECERR on descriptor, operand, result and record
     - desc_error, operand_error, write_error, record_error
     -
   * - read error with bursts outstanding, next job on the same thread
     - operand_error
     -
   * - two jobs of one queue out of order
     - out_of_order, record_error
     -
   * - full completion ring
     - cq_full
     -
   * - ring wrap and phase inversion
     - queue_enable, cq_full
     -
   * - equal cycle counts, other thread idle and busy
     - dh_timing
     - long_dh_timing
   * - phase deadlines follow the bus budget
     - deadlines
     -
   * - entropy wait outside the counts
     - dh_timing
     -
   * - DRAINING with a job in flight
     - draining
     -
   * - random backpressure and read interleaving
     - backpressure, dma_stress
     -
   * - reads of both threads outstanding together
     - dma_stress
     -
   * - two 2,048-bit Montgomery products per 240 cycles
     - mm_rate_2048
     - long_mm_rate
   * - sixteen queues active, rings of 2, 3 and 4,096 entries wrapping
     - queues_mixed, queues_ring_4096
     - long_queues_wrr
   * - weighted round-robin shares
     - queues_wrr
     - long_queues_wrr
   * - weighted round-robin shares over a long window
     - queues_wrr_window
     - long_queues_wrr
   * - queue error beside running queues, recovery, DRAINING with jobs
       in flight
     - queues_error, queues_drain_load
     -
   * - another tenant's slot, missing policy bit, owner-tag write
       refused, ZEROIZE against a waiting job
     - queues_isolation
     -
   * - interrupts of several queues, partial acknowledgement,
       acknowledgement beside a record write
     - queues_irq
     -
   * - CQ_HEAD written before a record's write response
     - cq_head_early, cq_head_early_error, cq_head_early_room,
       cq_head_early_random
     -
   * - eight reads outstanding with equal counts
     - queues_reads
     -
   * - reset in mid-traffic on sixteen queues, access on both ports in
       the first cycle
     - queues_reset
     -
   * - RSA_CRT at 128, 1,536, 3,072 and 4,096 bits with inline keys, and
       at 128 bits with a slot key
     - rsa_crt, rsa_crt_slot_128, rsa_crt_large, rsa_crt_short_primes
     - long_rsa_crt
   * - RSA_CRT with a slot key at 1,536 bits
     - rsa_crt_slot_1536
     - long_rsa_crt
   * - RSA_CRT with slot keys at 2,048 to 4,096 bits
     -
     - long_rsa_crt
   * - P-521's nine-word field
     - ecdh_p521
     - long_ecdsa_p521, long_ecdh, long_ecc_slot, long_ecdsa_timing_p521
   * - ECC scalars 0, 1 and n-1, points off the curve
     - ecdsa_p192, ecdsa_p256, ecdsa_secp256k1, ecdh, ecc_slot,
       ecc_slot_access
     -
   * - nonce giving r or s of zero
     - sig_zero, ecc_fixed_entropy
     -
   * - bit flip during a signature, PE fault during a ladder, failed
       verify-after-sign
     - pk_faults, pe_force, held_flip, ladder_force, x25519_force_sweep,
       x25519_order4_force, rsa_slot_life, rsa_faults, wq_force
     -
   * - bit flip in operand memory around the end of execute and in the
       staging RAM during write-out
     - store_flip, store_flip_ecc, stage_flip
     - long_store_flip
   * - prepared constants changed after the preparation
     - rsa_prep_probe, prep_faults, prep_faults_ecc
     - long_prep_faults
   * - X25519 points of small order on the curve and the twist
     - x25519, x25519_small_order, x25519_order_corners
     -
   * - X25519 blinding with t = 0 and t = 2^64-1
     - x25519_blinding
     -
   * - X25519 scalars near the twist order with odd and even blinding words
     - x25519_twist_blinding
     - long_x25519_twist_blinding
   * - reset with both threads in RSA_CRT and in ECC jobs
     - pk_reset
     -
   * - slot life, ZEROIZE races, key isolation between tenants
     - rsa_slot_life, ecc_slot, ecc_slot_access
     - long_zeroize_sweep
   * - inline curve beside a slot scalar never read
     - ecc_slot, ecc_slot_p224
     - long_ecc_slot
   * - RSA-2048 CRT within 160,000 cycles
     -
     - long_rsa_latency, long_rsa_crt_timing
   * - P-256 ECDSA_SIGN within 150,000 cycles
     - ecdsa_timing
     - long_ecdsa_timing_p256
   * - equal counts of private jobs over 10 keys and over primes of
       different lengths, other thread idle and busy
     - rsa_crt_timing, rsa_crt_prime_lengths
     -
   * - equal counts of private jobs over 50 keys, other thread idle and
       busy
     -
     - long_rsa_crt_timing, long_ecdsa_timing_p256,
       long_ecdsa_timing_p521, long_ecdh_timing_p256,
       long_ecdh_timing_p521, long_x25519_timing

Port assertions
===============

The bench checks the ports with the assertions listed below. A failure counts
against the running script.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - ``ar_hold``, ``aw_hold``, ``w_hold``
     - valid stays high and the payload stable until ready
   * - ``ar_shape``, ``aw_shape``
     - INCR, 16-byte beats, at most 16 beats, cache 4'b0011, prot 3'b000,
       read IDs 0 to 7, write IDs 0 to 2
   * - ``ar_page``, ``aw_page``
     - no burst crosses a 4 KB boundary
   * - ``w_last``
     - set on the last beat of each write burst only
   * - ``b_hold``, ``r_hold``, ``b_known``
     - register port responses stay valid and stable until taken, and their
       valid signals are never unknown
   * - outstanding reads
     - at most eight, and at most four for the IDs of one thread
   * - reset
     - every valid and ready output and ``o_irq`` low from the first edge of
       a reset, and AWREADY, WREADY and ARREADY of both register ports high in
       the first cycle after it
   * - register ports
     - no B before both AW and W were taken, no R before AR was taken

Readings of the specification
=============================

The tests encode the readings below where the specification leaves a choice.

* A record is counted once its write response has arrived, so registers that
  depend on it are read 32 cycles after the record lands in memory, and the
  rise of an interrupt is polled. The fall of an interrupt is checked on the
  first read after the CQ_HEAD write.
* An opcode outside the job-type table, including 0x1F, is malformed.
* After a failed record write CQ_TAIL is not checked until the queue is
  enabled again, because the model's tail passes the failed record, which
  it leaves out of the count instead.
* The slot address after ZEROIZE is not checked.
* The Montgomery product count of the rate tests assumes the fixed window of
  the private exponentiations for MODEXP as well.
* A queue that is skipped by the arbiter while its turn lasts loses no share
  in the long run, so every queue kept eligible gets its weight's part of the
  fetches to within two partial rounds.
* A CQ_HEAD write that leaves records unacknowledged restarts the timer even
  when it acknowledges nothing new.
* A job is in flight from its grant, so CTRL.ENABLE = 0 while the job
  fetches or loads gives DRAINING, and the job's record is written.
* RSA_CRT ends with FAULT when its result raised to e differs from m, which is
  how a wrong dp, dq or qinv shows. EVEN_MODULUS covers an even p or q, and
  OPERAND_RANGE e even or below 3, m not below p·q, qinv not below p, and a
  prime of 64(ceil(L/16) - 1) bits or fewer. With a slot key, e is the low
  ceil(SLOT_BITS[28:16] / 8) bytes of word 160, at least 1 and at most 8.
* A LOCK whose RSA key has an even or short prime leaves the slot EMPTY with
  its generation incremented, because the preparation refuses the key. The
  model assumes that ECC keys are always prepared.
* An ECC job with an even field prime ends with EVEN_MODULUS. The curve
  coefficients and the generator are not range-checked.
* ECDSA_VERIFY with r or s of 0 or not below n ends with VERIFY_FAIL, as in
  FIPS 186-5, and not with SCALAR_RANGE. Q off the curve, or with a coordinate
  not below p, ends with INVALID_POINT.
* ECDH checks the point before the scalar. The tests never break both.
  The specification lists G among the checks of ECDSA_SIGN and ECDSA_VERIFY
  only, so no script runs ECDH with an input point on a curve whose G is
  off it.
* ECDSA_SIGN with any nonce whose point has x = 0 mod n, or whose s is 0,
  ends with SIG_ZERO, also when the nonce is 0 mod n on a curve of order 3.
* X25519 has no error status. u of 0 gives a result of 0 with status OK.
* A slot's key size is ceil(SLOT_BITS[12:0] / 8) and L must equal it for
  RSA_CRT too, so an RSA slot job has L = ceil(bits(N) / 8).
* The time of a job from the doorbell is counted from the start of the
  doorbell write on the register port.
* SWEEP_BUSY rises only for the sweeps after reset. The public-key scripts
  still wait for it to fall before a slot command, as software would, and
  rsa_slot_life checks it and writes ZEROIZE right after a record.
* Two jobs of one queue posted with one doorbell are both taken before the
  first can end with KEY_ACCESS, so both get records.
* The specification does not say when a result leaves operand memory. A bit
  flip that lands after the result was read for the store cannot change what
  is written, so a flip near the end of execute may end in FAULT with nothing
  written or in OK with the model's result, and in nothing else.
* A parity error in the staging RAM during write-out is the one case in
  which FAULT leaves bytes in the output buffer: the words already sent, and
  zeros for the rest of the result, with ``result_bytes`` of 0. The
  status-code rules of the specification do not list this exception.
* A prepared constant that is wrong with consistent parity must never
  release a wrong result. An RSA_CRT signature computed with a wrong R^2 mod
  p or mod q is wrong modulo that prime, so the check against e must end the
  job with FAULT. An ECC job may not use the changed word, so it ends in
  FAULT or with a correct result.
* X25519 clamps the scalar to a multiple of 8, so every point of order 4 or
  8 gives a result of 0 with status OK.

Running
=======

The default set runs with ``make test-top`` and the long set with
``make test-top LONG=1``. Every script runs as a simulation of its own, so
the scripts share the job slots of ``make -j``, and ``TOP_SCRIPT=NAME`` runs
one script alone. Named on its own, the target runs in the simulator, which
compiles the bench for every script. Writing the long set's keys takes the
model about five minutes. Tests that fail stay in the set and are listed in
the known-issues list.

``make test``, and with it ``make check``, runs the runs of the coverage set
as Verilator builds with line and branch coverage, one build of ``tb_top``
shared by its scripts, and every other run once in the simulator, which
compiles the bench for each script (coverage closure document, section
Coverage set). ``make coverage`` judges the merged data of the coverage runs
and the cover points of this plan from the logs of every script. The
simulator also runs the proof benches in ``make formal-ci``, the mutant runs
and the netlist runs. Every log is judged by ``tools/check_sim_log.py``
whichever simulator wrote it. The Verilator runs take the seed of the
simulator's runs and start from a random state of that seed
(``+verilator+rand+reset+2``).

Verilator with coverage runs the top-level bench at about 3,200 cycles a
second of processor time (rsa_crt_large, 890,136 cycles in 279 s at a load
average of about 30 on the 8 processors), against about 7,800 in the
simulator, and the same build without coverage points at about 3,300, so
the points cost about a fifth. Every run of the default set under Verilator
would take ``make check`` to about 300 to 370 minutes of processor time,
which is why only the coverage set runs there.

A clean-clone run of ``.ci/run`` on this tree, with an empty HOME, passed
in 50.1 minutes of wall time and 16,706 s (278 minutes) of processor time
(GNU time over the whole run), on 8 processors shared with the long set at a
load average of about 25 to 45. Inside it, ``make mutants`` took 2,165 s of
processor time for 43 rows (M42 waived), and every task of ``make
formal-ci`` passed, ``seq-bmc`` in 1,229 s of wall time against its limit of
1,800 s. The long set's simulations were paused for 12 of the 20 minutes
in which the sequencer tasks ran, and the simulator runs of the check were
lowered in priority for the last six minutes of ``seq-bmc``. The tree before took 22.2
minutes and 163 minutes on 8 quiet processors (1,236 s in ``make mutants``
for 41 rows), and the release tree 19.4 minutes and 142 minutes. The target aims at 200 minutes of processor time, within which a
machine of 2 processors ends it inside the 120 minutes of continuous
integration, and at half an hour on 8 processors.

The 50-key scripts of the long set are split into parts of five or ten
keys (section Tests), each on a seed of its own, so that they run side by
side under ``make -j``. After the parts of one script have run, a step
compares the lines ``counts GROUP`` that each part prints for
``EXPECT_EQUAL_COUNTS`` and requires every part to give every group the same
exec_cycles and total_cycles. Its result is written as a bench log under the
script's name (``build/top/long_dh_timing.log``) with one case,
``PASS long_dh_timing`` or ``FAIL long_dh_timing``, and judged like the
others, so the requirement of equal counts over 50 keys is checked across
all parts. The bench prints the record of every job as it checks it, so a
run that is stopped shows how far it came.

The processor time of the long set, estimated from its jobs and their
cycles, is given below at the simulator's 7,800 cycles a second. The
cycles of the scripts that were run on this release come from the table
further below. The others are the number of jobs times the cycles of one
job, as given with each row.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - Script
     - Cycles (million)
     - Processor time (min)
     - Basis
   * - long_dh_timing, 10 parts
     - 68
     - 145
     - 102 jobs of about 0.67 million, half of them beside a 4,096-bit exponent on the other thread, by the stopped run of the previous release
   * - long_ecdsa_timing_p521, 5 parts
     - 39
     - 83
     - 50 jobs of about 0.78 million, by the stopped run of the previous release
   * - long_ecdh_timing_p521, 5 parts
     - 37
     - 79
     - 50 jobs of about 0.74 million, previous release
   * - long_rsa_crt
     - 22
     - 47
     - previous release
   * - long_dh
     - 10
     - 21
     - previous release
   * - long_rsa_crt_timing, 5 parts
     - 7.8
     - 17
     - run, 60 jobs
   * - long_ecc_slot
     - 6.9
     - 15
     - run
   * - long_ecdh_timing_p256, 5 parts
     - 6.3
     - 13
     - run, 50 jobs
   * - long_modexp_corners
     - 5.4
     - 12
     - run
   * - long_ecdsa_timing_p256, 5 parts
     - 5.2
     - 11
     - run, 50 jobs
   * - long_modexp
     - 5.1
     - 11
     - run
   * - long_x25519_timing, 5 parts
     - 4.8
     - 10
     - run, 50 jobs
   * - long_queues_wrr, long_ecdh, long_ecdsa_p521
     - 12.9
     - 28
     - run
   * - the other nine scripts
     - 9.6
     - 21
     - run
   * - whole long set
     - 240
     - 513
     -

The three timing scripts on P-521 and at 2,048-bit DH take about 60 % of the
set. Split into parts, the longest single simulation is long_rsa_crt, at
about 47 minutes, so on 8 processors the set takes at least an hour of wall
time. Under Verilator with coverage (``make coverage LONG=1``) the set takes
about 2.4 times as long.

``make test-gate`` runs the netlist of ``make synth`` from unknown register
and RAM values under ``tb_gate``, which checks every control output of the
four ports in and after reset, and under ``tb_top`` with the scripts
top_desc_error and top_irq, whose cycle counts must equal those of the RTL
(layout document, section Gate-level simulation). It needs the netlist of
``make synth``, so it runs outside ``make check``.

The scripts added to the default set or changed in this release were run
one script per simulation, two simulations at once, on a loaded machine.
Their results are listed below. ecdsa_timing and ecdh_zero_entropy were
run again after the ECC programs for two feeder lanes were merged, and the
table gives those runs. ladder_force (978,339 cycles before that merge),
x25519_force_sweep and x25519_order4_force were run on the X25519 program
with the product of the doubled X values, ladder_force in one simulation
after x25519, x25519_small_order and x25519_blinding, which passed as well.
x25519_order4_force was run again on the merged tree after its force
windows were taken from a trace of that tree, and the table gives that run.
ecdsa_timing was run once more after the changes to the ladder step, the
operand memory and the result writer. The other ECC figures come from the
programs before that merge. After the twist's blinding multiplier became
8·l', x25519 (799,138 cycles), x25519_small_order (666,194), x25519_blinding
(1,334,502), ladder_force, x25519_force_sweep and
x25519_order4_force were run again with ``make test-top TOP_SCRIPT=NAME``
and passed, and the table gives those runs for the last three and for the
two new X25519 scripts. rsa_crt_slot_1536 and queues_wrr_window, which
give the default set two points that the long set alone reached, were run
with ``make test-top TOP_SCRIPT=NAME`` at a load average of about 45 on the
8 processors. The simulation took 5.8 minutes of wall time and 65 s of
processor time for rsa_crt_slot_1536 and 6.3 minutes and 88 s for
queues_wrr_window, compile included. The four cq_head_early scripts were run
on this tree with ``make test-top TOP_SCRIPT=NAME``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 10 52

   * - Script
     - Cycles
     - Result
     - Figure
   * - modexp_large
     - 38,741
     - pass
     -
   * - dh_large
     - 3,091,093
     - pass
     -
   * - mm_rate_2048
     - 75,038
     - pass
     - 184.2 cycles per 2,048-bit Montgomery product per thread, both
       threads busy (limit 240)
   * - queues_ring_4096
     - 2,064,844
     - pass
     -
   * - ecdsa_p192
     - 1,138,910
     - pass
     -
   * - ecdsa_p256, ecdsa_secp256k1
     - 1,560,306 each
     - pass
     -
   * - ecdsa_timing
     - 1,340,583
     - pass
     - 148,580 to 149,040 cycles from the doorbell to the record with an
       inline key and 145,848 and 145,884 with a slot key (limit 150,000).
       Equal counts within each kind
   * - ladder_force
     - 695,516
     - pass
     -
   * - x25519_force_sweep
     - 2,655,784
     - pass
     - FAULT with nothing written for all 20 jobs
   * - x25519_order4_force
     - 403,667
     - pass
     - FAULT with nothing written for both forced jobs, with the force timed
       from the fetch of ``x25519_step``. The trace of ``+fetch_trace=420``
       gives the first word of XP[0] 290 cycles after the fetch in both
       forced steps. Against the ROM with the final check on the doubled X
       values disabled, both jobs ended with OK and wrote a result
   * - x25519_twist_blinding
     - 540,530
     - pass
     - OK and the model's result for all eight jobs. On the ROM of release
       1.0, which blinds the twist with 4·l', the five jobs that the
       sequencer design document predicts ended in FAULT with nothing
       written (k = 4·l' - 4 for the words 1, 3 and 2^64 - 1, 4·l' + 4 for
       the word 3 and 4·l' + 2^65 - 4 for 2^64 - 1)
   * - x25519_order_corners
     - 666,229
     - pass
     - the model's result for all nine jobs, zero for the four points of
       small order. 132,832 cycles from the doorbell write to the record
       with the other thread idle
   * - ecdh_zero_entropy
     - 1,933,276
     - pass
     - the model's result for all 14 jobs
   * - rsa_crt_large
     - 907,497
     - pass
     -
   * - rsa_crt_short_primes
     - 907,529
     - pass
     -
   * - rsa_crt_prime_lengths
     - 241,806
     - pass
     - 10 jobs, exec_cycles 32,204 and total_cycles 33,781 in every one
   * - ecdh_p521
     - 774,739
     - pass
     -
   * - ecc_slot_p224
     - 261,081
     - pass
     -
   * - store_flip_ecc
     - 1,147,413
     - pass
     - FAULT for the flips 300 and 20 cycles before the end of execute, and
       OK with a signature that verifies for those at the end and 6 cycles
       after it
   * - prep_faults_ecc
     - 25,223
     - pass
     - FAULT for all six jobs
   * - rsa_crt_slot_1536
     - 214,640
     - pass
     - the model's result for the four messages below N, OPERAND_RANGE for
       m = N. exec_cycles 101,924 and total_cycles 102,754 in each of the
       four
   * - queues_wrr_window
     - 2,297,662
     - pass
     - every share within its bounds. Queue 0 of weight 255 took 765 of
       the 1,335 fetches (allowed 255 to 1,275)
   * - cq_head_early
     - 63,580
     - pass
     -
   * - cq_head_early_error
     - 13,283
     - pass
     -
   * - cq_head_early_room
     - 19,078
     - pass
     -
   * - cq_head_early_random
     - 137,899
     - pass
     -

On this tree the long set was run in one clean clone from the committed
scripts with ``make -o top-list -o top-build test-top LONG=1``, up to eight
simulations at once on 8 otherwise quiet processors, after the model had
been checked to write every committed script unchanged (``gen_top_tests.py
--long --check``, 155 scripts). Every script passed, and the 50-key
comparisons gave the counts of README, section 3. The whole set took about
55 minutes of wall time, most of it in ``long_rsa_crt``, the longest
script. The account below is of
the release tree.

The long set was run on the release tree with ``make test-top LONG=1
TOP_SCRIPT=NAME``, one script per simulation and at most three simulations
at once, on a shared machine at a load average of 27 to 37 on 8
processors. The first runs had the model write and check the whole long
set before simulating, which took about 22 minutes at that load. The later
runs took the committed scripts, which those checks had found equal to the
model's, with ``make -o top-list``. The results are listed below. The
wall time is that of the simulation, compile included, and a failure that
the known-issues list names is marked as listed. Three scripts were stopped
unfinished and three were not started, as listed after the table. These
runs were made on the tree before the operand memory's held writes, the
result writer's yield and the X25519 product check, except the two rows
that say they were run again on the final tree.

.. list-table::
   :header-rows: 1
   :widths: 26 12 9 9 44

   * - Script
     - Cycles
     - Result
     - Wall time (min)
     - Figure
   * - long_ecdsa_p521
     - 4,238,300
     - pass
     - 15.1
     -
   * - long_ecdsa_p384
     - 2,282,385
     - pass
     - 10.1
     -
   * - long_ecdsa_brainpoolp256r1
     - 1,101,107
     - pass
     - 3.6
     -
   * - long_ecdsa_p224
     - 1,100,785
     - pass
     - 4.3
     -
   * - long_ecdsa_timing_p256
     - 5,219,575
     - pass
     - 18.1
     - run again on the final tree. 50 jobs, exec_cycles 146,618 and
       total_cycles 148,566 in every one. 148,580 cycles from the doorbell
       to the record for the first signature run alone and 149,040 for the
       other 19 (limit 150,000). The first run, before the ladder step's
       changes, failed on the limit with 179,138 and 179,598
   * - long_rsa_crt_timing
     - 7,828,615
     - pass
     - 31.1
     - 60 jobs, exec_cycles 156,795 and total_cycles 158,480 in every one.
       158,494 cycles from the doorbell to the record for the first job run
       alone and 158,954 for the other 19 (limit 160,000)
   * - long_rsa_latency
     - 318,860
     - pass
     - 2.6
     - 157,570 cycles from the doorbell to the record with an inline key,
       153,753 with a slot key (limit 160,000), run again on the final
       tree
   * - long_x25519_timing
     - 4,787,675
     - pass
     - 16.5
     - 50 jobs, exec_cycles 135,554 and total_cycles 136,226 in every one
   * - long_ecdh_timing_p256
     - 6,297,924
     - pass
     - 14.5
     - 50 jobs, exec_cycles 177,247 and total_cycles 179,375 in every one
   * - long_ecc_slot
     - 6,923,995
     - pass
     - 11.5
     -
   * - long_modexp_corners
     - 5,430,191
     - pass
     - 11.8
     -
   * - long_modexp
     - 5,064,564
     - pass
     - 15.2
     -
   * - long_ecdh
     - 4,330,265
     - pass
     - 4.8
     -
   * - long_queues_wrr
     - 4,359,103
     - pass
     - 5.6
     -
   * - long_store_flip
     - 2,170,692
     - pass
     - 12.5
     - FAULT for the flips from 2,000 to 20 cycles before the end of execute,
       and OK with a signature that verifies for those from 12 cycles before it
       to 40 after it
   * - long_queues_mixed
     - 2,042,924
     - pass
     - 9.6
     -
   * - long_mm_rate
     - 353,474
     - pass
     - 2.8
     - 171.1 cycles per 2,048-bit Montgomery product per thread, both threads
       busy (limit 240)
   * - long_zeroize_sweep
     - 207,182
     - pass
     - 2.2
     - KEY_ACCESS for ZEROIZE up to 300 cycles after the thread takes the job,
       OK from 302 cycles on
   * - long_prep_faults
     - 28,173
     - pass
     - 0.7
     - FAULT for all six jobs

long_ecdsa, the single script of the four curves, ran for 29 minutes of
simulation without a fault from the simulator and was then stopped,
because at about 3,000 cycles a second it could not end in time. It was
split into its four per-curve scripts, which ran side by side and passed,
8.7 million cycles in all.

The scripts below were stopped unfinished or not started, before the bench
printed each job as it ended, so a stopped run gave no figure. The cycles
named are those of the previous release.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Script
     - State
   * - long_dh_timing
     - Stopped after 29 minutes of simulation, about 68 million cycles,
       which is some five hours at the rate of that machine
   * - long_ecdsa_timing_p521
     - Stopped after 23 minutes of simulation, about 39 million cycles
   * - long_ecdsa
     - Stopped after 29 minutes of simulation and replaced by its four
       parts (see above)
   * - long_rsa_crt
     - Not started, about 22 million cycles
   * - long_ecdh_timing_p521
     - Not started, about 37 million cycles
   * - long_dh
     - Not started, about 10 million cycles

Mutant runs
===========

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults of the
RTL. Each is applied to a copy of the tree, never to the design itself, and
run against the test that its row names. The columns of the table are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Column
     - Content
   * - ``id``
     - M01 onward. An id is never used again after its row has left the
       table
   * - ``unit``, ``file``, ``line``
     - the unit, the RTL file and the line of the fault. A unit's rows run
       once the unit is named in ``dv/mutants/ci_units.txt``
   * - ``class``
     - ``control`` or ``data``, as the draw classed the line
   * - ``operator``, ``old``, ``new``
     - the operator of the draw's fixed list and the line before and after
       it is applied
   * - ``test``
     - the make target, with any make variables, that is run in the copy.
       It names the case or part of the unit's test that kills the row
   * - ``status``, ``reason``
     - ``drawn``, or ``equivalent`` with the proof that shows it

Drawing
-------

``dv/mutants/draw_mutants.py`` draws lines with ``shuf`` from a random source
made from a named seed, half of them from lines that it classes as control
logic, and applies to each line the first operator of its fixed list that
fits. With ``--since REV`` it draws only from the lines that changed after
that revision. The table only grows. A row leaves it only when its mutant
does not build or its line is gone, and the table is committed before any
run of a new row. The draws are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Draw
     - Lines
     - Rows
   * - seed ``mutant-draw-1``, 30 lines
     - every unit's RTL
     - M01 to M31. M19 left when its line left the host register port
   * - seed ``mutant-draw-2``, 6 lines, ``--since 555a79b``
     - lines of the array's feeder and write queue changed by the operand
       memory of 32 banks and the new result writer (the generated ROM has
       no unit)
     - M32 to M37
   * - seed ``mutant-draw-3``, 6 lines, ``--since cd25180``
     - lines changed by the repairs of the LOCK size check, the count unit
       and the PE's registered test (assertion lines are not drawn)
     - M38 to M43. M42 waived, with its reason in the table
   * - seed ``mutant-draw-4``, 2 lines, ``--since 42dd178``
     - lines of the completion unit changed by the acknowledgement of a
       record ahead of its write response
     - M44 and M45

Running
-------

``make mutants`` runs ``dv/mutants/run_mutants.py``. For every row of a
listed unit it copies the tree without the build folder, writes the new text
over the row's line, or over the nearest line that holds the old text where
the line has moved, and checks that the whole design still elaborates. It
then runs the row's test in the copy with ``BUILD=build``, four rows at a
time.

While the test runs, the runner reads every log under the copy's build
folder as it grows, and the first failing line stops the test and kills the
row. A failing line is one of the following:

* a line that starts with ``ERROR``, ``FATAL`` or ``MISMATCH``, which the
  benches and the simulator print for a failed check, ``$error``, ``$fatal``
  or a failed assertion
* ``%Error`` or ``%Fatal`` from a Verilator build
* ``FAIL NAME`` for a case that the known-issues list does not name

A test that ends with a non-zero exit status also kills its row. The runner
stops a test by ending the processes that have no children of their own, so
that every process is still reaped by its parent and counted in the
processor time of the run. A row whose test passes, or runs past 30 minutes
of wall time, is a survivor and fails the target. A survivor needs a new test
or a proof, and a row is never moved to a weaker test. A row of status
``equivalent`` runs ``make formal-eq-ID`` instead of a test (formal proofs
document, section Equivalent Mutants). The runner prints each row with its
test, its processor time and the first failing line.

``run_mutants.py --baseline`` runs each test that the table names once on a
copy without a mutant, and fails unless every test passes with no failing
line, so that a kill is known to come from the mutant.

Tests of the rows
-----------------

The test of each row is the part of its unit's test in which the row was
found to fail first. The array's rows run the main run of ``tb_mont`` alone,
without the values and alone runs and the trace comparison. The
sequencer's rows run ``tb_seq`` on all its pairs or the feature bench. Every
other unit runs its single bench. The table below gives each row's test and
the check that failed first in the run of section Results.

.. list-table::
   :header-rows: 1
   :widths: 8 10 26 56

   * - Row
     - Unit
     - Test
     - First failing check
   * - M01
     - mont
     - ``test-mont-main``
     - array assertion, partial result queue overflow
   * - M02
     - regs
     - ``test-regs``
     - root-of-trust order readback
   * - M03
     - dma
     - ``test-dma``
     - result bytes after a write error response
   * - M04
     - thread
     - ``test-thread``
     - MODEXP-shaped job ends on the watchdog
   * - M05
     - dma
     - ``test-dma``
     - DMA commands do not finish
   * - M06
     - dma
     - ``formal-eq-M06``
     - proved equivalent
   * - M07
     - opmem
     - ``test-opmem``
     - thread ready against the model in cycle 3
   * - M08
     - seq
     - ``test-seq-bench-1``
     - LOAD length check of copy 0
   * - M09
     - qmgr
     - ``test-qmgr``
     - queue 0 SQ tail
   * - M10
     - seq
     - ``test-seq-feature-bench``
     - result word of feature program 0x22
   * - M11
     - dma
     - ``test-dma``
     - read data word of thread 1
   * - M12
     - regs
     - ``test-regs``
     - host register port assertion
   * - M13
     - mont
     - ``test-mont-main``
     - PE assertion, two items due in one slot
   * - M14
     - mont
     - ``test-mont-main``
     - PE assertion, MM quotient not ready
   * - M15
     - thread
     - ``test-thread``
     - thread assertion, result write outside the store phase
   * - M16
     - thread
     - ``test-thread``
     - MODEXP-shaped job, data, record and counts
   * - M17
     - thread
     - ``test-thread``
     - monitors over all jobs
   * - M18
     - thread
     - ``formal-eq-M18``
     - proved equivalent
   * - M20
     - keystore
     - ``test-keystore``
     - key words off their thread's cycle parity
   * - M21
     - alu
     - ``test-alu``
     - lane does not return to idle
   * - M22
     - thread
     - ``test-thread``
     - staging parity case ends on the watchdog
   * - M23
     - dma
     - ``test-dma``
     - write data before its address
   * - M24
     - mont
     - ``test-mont-main``
     - write queue assertion, write not the oldest free word
   * - M25
     - cmpl
     - ``test-cmpl``
     - completion unit does not go idle
   * - M26
     - alu
     - ``formal-eq-M26``
     - proved equivalent
   * - M27
     - mont
     - ``test-mont-main``
     - array read outside any open train
   * - M28
     - alu
     - ``test-alu``
     - result word of add_rand_s2
   * - M29
     - mont
     - ``test-mont-main``
     - PE assertion, two items due in one slot
   * - M30
     - seq
     - ``test-seq-bench-1``
     - DH result word at L = 16, E = 32
   * - M31
     - thread
     - ``test-thread``
     - MODEXP-shaped job, data, record and counts
   * - M32
     - mont
     - ``test-mont-main``
     - array read outside any open train
   * - M33
     - mont
     - ``test-mont-main``
     - write queue assertion, write not the oldest free word
   * - M34
     - mont
     - ``test-mont-main``
     - array read outside any open train
   * - M35
     - mont
     - ``test-mont-main``
     - PE assertion, MM carry above one
   * - M36
     - mont
     - ``test-mont-main``
     - PE assertion, MM carry above one
   * - M37
     - mont
     - ``test-mont-main``
     - two accesses to one bank in one cycle
   * - M38
     - regs
     - ``test-regs``
     - LOCK size check of an RSA_CRT slot
   * - M39
     - seq
     - ``test-seq-bench-1``
     - status of an RSA_CRT job with a slot key, FAULT against OK
   * - M40
     - mont
     - ``test-mont-main``
     - PE assertion, carry of an MM cell 0 above one
   * - M41
     - mont
     - ``test-mont-main``
     - PE assertion, MMX quotient does not clear the low word
   * - M42
     - seq
     - ``test-seq``
     - survives the whole sequencer test, waived (reason in the table)
   * - M43
     - seq
     - ``test-seq-bench-1``
     - result word of a MODMUL job
   * - M44
     - cmpl
     - ``test-cmpl``
     - completion unit assertion on the timer run flag, in the first case of
       acknowledgement before the write response
   * - M45
     - cmpl
     - ``test-cmpl``
     - completion unit assertions on the timer run flag and the ahead flag,
       in the first case

Results
-------

``make mutants`` was measured on this tree before and after the runner
stopped each test at its first failure, with GNU time over the whole runner
(``run_mutants.py --jobs 2``, the target's command with two rows at a
time). Both runs shared the 8 processors with other work at a load average
of 25 to 70. The runs are compared below.

.. list-table::
   :header-rows: 1
   :widths: 40 8 16 12 24

   * - Run
     - Rows
     - Processor time
     - Wall time
     - Result
   * - before, every row ran its unit's whole test to the end
     - 30
     - 3,115 s
     - 103 min
     - M24 survived on the 30-minute limit, the others killed or proved
   * - after, every row ran its named part and stopped at its first
       failing line
     - 36
     - 2,289 s
     - 63 min
     - 33 killed, 3 proved equivalent

In the run before, M24's main run of ``tb_mont`` reported an assertion in
every cycle until the bench's watchdog at 4 million cycles, wrote 2.4 GB of
log and passed the 30-minute limit, so that run failed. In the run after,
the 33 rows that run a test took 235 s of processor time (202 s for the 27
rows of the first draw and 33 s for M32 to M37) and the three proofs took
2,038 s (M06 749 s, M18 467 s, M26 822 s). The proofs are therefore about
nine tenths of the target.

``run_mutants.py --baseline`` was run on this tree. ``tb_seq`` passed all
831 cases on the design in 204 s, and every other named test passed except
two whose benches still assume 16 banks per operand memory partition. The
bank check of ``tb_mont`` decodes four address bits, so the main run stops
on a clash in cycle 8,224 that lies between banks 16 apart. ``tb_opmem``
expects a sweep of 256 cycles where 32 banks of 128 words take 128. With
both corrected in a copy of the tree, the main run passed on the design and
all twelve rows of the array and M07 were killed again at the same checks.
The opmem bench then failed in cycle 54,759 on an array read word one bit
away from its model, which M07's failure in cycle 3 precedes.
