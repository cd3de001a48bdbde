=========
Key Store
=========

.. sectnum::

Design
======

The key store (``ipk_keystore``) holds eight key slots of 256 words of 64 bits
in one single-port RAM of 2,048 x 65 bits behind the RAM wrapper. Bit 64 of
every word is even parity over bits 63:0. Slot s occupies addresses 256·s to
256·s + 255. Key words enter only through the root-of-trust word port and
leave only through the two thread read ports. Slot metadata (type, bit
lengths, owner tag, policy) is held by the root-of-trust port and comes in on
``i_slot_meta``.

Each slot has a state and an 8-bit generation count, both reset to EMPTY and
0. The root-of-trust port moves a slot through its states as listed below.

============== ============ =============== ==========================================
Command        From         To              Effect
============== ============ =============== ==========================================
LOAD           EMPTY        LOADING         word writes to the slot are taken
LOCK           LOADING      PREPARING       ``o_prep_req[s]`` pulses for one cycle
(none)         PREPARING    READY           one cycle later, while the slot
                                            preparation job is not built
ZEROIZE        any          ZEROIZING       read port closed, generation + 1
(sweep done)   ZEROIZING    EMPTY           all 256 words are zero
============== ============ =============== ==========================================

LOAD and LOCK in any other state are ignored, as are commands during the
reset sweep. A word write is taken in every state but stored only while the
slot is LOADING and the address is below 192, so the prepared-constants area
(192 to 255) is never written from the port.

RAM port
========

The RAM does one access per cycle. Thread 0 owns the even cycles after reset
and thread 1 the odd cycles, so a read burst proceeds at one word every two
cycles whatever the other thread does. In the other cycles the port serves, in
this order, the reset sweep, a root-of-trust word write and the sweep of a
zeroized slot. ``o_ks_wr_ready`` is low while the port is taken by a read or
the reset sweep.

After reset the whole RAM is written with zeros in 2,048 cycles while
``o_sweep_busy`` is high. During the sweep no request or word write is taken.

A zeroized slot is swept in 256 free cycles. The sweep of a slot starts only
when no read burst of that slot is still issuing reads, and the sweeps of
several zeroized slots run one after another, lowest slot first.

Read ports
==========

A request is taken when ``o_key_req_ready`` is high, which is whenever the
thread has no request open and the reset sweep is over. The access check is
made once, in the cycle the request is taken, by the function
``key_access_ok``. It grants the request when every condition below holds.

* ``words`` is 1 to 256 and ``offset + words`` is at most 256.
* For a host job (``prep`` = 0) the slot is READY, its owner tag equals
  ``owner_tag`` of the request, and the slot's policy bit of ``opcode`` is set
  (DH, RSA_CRT, ECDSA_SIGN, ECDH or X25519; other job types have none).
* For a preparation read (``prep`` = 1) the opcode is SLOT_PREP and the slot is
  PREPARING.

A ZEROIZE of the slot in the same cycle counts as ZEROIZING, so that request
is refused.

A granted request is one uninterrupted burst. Word ``offset + i`` is read in
the i-th cycle of the thread's phase and appears on ``o_key_word`` with
``o_key_word_valid`` one cycle later, so words arrive every second cycle with
no backpressure. ``o_key_done`` follows one cycle after the last word. A
refused request gives ``o_key_done`` with ``o_key_ok`` low two cycles after it
was taken and no words.

A ZEROIZE during a burst does not stop it, so the thread receives the key as
it was when the request was taken. ``o_key_info`` then carries the generation
read at the request.

A parity error in any word of a burst lets the burst run to its end and then
gives ``o_key_done`` with ``o_key_ok`` low and ``o_key_fault`` high. The
thread ends the job with FAULT.

``o_key_word`` is zero in every cycle without ``o_key_word_valid``, so one
thread's port never shows the other's words.

Ports
=====

The key store's ports are listed below. Thread ports are packed arrays
indexed by thread. Every ready output is low while ``i_rst_n`` is low.

===================== === ======================== =======================================
Port                  Dir Type                     Use
===================== === ======================== =======================================
``i_clk``             in  1                        clock
``i_rst_n``           in  1                        synchronous reset, active low
``i_ks_cmd_valid``    in  1                        command pulse
``i_ks_cmd_slot``     in  slot_id_t                slot of the command
``i_ks_cmd``          in  key_cmd_e                LOAD, LOCK or ZEROIZE
``i_ks_wr_valid``     in  1                        word write offered
``o_ks_wr_ready``     out 1                        word write taken
``i_ks_wr_slot``      in  slot_id_t                slot of the write
``i_ks_wr_addr``      in  8                        word address in the slot
``i_ks_wr_data``      in  word_t                   key word
``i_slot_meta``       in  slot_meta_t [8]          type, bit lengths, owner tag, policy
``o_slot_state``      out slot_state_e [8]         state of each slot
``o_slot_gen``        out [8][8]                   generation of each slot
``o_sweep_busy``      out 1                        reset sweep under way
``o_prep_req``        out [8]                      one-cycle pulse on LOCK
``i_key_req_valid``   in  [2]                      read request offered
``o_key_req_ready``   out [2]                      read request taken
``i_key_req``         in  key_req_t [2]            slot, owner tag, opcode, prep, offset,
                                                   words
``o_key_word_valid``  out [2]                      key word valid
``o_key_word``        out word_t [2]               key word, zero when not valid
``o_key_done``        out [2]                      one-cycle pulse, request finished
``o_key_ok``          out [2]                      granted and read without parity error,
                                                   with done
``o_key_fault``       out [2]                      parity error in the burst, with done
``o_key_info``        out key_info_t [2]           type, bit lengths and generation of a
                                                   granted request, zero when refused
===================== === ======================== =======================================

Verification
============

``make test-keystore`` runs ``dv/keystore/tb_keystore.sv``. The bench drives
the root-of-trust commands, word writes and metadata as the register port
would, keeps its own copy of every slot and compares every word read with it.
A monitor checks that ``o_key_word`` is zero whenever it is not valid.

The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Content
   * - Reset sweep
     - sweep length, ports closed in reset and in the first cycle after it,
       every slot EMPTY with generation 0
   * - Load and read
     - full, partial and last-word reads on both threads, key info, one
       ``o_prep_req`` pulse per LOCK
   * - Checks
     - wrong and zero owner tag, read past the slot end, zero words, a job
       type without a policy bit, a preparation read of a READY slot, each
       policy bit against each job type
   * - Unprepared slots
     - EMPTY, LOADING and PREPARING slots refused for host jobs, a preparation
       read granted in PREPARING
   * - Both threads
     - requests in the same cycle, each thread's own words on alternate
       cycles, burst time unchanged by the other thread
   * - Zeroize
     - in EMPTY, LOADING, READY and ZEROIZING, five slots queued for their
       sweeps, the swept slot reads zero beyond a new key
   * - Races
     - ZEROIZE during a 256-word burst (burst intact, later request refused,
       sweep after the burst), ZEROIZE in the PREPARING cycle (never READY),
       ZEROIZE in the cycle a request is taken (refused)
   * - Writes
     - writes to READY slots and to the constants area ignored
   * - Parity
     - a flipped bit in the RAM gives a fault after the whole burst
   * - Reset
     - reset during a burst, slots EMPTY and the old key swept

With ``FORMAL`` defined the module adds single-expression properties for the
formal flow: every key word delivered to a thread belongs to a burst whose
request found the slot READY with an equal owner tag, or PREPARING for a
SLOT_PREP read, and ``o_key_word`` is zero when not valid. The owner condition
is restated there rather than taken from ``key_access_ok``. A SymbiYosys prove
run (smtbmc with yices, k-induction at depth 4) passes, and
fails when the owner comparison is removed from ``key_access_ok``. The run is
not yet part of a make target.
