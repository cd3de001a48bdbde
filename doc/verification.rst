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
     - entropy source with valid and ready, and stalls of a given length

The register masters and the script act on the falling clock edge, and the
memory and entropy models act on the rising edge as the design does, so the
two simulators that run the bench order events alike. Random choices of the memory and entropy models come from their own
xorshift generators, seeded by each script, so a run does not depend on the
simulator's seed.

The operand-memory bit flip reaches the bank arrays of a partition through the
macro ``IPK_TB_OPMEM_MEM(thread, bank)`` at the top of ``tb_top.sv``. Defining
``IPK_TB_NO_OPMEM`` leaves the flip out, and a test that needs it then fails.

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

The model runs jobs one at a time, so a script reads a register that depends
on the progress of jobs only after it has waited for the records that settle
it. Where two jobs of one queue are taken by both threads before an error
stops the queue, or a job is in flight when its queue is disabled, the script
tells the model, which then runs those jobs whatever the queue's state.

The script writer (``dv/model/ipk_script.py``) applies each host action to
the model and writes the command with the model's expected outcome. The
generator (``dv/model/gen_top_tests.py``) holds the tests, each with a fixed
seed, and writes ``dv/tests/cases/top_*.txt``. The tests of many queues,
isolation and interrupts are in ``dv/model/gen_top_queues.py``, which the
generator imports. ``make test-top`` writes the default set again, fails if
any script differs from the committed one, and runs the scripts. ``make top-scripts`` rewrites the committed scripts.

The model's arithmetic is checked by its self-test (``dv/model/test_model.py``)
against code outside the model, and its slot, owner-tag and interrupt rules by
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
   * - primality of the generated DH primes
     - ``openssl prime``
   * - MODMUL, MODADD, MODSUB, MODRED, job errors, malformed descriptors,
       ring wrap and phase, dropped records
     - values written in the test
   * - RSA_CRT from a slot key at 512 bits
     - m^d mod N, with the CRT parameters from the cryptography package
   * - KEY_ACCESS rules, UNSUPPORTED ahead of KEY_ACCESS, owner-tag writes,
       the interrupt timer and count rules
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
   * - ``WAIT_RECORD addr phase timeout``
     - wait until the engine writes a record with this phase at the address,
       then 32 cycles more for its write response to settle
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

Tests
=====

The default set runs with ``make test-top``. Sizes stay at 512 bits and below
to keep the run short. The long set adds the large sizes with ``LONG=1``. The
tests are listed below with their seeds.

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
   * - unsupported
     - 111
     - later job types answer UNSUPPORTED, also with their allowed flags, and
       the queue goes on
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
   * - long_modexp
     - 201
     - MODEXP at 1,536, 2,048, 3,072 and 4,096 bits with full-length exponents
   * - long_dh
     - 202
     - DH at 1,536, 2,048, 3,072 and 4,096 bits
   * - long_dh_timing
     - 203
     - DH at 2,048 bits with 50 random bases and exponents, the other thread
       idle and then busy, both counts equal
   * - long_mm_rate
     - 204
     - Montgomery product time at 2,048 bits with both threads busy, at most
       240 cycles
   * - long_queues_wrr
     - 401
     - queues_wrr with weights from 1 to 255 over six rounds (2,670
       fetches), then the ring of 4,096 entries of queue 0 wraps
   * - long_queues_mixed
     - 402
     - queues_mixed over forty rounds

The product time is the difference in exec_cycles between two MODEXP jobs
whose exponents differ by 8 * (L/2 - L/4) bits, divided by the number of
extra products. It counts one squaring per bit and one multiplication per
window of five bits (four above 2,048 bits).

Planned tests
=============

The tests below belong to job types that are not built in this release. Each
is written into the reference model and the script generator when its job
type lands.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case
   * - slot_curve
     - An ECDH or ECDSA_SIGN job names a slot scalar, and the input buffer
       holds a curve over the same p with another b, whose order has a small
       factor, and a point of that small order. The job must run on the
       slot's own curve, so the result reveals nothing of the scalar modulo
       the small factor.
   * - x25519_blinding
     - X25519 jobs with one static scalar give results that match the
       cryptography package, on points of the curve and of the twist, and
       both cycle counts stay equal over 50 scalars. A bit flip in a ladder
       register gives FAULT and nothing written.
   * - rsa_crt_timing
     - RSA-2048 CRT with a slot key and with an inline key, at most 160,000
       cycles, equal counts over 50 keys and messages.
   * - ecdsa_sign_timing
     - P-256 ECDSA signatures, at most 150,000 cycles, equal counts over 50
       keys and digests, verified by the cryptography package.

Cover points
============

The cover points of the requirements and the specification and the scripts
that reach them are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Scripts
   * - moduli of 128, 1,536, 3,072 and 4,096 bits
     - modexp_small, dh_small, long_modexp, long_dh
   * - base 0, 1 and N-1, exponents 0 and 1
     - modexp_corners, dh_small
   * - even modulus, operand not below the modulus
     - job_errors
   * - bit flip in operand memory during a private job, FAULT, nothing
       written
     - parity_flip
   * - reset with both threads busy, access in the first cycle after reset
     - reset_busy, regs_reset, reset_traffic
   * - reset in the middle of register traffic
     - reset_traffic
   * - SLVERR and DECERR on descriptor, operand, result and record
     - desc_error, operand_error, write_error, record_error
   * - read error with bursts outstanding, next job on the same thread
     - operand_error
   * - two jobs of one queue out of order
     - out_of_order, record_error
   * - full completion ring
     - cq_full
   * - ring wrap and phase inversion
     - queue_enable, cq_full
   * - equal cycle counts, other thread idle and busy
     - dh_timing, long_dh_timing
   * - phase deadlines follow the bus budget
     - deadlines
   * - entropy wait outside the counts
     - dh_timing
   * - DRAINING with a job in flight
     - draining
   * - random backpressure and read interleaving
     - backpressure, dma_stress
   * - reads of both threads outstanding together
     - dma_stress
   * - two 2,048-bit Montgomery products per 240 cycles
     - long_mm_rate
   * - sixteen queues active, rings of 2, 3 and 4,096 entries wrapping
     - queues_mixed, long_queues_wrr
   * - weighted round-robin shares over a long window
     - queues_wrr, long_queues_wrr
   * - queue error beside running queues, recovery, DRAINING with jobs in
       flight
     - queues_error, queues_drain_load
   * - another tenant's slot, missing policy bit, owner-tag write refused,
       ZEROIZE against a waiting job
     - queues_isolation
   * - interrupts of several queues, partial acknowledgement, acknowledgement
       beside a record write
     - queues_irq
   * - eight reads outstanding with equal counts
     - queues_reads
   * - reset in mid-traffic on sixteen queues, access on both ports in the
       first cycle
     - queues_reset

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
  enabled again.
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

Running
=======

The default set runs with ``make test-top`` and the long set with
``make test-top LONG=1``. The default set simulates about 3.8 million cycles
and finishes in about three minutes. The long set adds about 172
million cycles, most of them in long_dh_timing, and takes about an hour. Of
these, long_queues_wrr and long_queues_mixed take 6.8 million cycles and four
minutes together. It is not part of
continuous integration. Verilator runs the bench about five times slower than
the simulator. Tests that fail stay in the set and are listed in the
known-issues list.
