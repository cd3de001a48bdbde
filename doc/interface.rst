==================================
Iwanai-PKA Interface Specification
==================================

.. sectnum::

Design
======

Iwanai-PKA is a public-key engine for modular exponentiation, Diffie-Hellman,
RSA with the Chinese remainder theorem and elliptic-curve operations on prime
curves. It runs on one clock (``i_clk``) with one synchronous active-low reset
(``i_rst_n``). Host software posts 64-byte descriptors to sixteen submission
rings in host memory and writes a doorbell register. Two hardware threads take
jobs from the rings, read their operands over the AXI4 manager port, compute,
write the results to host memory and then write a 16-byte completion record to
the queue's completion ring. Each queue drives its own interrupt line.

Two AXI4-Lite subordinate ports control the engine. The host port sets up the
queues and reads their status. The root-of-trust port loads, locks and
zeroizes the eight key slots and assigns an owner tag to each queue. A job
that names a key slot runs only when its queue's owner tag matches the slot's
owner tag. Key words can be written but never read.

Execution time does not depend on secret values. For a given job type, lengths
and bus-latency budget, both cycle counts in the completion record are the same
for every key and message, and whether the other thread is idle or busy, as
long as the bus keeps within the budget (section `Cycle counts and deadlines`_).

All multi-byte values in host memory are little-endian except the operands and
results. These are big-endian byte strings, apart from those of the Ed25519 job
types, which are the byte strings of RFC 8032 as they are (section
`Ed25519 job types`_). Bit and byte numbers count from 0 at the least
significant end.

Ports
=====

The top-level module is ``ipk_top``. Its ports are listed below. The column
"In reset" gives the value of an output while ``i_rst_n`` is low, where "any"
means that the value is not defined.

.. list-table::
   :header-rows: 1
   :widths: 24 8 6 10 52

   * - Port
     - Dir
     - Width
     - In reset
     - Description
   * - ``i_clk``
     - in
     - 1
     -
     - clock, 360 MHz
   * - ``i_rst_n``
     - in
     - 1
     -
     - synchronous reset, active low
   * - ``i_host_awvalid``
     - in
     - 1
     -
     - host port write address valid
   * - ``o_host_awready``
     - out
     - 1
     - 0
     - host port write address ready
   * - ``i_host_awaddr``
     - in
     - 13
     -
     - host port write byte address
   * - ``i_host_awprot``
     - in
     - 3
     -
     - ignored
   * - ``i_host_wvalid``
     - in
     - 1
     -
     - host port write data valid
   * - ``o_host_wready``
     - out
     - 1
     - 0
     - host port write data ready
   * - ``i_host_wdata``
     - in
     - 32
     -
     - host port write data
   * - ``i_host_wstrb``
     - in
     - 4
     -
     - host port byte strobes
   * - ``o_host_bvalid``
     - out
     - 1
     - 0
     - host port write response valid
   * - ``i_host_bready``
     - in
     - 1
     -
     - host port write response ready
   * - ``o_host_bresp``
     - out
     - 2
     - any
     - host port write response
   * - ``i_host_arvalid``
     - in
     - 1
     -
     - host port read address valid
   * - ``o_host_arready``
     - out
     - 1
     - 0
     - host port read address ready
   * - ``i_host_araddr``
     - in
     - 13
     -
     - host port read byte address
   * - ``i_host_arprot``
     - in
     - 3
     -
     - ignored
   * - ``o_host_rvalid``
     - out
     - 1
     - 0
     - host port read data valid
   * - ``i_host_rready``
     - in
     - 1
     -
     - host port read data ready
   * - ``o_host_rdata``
     - out
     - 32
     - any
     - host port read data
   * - ``o_host_rresp``
     - out
     - 2
     - any
     - host port read response
   * - ``i_rot_*``, ``o_rot_*``
     - 
     - 
     - as host
     - root-of-trust port, the same nineteen signals with prefix ``rot``
       and a 12-bit address (``i_rot_awaddr``, ``i_rot_araddr``)
   * - ``o_axi_awvalid``
     - out
     - 1
     - 0
     - manager write address valid
   * - ``i_axi_awready``
     - in
     - 1
     -
     - manager write address ready
   * - ``o_axi_awid``
     - out
     - 4
     - any
     - write ID
   * - ``o_axi_awaddr``
     - out
     - 64
     - any
     - write byte address
   * - ``o_axi_awlen``
     - out
     - 8
     - any
     - beats minus one, at most 15
   * - ``o_axi_awsize``
     - out
     - 3
     - any
     - always 4 (16 bytes) when valid
   * - ``o_axi_awburst``
     - out
     - 2
     - any
     - always INCR when valid
   * - ``o_axi_awcache``
     - out
     - 4
     - any
     - always 4'b0011 when valid
   * - ``o_axi_awprot``
     - out
     - 3
     - any
     - always 3'b000
   * - ``o_axi_wvalid``
     - out
     - 1
     - 0
     - write data valid
   * - ``i_axi_wready``
     - in
     - 1
     -
     - write data ready
   * - ``o_axi_wdata``
     - out
     - 128
     - any
     - write data
   * - ``o_axi_wstrb``
     - out
     - 16
     - any
     - write byte strobes
   * - ``o_axi_wlast``
     - out
     - 1
     - any
     - last beat of a write burst
   * - ``i_axi_bvalid``
     - in
     - 1
     -
     - write response valid
   * - ``o_axi_bready``
     - out
     - 1
     - 0
     - write response ready
   * - ``i_axi_bid``
     - in
     - 4
     -
     - write response ID
   * - ``i_axi_bresp``
     - in
     - 2
     -
     - write response
   * - ``o_axi_arvalid``
     - out
     - 1
     - 0
     - manager read address valid
   * - ``i_axi_arready``
     - in
     - 1
     -
     - read address ready
   * - ``o_axi_arid``
     - out
     - 4
     - any
     - read ID
   * - ``o_axi_araddr``
     - out
     - 64
     - any
     - read byte address
   * - ``o_axi_arlen``
     - out
     - 8
     - any
     - beats minus one, at most 15
   * - ``o_axi_arsize``
     - out
     - 3
     - any
     - always 4 (16 bytes) when valid
   * - ``o_axi_arburst``
     - out
     - 2
     - any
     - always INCR when valid
   * - ``o_axi_arcache``
     - out
     - 4
     - any
     - always 4'b0011 when valid
   * - ``o_axi_arprot``
     - out
     - 3
     - any
     - always 3'b000
   * - ``i_axi_rvalid``
     - in
     - 1
     -
     - read data valid
   * - ``o_axi_rready``
     - out
     - 1
     - 0
     - read data ready
   * - ``i_axi_rid``
     - in
     - 4
     -
     - read data ID
   * - ``i_axi_rdata``
     - in
     - 128
     -
     - read data
   * - ``i_axi_rresp``
     - in
     - 2
     -
     - read response
   * - ``i_axi_rlast``
     - in
     - 1
     -
     - last beat of a read burst
   * - ``i_ent_valid``
     - in
     - 1
     -
     - entropy word valid
   * - ``o_ent_ready``
     - out
     - 1
     - 0
     - entropy word ready
   * - ``i_ent_data``
     - in
     - 64
     -
     - entropy word
   * - ``o_irq``
     - out
     - 16
     - 0
     - interrupt level of each queue, bit q for queue q

Register ports
==============

Access rules
------------

Both register ports are AXI4-Lite subordinates with 32-bit data. The rules in
this section hold for both.

* The two low address bits are ignored. ``AWPROT`` and ``ARPROT`` are ignored.
* AW and W can arrive in either order or in the same cycle. The write takes
  effect once both have been accepted, and B follows.
* At most one write and one read are in progress at a time. ``AWREADY`` stays
  low from the acceptance of an AW until the B response of that write has been
  taken, and ``WREADY`` likewise from the acceptance of a W. ``ARREADY`` stays
  low from the acceptance of a read address until its R response has been
  taken. A write and a read can be in progress together.
* B and R are held, with their data and response, until they are taken.
* A read issued after the B response of a write has been taken returns a value
  that includes every effect of that write, the interrupt lines and
  IRQ_STATUS included. To give this, the B response of a CTRL, SQ_TAIL or
  CQ_HEAD write comes six cycles later than that of other writes. Between a
  write and a read in progress together the order is free.
* Bytes whose ``WSTRB`` bit is low are not written. A write to a register
  marked "side effect" in the tables needs all four strobes, and otherwise it
  is refused. A write with no strobe set to a register without side effects
  changes nothing and returns OKAY.
* Fields shown in the tables are the only bits held. Other bits are ignored on
  write and read as 0, unless a value rule in the table covers the whole word.
* Where a table gives a rule for the written value, the rule applies to the
  32-bit value after the strobes are merged with the old contents.

The responses to each kind of access are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Access
     - Effect
     - Response
   * - read or write of a defined register, accepted
     - as the tables give
     - OKAY
   * - write refused by a rule of the tables
     - none
     - SLVERR
   * - write to a read-only register
     - none
     - SLVERR
   * - read of a write-only register
     - data 0
     - OKAY
   * - read of an undefined address
     - data 0
     - DECERR
   * - write to an undefined address
     - none
     - DECERR

Host register map
-----------------

The host port has a global page at offset 0x000 and one page per queue at
offset 0x1000 + 0x80 * q for queue q (0 to 15). Addresses not listed in the two
tables below are undefined. The registers of the global page are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - 0x000
     - ID
     - RO
     - 0x49504B41
     - engine identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - interface version
   * - 0x008
     - STATUS
     - RO
     - 0x00000001
     - [0] SWEEP_BUSY, the reset sweeps are running. [1] THREAD0_BUSY and
       [2] THREAD1_BUSY, the thread holds a job, from its grant until its
       record is handed to the completion unit
   * - 0x00C
     - BUS_BUDGET
     - RW
     - 0x00000060
     - [15:0] read-latency budget in cycles used by the phase deadlines. A
       write while a job runs takes effect from the next job
   * - 0x010
     - IRQ_STATUS
     - RO
     - 0x00000000
     - [15:0] level of ``o_irq``
   * - 0x014
     - OVERRUN0
     - RO
     - 0x00000000
     - deadline overruns of thread 0, wraps at 2^32
   * - 0x018
     - OVERRUN1
     - RO
     - 0x00000000
     - deadline overruns of thread 1, wraps at 2^32

The registers of each queue page are listed below. The offsets are relative to
the page. Registers marked "DISABLED only" accept a write only while the queue's
STATE is DISABLED, and refuse it otherwise.

.. list-table::
   :header-rows: 1
   :widths: 7 14 16 8 55

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - 0x00
     - SQ_BASE_LO
     - RW, DISABLED only
     - 0
     - [31:6] bits 31:6 of the submission ring base address. Bits 5:0 read 0
   * - 0x04
     - SQ_BASE_HI
     - RW, DISABLED only
     - 0
     - [31:0] bits 63:32 of the submission ring base address
   * - 0x08
     - CQ_BASE_LO
     - RW, DISABLED only
     - 0
     - [31:4] bits 31:4 of the completion ring base address. Bits 3:0 read 0
   * - 0x0C
     - CQ_BASE_HI
     - RW, DISABLED only
     - 0
     - [31:0] bits 63:32 of the completion ring base address
   * - 0x10
     - SQ_SIZE
     - RW, DISABLED only
     - 2
     - [12:0] submission ring entries. A value outside 2 to 4096 is refused
   * - 0x14
     - CQ_SIZE
     - RW, DISABLED only
     - 2
     - [12:0] completion ring entries. A value outside 2 to 4096 is refused
   * - 0x18
     - WEIGHT
     - RW, DISABLED only
     - 1
     - [7:0] descriptors per arbitration round. A value outside 1 to 255 is
       refused
   * - 0x1C
     - CTRL
     - RW, side effect
     - 0
     - [0] ENABLE. Reads the last written value. Writing 1 while DISABLED
       enables the queue (section `Queue states`_). Writing 0 while ACTIVE or
       ERROR starts DRAINING. Any other write has no effect on the queue
   * - 0x20
     - STATE
     - RO
     - 0
     - [1:0] queue state: 0 DISABLED, 1 ACTIVE, 2 DRAINING, 3 ERROR
   * - 0x24
     - SQ_TAIL
     - RW, side effect
     - 0
     - [11:0] doorbell, the ring index after the last posted descriptor. A
       value not below SQ_SIZE is refused. Accepted in every queue state.
       Reads the tail held by the queue
   * - 0x28
     - SQ_HEAD
     - RO
     - 0
     - [11:0] ring index of the next descriptor to fetch
   * - 0x2C
     - CQ_HEAD
     - RW, side effect
     - 0
     - [11:0] doorbell, the ring index of the next record software will read,
       which acknowledges every earlier record. A value not below CQ_SIZE is
       refused. Accepted in every queue state. Reads the head held by the
       queue
   * - 0x30
     - CQ_TAIL
     - RO
     - 0
     - [11:0] ring index where the next record is written. [16] phase bit
       that the next record carries
   * - 0x34
     - IRQ_COUNT
     - RW
     - 0
     - [12:0] count threshold of the interrupt, 0 disables it
   * - 0x38
     - IRQ_TIMER
     - RW
     - 0
     - [23:0] age threshold of the interrupt in cycles, 0 disables it
   * - 0x3C
     - ERROR
     - RO
     - 0
     - [7:0] status code that moved the queue to ERROR. [27:16] ring index of
       the descriptor, or of the failed record. [31] valid. Cleared when the
       queue is enabled
   * - 0x40
     - JOB_COUNT
     - RO
     - 0
     - records retired, wraps at 2^32
   * - 0x44
     - ERR_COUNT
     - RO
     - 0
     - retired records with a status other than OK, wraps at 2^32
   * - 0x48
     - DROP_COUNT
     - RO
     - 0
     - records dropped after a failed record write, wraps at 2^32
   * - 0x4C
     - OWNER_TAG
     - RO
     - 0
     - [15:0] owner tag of the queue, written through the root-of-trust port

Root-of-trust register map
--------------------------

The root-of-trust port has the registers listed below. Addresses not listed are
undefined. Registers 0x004 to 0x024 act on the slot selected by SLOT_SEL.
Registers 0x014 to 0x020 are the selected slot's metadata. They read back in
every slot state and are cleared when the slot is zeroized.

.. list-table::
   :header-rows: 1
   :widths: 8 16 16 8 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - 0x000
     - SLOT_SEL
     - RW
     - 0
     - [2:0] selected slot
   * - 0x004
     - SLOT_CMD
     - WO, side effect
     - 
     - [1:0] command (section `Slot commands`_). Reads 0
   * - 0x008
     - SLOT_DATA_LO
     - WO
     - 0
     - [31:0] low half of the next key word. Cleared when a word is committed
       and when any slot is zeroized. Reads 0
   * - 0x00C
     - SLOT_DATA_HI
     - WO, side effect
     - 
     - [31:0] high half of the next key word. The write commits the word
       {SLOT_DATA_HI, SLOT_DATA_LO} to the selected slot at SLOT_ADDR and
       increments SLOT_ADDR. Refused unless the slot is LOADING and SLOT_ADDR
       is below 192. Reads 0
   * - 0x010
     - SLOT_ADDR
     - RW, LOADING only
     - 0
     - [7:0] word address of the next committed word. Each slot has its own
       address. Set to 0 by LOAD
   * - 0x014
     - SLOT_TYPE
     - RW, LOADING only
     - 0
     - [1:0] key type: 0 RSA_CRT, 1 ECC, 2 ED25519. In this release values
       above 1 are refused, and 2 is accepted from the release that runs the
       Ed25519 job types
   * - 0x018
     - SLOT_BITS
     - RW, LOADING only
     - 0
     - [12:0] modulus bits (RSA N, ECC field prime p, 256 for an ED25519
       seed). LOCK accepts 128 to 4,096 with ceil([12:0] / 8) even for
       RSA_CRT, and 192 to 521 for ECC. [28:16] auxiliary bits (RSA public
       exponent e, ECC group order n), not used by ED25519 and not checked
   * - 0x01C
     - SLOT_OWNER
     - RW, LOADING only
     - 0
     - [15:0] owner tag of the slot
   * - 0x020
     - SLOT_POLICY
     - RW, LOADING only
     - 0
     - [15:0] job types allowed: [0] DH, [1] RSA_CRT, [2] ECDSA_SIGN,
       [3] ECDH, [4] X25519, [5] ED25519_SIGN, [6] ED25519_PUBKEY. Bits 15:7
       are held and have no meaning
   * - 0x024
     - SLOT_STATUS
     - RO
     - 0
     - [2:0] slot state: 0 EMPTY, 1 LOADING, 2 PREPARING, 3 READY,
       4 ZEROIZING. [15:8] generation, incremented by every ZEROIZE, wraps
       at 256
   * - 0x028
     - STATUS
     - RO
     - 0x00000001
     - [0] SWEEP_BUSY, the reset sweeps are running
   * - 0x040 + 4 * q
     - QUEUE_OWNER[q]
     - RW, side effect
     - 0
     - [15:0] owner tag of queue q (0 to 15). Accepted only while queue q is
       DISABLED with no job in flight or waiting for its record, refused
       otherwise. An accepted write also sets the queue's ring pointers as
       an enable does (section `Queue states`_)

Slot commands
-------------

Each slot moves through the states EMPTY, LOADING, PREPARING and READY, and
ZEROIZE takes it from any state through ZEROIZING back to EMPTY. The commands
written to SLOT_CMD are listed below. Commands 1 to 3 are refused while
STATUS.SWEEP_BUSY is 1.

.. list-table::
   :header-rows: 1
   :widths: 8 14 30 48

   * - Value
     - Command
     - Accepted in
     - Effect
   * - 0
     - none
     - every state
     - none
   * - 1
     - LOAD
     - EMPTY
     - LOADING. SLOT_ADDR of the slot is set to 0
   * - 2
     - LOCK
     - LOADING, with SLOT_BITS[12:0] in the range of the slot's SLOT_TYPE
     - PREPARING. A slot preparation job computes the prepared constants,
       then READY. The range is checked at LOCK, so SLOT_TYPE and SLOT_BITS
       can be written in either order
   * - 3
     - ZEROIZE
     - every state
     - Metadata cleared, generation incremented, ZEROIZING while the slot's
       words are cleared, then EMPTY. In ZEROIZING the command is accepted and
       has no further effect

A command refused in the slot's current state, or a LOCK refused for its
SLOT_BITS, returns SLVERR and changes nothing. Words of a slot
are cleared to 0 by ZEROIZE and by reset, so a word that was not written during
LOADING reads as 0 to a job.

LOCK starts a slot preparation job on the next free thread, ahead of host jobs.
While a preparation is pending, no new host job is chosen, and pending
preparations of several slots are started in slot order. The job has no
descriptor, reads nothing from host memory, writes no record, and counts
neither in a queue nor in OVERRUN0 or OVERRUN1. It reads the slot and writes
words 192 to 255, and it is the only job that may do so, only while the slot is
PREPARING and only under the generation the slot had when the job started. The
slot becomes READY when that job ends with status OK. A preparation that ends
with any other status zeroizes the slot as ZEROIZE does, so it returns to EMPTY
with its generation incremented and a key that cannot be prepared is never
used.

While a slot is ZEROIZING its read port is closed at once. A job whose key read
had started before the ZEROIZE completes that read and runs to completion on
its copy. A job whose key read starts later ends with KEY_ACCESS. A job reads
a slot only under the generation the slot had at the job's first read of it,
so a read after a ZEROIZE also ends with KEY_ACCESS when the slot has been
loaded and locked again in between.

Slot word layout
----------------

A slot holds 256 words of 64 bits. Words 192 to 255 hold the prepared constants
and cannot be written through the port. Each field is stored least significant
word first, starting at the word address given below, and unused words of a
field are 0. The layout of an RSA_CRT slot is listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Word address
     - Words
     - Field
   * - 0
     - 32
     - prime p
   * - 32
     - 32
     - prime q
   * - 64
     - 32
     - dp = d mod (p-1)
   * - 96
     - 32
     - dq = d mod (q-1)
   * - 128
     - 32
     - qinv = q^-1 mod p
   * - 160
     - 1
     - public exponent e
   * - 192
     - 32
     - prepared: R^2 mod p with R = 2^(64(h+3)), canonical
   * - 224
     - 32
     - prepared: R^2 mod q, canonical

In the RSA_CRT layout h = max(2, ceil(K/16)), where K is the key size in bytes
below. The slot-preparation job writes the two prepared fields from p and q.
It writes nothing when p or q is even or shorter than the rule of the job
type RSA_CRT allows (section `Job types`_), and then ends with EVEN_MODULUS
or OPERAND_RANGE. The other constants of a prime (n0' and N^) are derived by
every RSA_CRT job.

The layout of an ECC slot is listed below. The curve is y^2 = x^3 + ax + b over
the prime field of p, with generator (Gx, Gy) of prime order n.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Word address
     - Words
     - Field
   * - 0
     - 9
     - field prime p
   * - 9
     - 9
     - coefficient a
   * - 18
     - 9
     - coefficient b
   * - 27
     - 9
     - group order n
   * - 36
     - 9
     - generator Gx
   * - 45
     - 9
     - generator Gy
   * - 54
     - 9
     - private scalar d

The preparation of an ECC slot ends with EVEN_MODULUS when p or n is even.

The prepared-constants area of an ECC slot is laid out as listed below. R^2
is taken with R = 2^(64(s+3)) and is below its modulus. It is written in s + 3
words, and the rest of its field stays zero.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Word address
     - Words
     - Field
   * - 192
     - 2
     - n0' of p, -p^-1 mod 2^128
   * - 194
     - 12
     - R^2 mod p
   * - 206
     - 2
     - n0' of n
   * - 208
     - 12
     - R^2 mod n

An ED25519 slot holds the 32-byte seed of RFC 8032, and its preparation
writes the expanded key and the public key A = [s]B into the prepared area.
Byte strings are held as stream words, in which byte 8i + j of the string is
bits 63 - 8j down to 56 - 8j of word i. A seed that begins with the bytes
9d 61 b1 9d ef fd 5a 60 therefore has 0x9D61B19DEFFD5A60 as word 0. Integers
are held least significant word first, like every other field. The layout of
an ED25519 slot is listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Word address
     - Words
     - Form
     - Field
   * - 0
     - 4
     - stream words
     - seed, the 32-byte secret key
   * - 192
     - 4
     - integer
     - prepared: s, the low 32 bytes of SHA-512(seed) read little-endian and
       clamped as RFC 8032 gives
   * - 196
     - 4
     - stream words
     - prepared: prefix, the high 32 bytes of SHA-512(seed)
   * - 200
     - 4
     - stream words
     - prepared: A_enc, the 32-byte encoding of A
   * - 204
     - 4
     - integer
     - prepared: x of A, below p = 2^255 - 19
   * - 208
     - 4
     - integer
     - prepared: y of A, below p

The other words of the prepared area stay 0. The preparation hashes the seed
twice and computes A twice, each time with its own blinding (section
`Ed25519 job types`_). It writes the prepared fields and ends with OK only
when both hashes agree, both points agree, A lies on the curve and A_enc is
the encoding of A. Otherwise it ends with FAULT and the slot is zeroized, as
after every preparation that does not end with OK. Every seed can be prepared,
so a correct engine never refuses one. The root of trust writes 256 to
SLOT_BITS[12:0] of an ED25519 slot, because both Ed25519 job types have
L = 32.

The size of a slot's key in bytes is ceil(SLOT_BITS[12:0] / 8). A job that uses
a slot must have L equal to this size.

Queues
======

Rings
-----

Each queue has a submission ring of 64-byte descriptors at SQ_BASE and a
completion ring of 16-byte records at CQ_BASE, in host memory. Entry i of a
ring lies at its base plus i times the entry size. A ring of SIZE entries uses
indices 0 to SIZE-1 and wraps to 0.

Software writes descriptors at SQ_TAIL and then writes the new tail to the
SQ_TAIL doorbell. The submission ring is empty when the head equals the tail,
so it holds at most SQ_SIZE - 1 descriptors. The engine fetches from SQ_HEAD.

The engine writes records in submission order at CQ_TAIL. A record carries the
phase bit held in CQ_TAIL[16]. The phase is 1 after enable and is inverted each
time CQ_TAIL wraps to 0, so software finds new records by comparing their
phase with the phase it expects. Software acknowledges records by writing the
CQ_HEAD doorbell. At most CQ_SIZE - 1 records are unacknowledged at a time.

Queue states
------------

A queue is DISABLED after reset. Writing CTRL.ENABLE = 1 while DISABLED makes
it ACTIVE and sets SQ head and tail, CQ head and tail to 0, the phase to 1 and
ERROR to 0. Before enabling, software must therefore clear the completion ring
to zero and repost any job that was not completed, starting at ring index 0.
A doorbell written while DISABLED is held, but the enable overwrites it.
JOB_COUNT, ERR_COUNT and DROP_COUNT are not cleared by enable.

Writing CTRL.ENABLE = 0 while ACTIVE or ERROR moves the queue to DRAINING. A
DRAINING queue fetches nothing. It becomes DISABLED when no job of the queue is
in flight or waiting for its record.

A queue error (section `Status codes`_) moves an ACTIVE or DRAINING queue to
ERROR and sets the ERROR register. An ERROR queue fetches nothing, and the jobs
already in flight run to completion and get their records. Software recovers the
queue by writing CTRL.ENABLE = 0, waiting for DISABLED, and enabling it again.

Arbitration
-----------

A queue is eligible when all of the following hold:

* it is ACTIVE and its submission ring is not empty,
* its completion ring has room for one more record, counting the records
  unacknowledged and the jobs in flight or waiting for their records, except
  a job whose record a CQ_HEAD write has already acknowledged,
* fewer than two of its jobs hold a completion-buffer entry.

Two completion-buffer entries are reserved for each queue, so eligibility
depends only on the queue's own state and jobs, and a queue that stalls never
stalls another. Each free thread takes one job from the eligible queues in
weighted round-robin order, with WEIGHT descriptors per queue per round. A
thread is free when it holds no job and its entropy pool is full. Jobs of one
queue can run on both threads at once, and their records are still written in
submission order.

Interrupts
----------

A record counts as written in the cycle its write response is taken on the
manager port, and a record whose write fails is never counted. A CQ_HEAD
write may also acknowledge a record whose write address has been issued and
whose write response has not yet been taken, by naming the ring index one
past it, and it may name the index one past a failed record. A record
acknowledged ahead of its response neither adds to the count nor starts the
timer. Each queue has one interrupt timer. It starts at 0 when a record
is written while no record of the queue is unacknowledged, restarts at 0 when a
CQ_HEAD write leaves records unacknowledged, and stops when a CQ_HEAD write
acknowledges every record. It counts one per cycle while it runs. After a
partial acknowledgement the timer therefore measures the age of the
acknowledgement, not of the oldest remaining record.

The interrupt ``o_irq[q]`` is high while the number of unacknowledged records
is at least IRQ_COUNT and IRQ_COUNT is not 0, or while the timer runs and has
reached IRQ_TIMER and IRQ_TIMER is not 0. It rises four cycles after the
write response that brings the count to IRQ_COUNT, or IRQ_TIMER + 4 cycles
after the write response that starts the timer. It falls when both conditions
are false, after a CQ_HEAD write or a change of IRQ_COUNT or IRQ_TIMER.

Descriptor
==========

A descriptor is eight little-endian 64-bit words. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [7:0]
     - opcode
     - job type (section `Job types`_)
   * - 0
     - [8]
     - KEY_SLOT
     - the private key, scalar, seed and curve come from a key slot
   * - 0
     - [9]
     - GEN_POINT
     - ECDH with the curve's generator as the point
   * - 0
     - [15:10]
     - reserved
     - must be 0
   * - 0
     - [18:16]
     - slot
     - key slot, ignored unless KEY_SLOT is set
   * - 0
     - [31:19]
     - reserved
     - must be 0
   * - 0
     - [47:32]
     - n_bytes
     - L, the byte length of the modulus or field element
   * - 0
     - [63:48]
     - e_bytes
     - E, the byte length of the exponent, digest, message or long operand.
       Ignored by job types that have no such input
   * - 1
     - [63:0]
     - src_addr
     - input buffer address, any byte alignment
   * - 2
     - [63:0]
     - dst_addr
     - output buffer address, any byte alignment
   * - 3 to 7
     - [63:0]
     - reserved
     - must be 0

A descriptor is malformed when its opcode is unknown, a reserved bit is set, a
flag is set that the job type does not allow, or L or E lies outside the job
type's range. A malformed descriptor ends the job with MALFORMED, and nothing
beyond the descriptor is read and nothing is written to the output buffer.

Job types
=========

Operands and results
--------------------

The input buffer holds the job's operands as big-endian byte strings, back to
back in the order of the table below with no padding. The output buffer
receives the results in the same way, each L bytes long unless the table says
otherwise. Results are fully reduced and padded with leading zero bytes to
their length. Only the bytes of the results are written, and bytes before and
after them in host memory keep their contents. Every operand is read before the
first result is written, so the output buffer may overlap the input buffer. An
operand that is shorter than the internal register is zero-extended, and a
modulus can have leading zero bytes. The Ed25519 job types take and give byte
strings instead (section `Ed25519 job types`_).

Job types of this release
-------------------------

The job types of this release are MODEXP, DH, RSA_CRT, MODMUL, MODADD, MODSUB,
MODRED, MODINV, ECDSA_SIGN, ECDSA_VERIFY, ECDH and X25519. Every other job type
in the table answers UNSUPPORTED, and its format is kept so that later releases
implement it without change. These are ED25519_SIGN and ED25519_PUBKEY. Of the
job types of this release RSA_CRT, ECDSA_SIGN and ECDH allow KEY_SLOT, and only
ECDH allows GEN_POINT.

The job types are listed below. In the inputs column every length is L unless
given, and "curve" stands for p, a, b, n, Gx and Gy of L bytes each, in that
order.

.. list-table::
   :header-rows: 1
   :widths: 7 14 14 10 30 25

   * - Opcode
     - Job
     - L
     - E
     - Inputs in order
     - Outputs in order
   * - 0x01
     - MODEXP
     - 16 to 512
     - 1 to 512
     - base, exponent e (E), modulus N
     - base^e mod N
   * - 0x02
     - DH
     - 16 to 512
     - 1 to 512
     - base, private exponent x (E), prime p
     - base^x mod p
   * - 0x03
     - RSA_CRT
     - 16 to 512, even
     - 1 to 512 without KEY_SLOT
     - message m. Without KEY_SLOT also p, q, dp, dq, qinv (L/2 each) and
       e (E)
     - m^d mod pq
   * - 0x04
     - MODMUL
     - 16 to 512
     - 
     - a, b, modulus N
     - a * b mod N
   * - 0x05
     - MODADD
     - 16 to 512
     - 
     - a, b, modulus N
     - a + b mod N
   * - 0x06
     - MODSUB
     - 16 to 512
     - 
     - a, b, modulus N
     - a - b mod N
   * - 0x07
     - MODRED
     - 16 to 512
     - 1 to 2L, at most 512
     - a (E), modulus N
     - a mod N
   * - 0x08
     - MODINV
     - 16 to 512
     - 
     - a, prime p
     - a^(p-2) mod p
   * - 0x10
     - ECDSA_SIGN
     - 24 to 66
     - 1 to 66
     - curve unless KEY_SLOT, digest (E), private scalar d unless KEY_SLOT
     - r, s
   * - 0x11
     - ECDSA_VERIFY
     - 24 to 66
     - 1 to 66
     - curve, digest (E), public point Qx, Qy, signature r, s
     - none, the status gives the result
   * - 0x12
     - ECDH
     - 24 to 66
     - 
     - curve unless KEY_SLOT, point Px, Py unless GEN_POINT, scalar d unless
       KEY_SLOT
     - x, y
   * - 0x13
     - X25519
     - 32
     - 
     - scalar k, u-coordinate u
     - u-coordinate
   * - 0x14
     - ED25519_SIGN
     - 32
     - 0 to 16,384
     - message M (E), seed (32) unless KEY_SLOT
     - signature R_enc, S (32 each)
   * - 0x15
     - ED25519_PUBKEY
     - 32
     - 
     - seed (32) unless KEY_SLOT
     - public key A_enc (32)

The rules below complete the table.

* An exponent of value 0 gives 1 mod N, including 0^0.
* The inputs that must be below the modulus are the base of MODEXP and DH,
  a and b of MODMUL, MODADD and MODSUB, a of MODINV and m of RSA_CRT.
  Otherwise the job ends with OPERAND_RANGE.
* An even modulus or prime ends the job with EVEN_MODULUS.
* RSA_CRT computes m^dp mod p and m^dq mod q, recombines them with qinv and
  checks the result S against the public exponent before release. The key
  must satisfy the rules below, which are checked in this order after m is
  loaded.

  * p or q even gives EVEN_MODULUS.
  * e even or below 3 gives OPERAND_RANGE. This covers e = 0 and e = 1.
  * m not below N = pq gives OPERAND_RANGE.
  * qinv not below p gives OPERAND_RANGE.
  * p and q may have different bit lengths, but each must have a nonzero
    most significant 64-bit word within ceil(L/16) words, that is more than
    64(ceil(L/16) - 1) bits. A shorter prime gives OPERAND_RANGE.

  The engine does not check that p and q are prime or that dp, dq and qinv
  belong to them. A key that is not consistent fails the check against e,
  and so does any fault in the computation: S^e must equal m mod p and mod
  q, otherwise the job ends with FAULT and nothing is written.
* With KEY_SLOT, E of the descriptor is ignored for RSA_CRT. The public
  exponent is slot word 160, and its length in bytes is
  ceil(SLOT_BITS[28:16] / 8), limited to 1 to 8.
* MODINV gives a^(p-2) mod p, the inverse of a when p is prime, and 0 for
  a = 0. The engine does not check that p is prime.
* KEY_SLOT is allowed for RSA_CRT, ECDSA_SIGN, ECDH, ED25519_SIGN and
  ED25519_PUBKEY, and GEN_POINT for ECDH only. No job format reads a slot for
  DH or X25519, so policy bits 0 and 4 have no effect. With KEY_SLOT the
  curve is taken only from the slot, and the descriptor supplies none. The
  scalar or key then comes from the slot and is left out of the input
  buffer.
* ECDSA signs and verifies the digest's leftmost bits, truncated to the bit
  length of n as in FIPS 186-5. The nonce is drawn from the entropy port.
* The curve y^2 = x^3 + ax + b must have an odd prime p and a generator G of
  odd prime order n. Every ECC job checks that p is odd, and ECDSA_SIGN and
  ECDSA_VERIFY check n as well (EVEN_MODULUS, p first). a and b may take any
  value below 2^(8L) and are used modulo p. The engine
  does not check that p and n are prime or that n is the order of G, and a
  curve that breaks these rules gives undefined results or FAULT.
* Point coordinates (Px, Py, Qx, Qy) must be below p and satisfy the curve
  equation, and G must satisfy it where the job uses G (ECDSA_SIGN,
  ECDSA_VERIFY and ECDH with GEN_POINT). Otherwise the job ends with
  INVALID_POINT.
  The point at infinity has no encoding as an input.
* The point P of an ECDH job without GEN_POINT, inline or with KEY_SLOT, must
  also lie in the subgroup generated by G, so n·P must be the point at
  infinity. Otherwise the job ends with INVALID_POINT and writes nothing. This
  is the full public-key validation of NIST SP 800-56A (Recommendation for
  Pair-Wise Key-Establishment Schemes Using Discrete Logarithm Cryptography,
  section 5.6.2.3.3), so the curve may have a cofactor other than 1. With
  GEN_POINT the point is G, and n·P is not checked. The check takes the same
  number of cycles for every P and n of one L.
* The scalar d of ECDH and ECDSA_SIGN must lie in [1, n-1], otherwise the job
  ends with SCALAR_RANGE. n-1 is valid.
* After EVEN_MODULUS, ECDH checks that the point is below p and on the curve,
  then, without GEN_POINT, that n·P is the point at infinity, and then d.
  ECDSA_SIGN checks d and then G, and ECDSA_VERIFY checks Q and G and then r
  and s. With KEY_SLOT, ECDH and ECDSA_SIGN first check the slot's prepared
  constants (n0' and R^2 of p, and of n for ECDSA_SIGN) after EVEN_MODULUS, and
  a constant that fails its check ends the job with FAULT before the point and
  scalar checks.
* An ECDH job whose product is the point at infinity ends with FAULT, as does
  every result that fails its check on the curve before release.
* An ECDSA nonce takes s + 1 entropy words (64 bits or more beyond n) reduced
  mod n. When it gives kG at infinity, r = 0 or s = 0, the job ends with
  SIG_ZERO and software submits it again.
* ECDSA_VERIFY ends with VERIFY_FAIL when r or s lies outside [1, n-1], when
  u1 G + u2 Q is the point at infinity, or when its x-coordinate mod n
  differs from r.
* Each ECDH job takes s + 1 entropy words and each ECDSA_SIGN job 2s + 2
  (s = ceil(L/8)). ECDSA_VERIFY takes none. DH takes two entropy words and
  RSA_CRT four. MODEXP, MODMUL, MODADD, MODSUB, MODRED, MODINV and slot
  preparations take none.
* An X25519 scalar and u-coordinate are big-endian integers, so software
  reverses the byte order of RFC 7748 (Elliptic Curves for Security, section
  5). The engine clamps k and clears bit 255 of u as RFC 7748 does, and then
  reduces u modulo p = 2^255 - 19, so u from p to 2^255 - 1 is accepted. The
  result is the canonical u-coordinate of kP, below p. It is zero where RFC
  7748 gives an all-zero output (u = 0, points of small order and the point
  at infinity), and the job still ends with OK.
* X25519 draws two entropy words. The scalar is blinded as k + t·h with t
  the first word. The multiplier h is 8·l, the order of the curve group, when
  the Legendre symbol of u^3 + 486662·u^2 + u is 0 or 1, and 8·l', twice the
  order 4·l' of the twist group, when it is -1 (l and l' are the prime
  factors of the two orders). The ladder runs over 320 scalar bits whatever k and t are. The
  second word, with bit 0 forced to 1, is the projective Z of the ladder's
  start point.
* The ladder over the blinded scalar ends with (X2 : Z2) = kP and
  (X3 : Z3) = (k+1)P, and these are checked against the reduced u before
  release. The job ends with FAULT and writes nothing unless the Legendre
  symbol came out as 0, 1 or p - 1, neither output is (0 : 0), and, modulo p
  and with A = 486662,

  (u·Z2 - X2)^2·X3^2 + (u·X2 - Z2)^2·Z3^2
  - 2·((u·X2 + Z2)·(u·Z2 + X2) + 2A·u·X2·Z2)·X3·Z3 = 0.

  The result x must also satisfy x·Z2 = X2 modulo p, or be 0 where Z2 = 0
  modulo p, which covers the inversion and the conversion to canonical form.
  Where Z2 is not 0 modulo p, the double formed in every ladder step must
  also have X other than 0 modulo p, which holds for every correct ladder
  with these multipliers and a clamped k.
  The relation holds exactly when x((k+1)P) is one of the roots x(kP ± P), and
  correct outputs satisfy it for every u other than 0, including points of
  small order, points on the twist and kP at infinity. For u = 0 the result is
  0 without the check, because the ladder's sum step then gives (0 : 0).

Ed25519 job types
-----------------

ED25519_SIGN and ED25519_PUBKEY compute Ed25519 as RFC 8032 (Edwards-Curve
Digital Signature Algorithm, section 5.1) defines it, without context or
prehash. This release answers UNSUPPORTED for both, because the engine does
not run them yet. Their format is fixed by this section, so the release that
runs them implements it without change, and a descriptor of either is checked
against it before UNSUPPORTED is given.

Inputs and outputs are the byte strings of RFC 8032 in the order in which RFC
8032 prints them, and software copies them to and from the buffers unchanged.
The seed is the 32-byte secret key, the message M has E bytes, the signature
is R_enc followed by S (64 bytes) and the public key A_enc has 32 bytes. The
test vectors of RFC 8032, section 7.1, are therefore used as printed. Where
RFC 8032 reads 32 or 64 bytes as an integer, it reads them little-endian, and
so does the engine. The rules of the descriptor are listed below. A descriptor
that breaks one is MALFORMED, and nothing beyond it is read.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - ED25519_SIGN
     - ED25519_PUBKEY
   * - L
     - 32
     - 32
   * - E
     - message length, 0 to 16,384
     - ignored
   * - KEY_SLOT
     - allowed
     - allowed
   * - GEN_POINT
     - not allowed
     - not allowed

With KEY_SLOT the seed comes from the slot and is left out of the input
buffer, so ED25519_PUBKEY then reads no input. The slot must be READY, have
key type ED25519, the queue's owner tag, a key size of 32 bytes and policy bit
5 for ED25519_SIGN or 6 for ED25519_PUBKEY. Otherwise the job ends with
KEY_ACCESS. The job takes s, the prefix, A_enc and A from the slot's prepared
area (section `Slot word layout`_). With an inline seed the job expands the
seed itself, taking s as the clamped low half of SHA-512(seed), the prefix as
its high half and A = [s]B. ED25519_PUBKEY returns A_enc. ED25519_SIGN returns the
signature of RFC 8032, section 5.1.6, which is the same for a slot seed and
for the same seed inline.

The message is read from host memory once, and every hash of the job reads
that copy. A message of 0 bytes is not read. Every seed and every message of
0 to 16,384 bytes can be signed, including those whose nonce r, challenge k or
response S is 0 or L - 1 modulo L, where L is the order of B. The two job
types have no job error other than FAULT.

Each product with the base point runs the X25519 ladder on u = 9 over the
scalar plus t·L, from a start point with a random projective Z. It draws two
entropy words, t and then Z with bit 0 forced to 1. ED25519_SIGN therefore
draws two words with KEY_SLOT and four with an inline seed, ED25519_PUBKEY none
with KEY_SLOT and two with an inline seed, and the preparation of a slot four.
The result does not depend on them.

Before a result leaves the engine the job checks it, and a check that fails
ends the job with FAULT with nothing written. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Job type
     - Checks, all of which must hold
   * - ED25519_SIGN
     - r and k, hashed again from the message copy, equal the values from
       which R and S were computed. With an inline seed, s and the prefix,
       hashed again from the seed, equal those used. A lies on the curve and
       A_enc is its encoding. S is below L. The encoding of [S]B - [k]A equals
       R_enc
   * - ED25519_PUBKEY
     - A lies on the curve and A_enc is its encoding

The status codes of the two job types are listed below in the order of
section `Status codes`_.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Cause
   * - MALFORMED
     - L other than 32, E above 16,384 for ED25519_SIGN, GEN_POINT or a
       reserved bit set
   * - UNSUPPORTED
     - every descriptor that is not malformed, in this release
   * - KEY_ACCESS
     - with KEY_SLOT, a slot that breaks the rules above
   * - DMA_ERROR
     - SLVERR or DECERR on the descriptor fetch, or on the read of the message
       or the seed
   * - FAULT
     - a check before release that fails, or a parity error
   * - WRITE_ERROR
     - SLVERR or DECERR on the write of the result
   * - OK
     - the 64-byte signature or the 32-byte public key was written

Both cycle counts of ED25519_SIGN depend only on E, KEY_SLOT and B, and those
of ED25519_PUBKEY only on KEY_SLOT and B. They do not depend on the seed, the
message bytes or whether the other thread is idle or busy. The message and
the seed are separate operand reads of the load deadline. ED25519_SIGN with
KEY_SLOT and a message of up to 256 bytes takes at most 320,000 cycles from
the SQ_TAIL doorbell write to the record write, with the reset value of
BUS_BUDGET on a bus of 64-cycle read latency without backpressure.

Completion record
=================

A completion record is 16 bytes, two little-endian 64-bit words, written with
one 16-byte write. Its fields are listed below with bit numbers over the 128
bits.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - sq_index
     - ring index of the descriptor
   * - [23:16]
     - status
     - status code (section `Status codes`_)
   * - [31:24]
     - reserved
     - 0
   * - [63:32]
     - total_cycles
     - cycles from the grant of the job to a thread until the record is handed
       to the completion unit
   * - [95:64]
     - exec_cycles
     - cycles of the execute phase, 0 if the job ended before it
   * - [111:96]
     - result_bytes
     - bytes written to the output buffer, 0 unless the status is OK
   * - [126:112]
     - reserved
     - 0
   * - [127]
     - phase
     - phase bit of the ring pass

Status codes
============

Job errors end the job and the queue goes on. Queue errors end the job and move
the queue to ERROR. A job that ends with a status other than OK or WRITE_ERROR
writes nothing to its output buffer, with one exception: a parity error in the
staging buffer found while the result is being written out ends the job with
FAULT after part of the result has left. The words sent before the error stay
in the output buffer and the rest are written as zeros. After WRITE_ERROR the
contents of the output buffer are not defined. The codes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 66

   * - Code
     - Name
     - Class
     - Meaning
   * - 0x00
     - OK
     - 
     - the job completed and its results were written
   * - 0x01
     - EVEN_MODULUS
     - job
     - the modulus or prime is even
   * - 0x02
     - OPERAND_RANGE
     - job
     - an operand is not below the modulus
   * - 0x03
     - INVALID_POINT
     - job
     - an input point is not on the curve, or an ECDH point lies outside the
       subgroup of G
   * - 0x04
     - SCALAR_RANGE
     - job
     - a scalar is 0 or not below n
   * - 0x05
     - VERIFY_FAIL
     - job
     - the ECDSA signature does not verify
   * - 0x06
     - SIG_ZERO
     - job
     - the nonce gave r or s of zero
   * - 0x07
     - FAULT
     - job
     - a parity error, a failed verify-after-sign, a failed curve check, a
       prepared slot constant that fails its check, a failed check of an
       Ed25519 result or a result word of the Montgomery array that found the
       array's write queue full
   * - 0x08
     - UNSUPPORTED
     - job
     - the job type is not implemented in this release
   * - 0x10
     - MALFORMED
     - queue
     - the descriptor is malformed (section `Descriptor`_)
   * - 0x11
     - KEY_ACCESS
     - queue
     - the slot is not READY, its owner tag differs from the queue's, its
       policy does not allow the job type, its key type does not suit the job
       type, or L differs from its key size
   * - 0x12
     - DMA_ERROR
     - queue
     - SLVERR or DECERR on the descriptor fetch or an operand read
   * - 0x13
     - WRITE_ERROR
     - queue
     - SLVERR or DECERR on a result write

When several codes apply, the job ends with the first in this order: DMA_ERROR
on the descriptor fetch, MALFORMED, UNSUPPORTED, KEY_ACCESS, DMA_ERROR on an
operand, EVEN_MODULUS, OPERAND_RANGE, and then the codes of the job's
computation. A descriptor of a job type that this release does not implement
is therefore checked against the rules of its format first.

A record of a job that ended with a queue error is written like any other, and
ERROR holds its code and the descriptor's ring index. When a record write
itself gets SLVERR or DECERR, the queue moves to ERROR with code WRITE_ERROR
and the failed record's ring index, and CQ_TAIL stays at that index. Later records of the queue are then
dropped and counted in DROP_COUNT, and they still count in JOB_COUNT and
ERR_COUNT. A queue error or failed record write on a queue already in ERROR
leaves ERROR as it is.

Cycle counts and deadlines
==========================

Each job passes through the phases fetch, load, execute and store on its
thread. total_cycles starts in the cycle the job is granted. exec_cycles counts
from the end of the load phase to the end of the job's program. A job that
ends with UNSUPPORTED runs the first instruction of the program, which gives
that status, so its exec_cycles is not zero. Fetch, load and store end at
deadlines computed from public values, and a phase that finishes early waits
for its deadline. The deadlines are listed below, with B the value of
BUS_BUDGET when the job was granted.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Phase
     - End no earlier than
   * - fetch
     - grant + B + 86
   * - load
     - fetch deadline + 24 + the sum over the operand reads of
       (B + ceil(bytes / 8) + 80) + the sum over the key reads of
       (2 * words + 16) + the sum over the entropy requests of (words + 8)
   * - execute
     - the end of the job's program
   * - store
     - end of execute + the sum over the results of
       (B + 3 * ceil(bytes / 16) + 140)

The constants hold the engine's own work in each phase and the other thread's
traffic that can be ahead of the job's own. That is 64 cycles on the shared
read data channel (four 16-beat bursts) in the fetch and in each operand read,
and 108 cycles on the write channels (a 512-byte result and two records) in
each result. The record is handed over when the store phase ends. A phase that
overruns its deadline still completes, late, and increments OVERRUN0 or
OVERRUN1 of its thread.

The length of the job's program depends only on the job type, L, E for the
job types that read it (with KEY_SLOT for RSA_CRT, the slot's public exponent
length in its place) and the flags, never on the values of the operands or on
the word length of the modulus, prime or group order. ECDSA_SIGN and
ECDSA_VERIFY also depend on the bit length of n where 8E exceeds it, because
the digest is truncated by one halving pass per bit. exec_cycles can differ
by one cycle between an even and an odd B, because execute then starts on the
other parity of the threads' alternating array slots. On a bus whose read
latency stays within B, whose write responses arrive within B cycles of the
last beat of their burst, that returns the beats of each burst without idle
cycles on R between them, and that applies no backpressure, no phase
overruns. Both counts then depend only on these values and B, whether the
other thread is idle or busy.

The read latency of a burst is the number of cycles from its AR handshake to
the handshake of its first R beat, less the unbroken run of R beats of other
bursts that ends in the cycle before that first beat (counting only beats after
the AR handshake). Such a run is queueing on the shared read data channel,
which the constants above allow for as long as it holds no burst of the other
thread issued after the job's own. The latency therefore stays within B when
the first beat of every burst arrives no later than B cycles after its AR
handshake, or when R carries beats of other bursts in every cycle from the
B-th cycle after that handshake until the first beat.

Entropy
=======

Each thread has a pool of 32 entropy words, refilled only while the thread holds
no job. Words accepted on the entropy port are dealt to the pools in fixed
alternation, word k after reset to pool k mod 2, and a word dealt to a full
pool, or to the pool of a thread that holds a job, is discarded. A thread
takes a job only when its pool is full, so no entropy wait falls inside the
cycle counts. ``o_ent_ready`` can be low at any time.

AXI4 manager
============

The manager port has 64-bit addresses and 128-bit data. Every burst is INCR
with 16-byte beats, at most 16 beats long, and never crosses a 4 KB boundary.
The IDs are used as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Channel
     - ID
     - Use
   * - read
     - 0 to 3
     - descriptor and operand reads of thread 0
   * - read
     - 4 to 7
     - descriptor and operand reads of thread 1
   * - write
     - 0
     - results of thread 0
   * - write
     - 1
     - results of thread 1
   * - write
     - 2
     - completion records

Up to eight reads can be outstanding, four per thread. Read data of different
IDs can be interleaved. Reads cover whole 16-byte beats, so bytes next to an
operand can be read and are discarded. Writes use strobes, so only result and
record bytes are written. Write bursts are not interleaved.

On SLVERR or DECERR in a read, the thread issues no further read for the job,
apart from reads already prepared, which can still be issued up to two cycles
after the error beat and stay inside the job's input buffer. It waits for the
last beat of every burst it has outstanding, discards their data and ends the
job with DMA_ERROR. On SLVERR or DECERR in a result write, the
thread raises no further write address for the job later than the cycle after
the one in which it takes the error response, and such a burst stays inside
the job's output buffer. The record carries WRITE_ERROR once every write
response has arrived.

Where requests meet
===================

The outcome of requests that meet on one queue, slot or resource is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - SQ_TAIL doorbell and a descriptor fetch of the same queue in one cycle
     - The fetch sees the tail before the write. A descriptor posted by the
       write is fetched later
   * - Both threads free in one cycle
     - The arbiter decides for thread 0 on even cycles and for thread 1 on
       odd cycles, one decision per cycle, so the two never take the same
       descriptor
   * - CTRL.ENABLE = 0 with jobs in flight
     - DRAINING. The jobs finish, their records are written, then DISABLED
   * - Ring register write while the queue is not DISABLED
     - Refused
   * - QUEUE_OWNER write while the queue has a job in flight or is not
       DISABLED
     - Refused. Each job keeps the owner tag its queue had when the job was
       granted
   * - QUEUE_OWNER write and CTRL.ENABLE = 1 of the same queue at the same
       time
     - Order free. If the tag write is accepted, it takes effect before the
       first descriptor fetch of the queue
   * - Two jobs of one queue finishing in either order
     - Records are written in submission order. A finished job's record waits
       for the earlier ones
   * - Full completion ring
     - The queue is not eligible. Other queues go on
   * - Both completion-buffer entries of a queue in use
     - The queue is not eligible. Other queues go on
   * - Failed record write with a later record of the queue waiting
     - The failed record is retired. The queue moves to ERROR, and the later
       records are dropped and counted. Other queues go on
   * - ZEROIZE while a thread reads the same slot
     - The read already started completes and the job runs on its copy.
       Later reads are refused
   * - ZEROIZE while the slot is PREPARING
     - A preparation not yet started is withdrawn. A running one is aborted,
       and its later reads, constants writes and end are refused, so it never
       makes the slot READY. Constants it wrote are swept with the slot
   * - LOCK while both threads are free and a host job is eligible
     - The preparation starts first, on thread 0 in even cycles and on
       thread 1 in odd cycles. A host job chosen in the cycle before the LOCK
       took effect is granted, and the preparation goes to the other thread
       or waits for the next free one
   * - Slot preparation of one slot and a host job's read of another
     - Independent. Each thread uses the key store in its own cycles
   * - LOCK while a thread reads the slot
     - Cannot happen, because reads need READY and LOCK needs LOADING
   * - CQ_HEAD doorbell and a record write of the same queue in one cycle
     - The record is counted as unacknowledged after the doorbell takes
       effect, unless the doorbell names the ring index one past it
   * - Both threads requesting reads in one cycle
     - Read addresses are issued for thread 0 on even cycles and for thread 1
       on odd cycles. A descriptor fetch is a read of the thread that took
       the job
   * - Both threads and the completion unit requesting writes in one cycle
     - Completion records first, then thread 0, then thread 1, one burst at a
       time
   * - Both threads requesting the key store in one cycle
     - The key store serves thread 0 on even cycles and thread 1 on odd
       cycles
   * - A slot word written through the root-of-trust port while a thread
       reads a key
     - Order free. The word write and its B response can be delayed, and the
       key read is never delayed
   * - A thread waiting for entropy while the other thread's pool is refilled
     - The thread waits before it takes a job, outside its counts, and words
       keep the fixed alternation
   * - Host writes to the message of an ED25519_SIGN job while the job reads
       it
     - Order free for each byte. The message is read once, and the signature
       is that of the bytes read
   * - Reset while both threads are busy
     - Section `Reset`_

Reset
=====

The engine has one clock domain and one reset. While ``i_rst_n`` is low every
valid and ready output is low and ``o_irq`` is 0, so no port accepts a
transfer. Reset drops every job in
flight without a record and without further writes. Registers return to the
reset values of the tables, queues are DISABLED, and slots are EMPTY with
generation 0. The AXI4 manager port must be reset together with its
interconnect, because beats of transfers issued before the reset are not
expected afterwards.

A slot preparation job in flight is dropped with its slot, which is EMPTY
after reset.

Both register ports accept an access in the first cycle in which ``i_rst_n`` is
high. In that cycle ``AWREADY``, ``WREADY`` and ``ARREADY`` of both ports are
high.

After reset the engine clears the key store, both operand partitions and the
modulus buffers, and STATUS.SWEEP_BUSY is 1 on both ports until the clearing
ends. Jobs wait until then, and slot commands are refused (section
`Slot commands`_).
