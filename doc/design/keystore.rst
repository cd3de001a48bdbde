=========
Key Store
=========

.. sectnum::

Design
======

The key store (``ipk_keystore``) holds eight key slots of 256 words of 64 bits
in one single-port RAM of 2,048 x 65 bits behind the RAM wrapper. Bit 64 of
every word is even parity over bits 63:0. Slot s occupies addresses 256·s to
256·s + 255. Key words enter through the root-of-trust word port (words 0 to
191) and through the constants writes of the slot's own preparation job (words
192 to 255). They leave only through the two thread read ports. Slot metadata
(type, bit lengths, owner tag, policy) is held by the root-of-trust port and
comes in on ``i_slot_meta``.

Each slot has a state and an 8-bit generation count, both reset to EMPTY and
0. The slot states and their transitions are listed below.

============== ============ =============== ==========================================
Event          From         To              Effect
============== ============ =============== ==========================================
LOAD           EMPTY        LOADING         word writes to the slot are taken
LOCK           LOADING      PREPARING       a preparation job becomes pending
job end OK     PREPARING    READY           only the slot's own preparation job,
                                            under the generation it started with
job end other  PREPARING    ZEROIZING       generation + 1, the slot is swept
ZEROIZE        any          ZEROIZING       read port closed, generation + 1, a
                                            pending preparation withdrawn and a
                                            running one aborted
(sweep done)   ZEROIZING    EMPTY           all 256 words are zero
============== ============ =============== ==========================================

LOAD and LOCK in any other state are ignored, as are commands during the
reset sweep. A root-of-trust word write is taken in every state but stored
only while the slot is LOADING and the address is below 192.

A preparation that ends with any status other than OK zeroizes its slot, so a
key that could not be prepared is never used and the root of trust sees the
slot return to EMPTY with a new generation. The key store then pulses the
slot's bit of ``o_slot_zeroized`` one cycle after the end, and the
root-of-trust port clears the slot's metadata. A ZEROIZE command raises no
such pulse, because the port clears the metadata itself when it accepts the
command.

Preparation jobs
================

LOCK marks the slot's preparation pending. While any preparation is pending,
``o_prep_pending`` is high and the queue manager makes no new decision, so the
next free thread takes the preparation ahead of host jobs. A thread is free
when it requests a job (``i_job_free``), which it does only while it holds no
job and its entropy pool is full.

The lowest pending slot is offered on ``o_prep_grant_valid`` to the thread
whose phase it is, thread 0 in even cycles after reset and thread 1 in odd
cycles, so the two threads never take the same preparation. The offer is
withheld from a thread that the queue manager grants a host job in the same
cycle (``i_host_grant``). An offer is taken in the cycle it is made. The key
store then records the thread and the generation of the job. Several pending
slots are prepared in slot order, one dispatch per cycle.

The job reports its end on ``i_prep_end`` with ``i_prep_ok`` for status OK.
ZEROIZE of a slot whose preparation runs, or is handed out in the same cycle,
pulses ``o_prep_abort`` of that thread one cycle later. The command does not
withdraw an offer made in its own cycle, which keeps it off the grant path. An
end reported after the ZEROIZE, or by another thread, changes nothing.

Access rules
============

A request is taken when ``o_key_req_ready`` is high, which is whenever the
thread has no request open and the reset sweep is over. The access check is
made once, in the cycle the request is taken, by the function
``key_access_ok``. A ZEROIZE of the slot in the same cycle counts as
ZEROIZING, so that request is refused.

A host request (``prep`` = 0) is granted when every condition below holds.

* It is a read, ``words`` is 1 to 256 and ``offset + words`` is at most 256.
* The slot is READY and its owner tag equals ``owner_tag`` of the request.
* The slot's policy bit of ``opcode`` is set.
* The key type suits the job: an RSA_CRT slot for RSA_CRT, an ECC slot for
  ECDSA_SIGN and ECDH. Other job types are refused.
* ``n_bytes`` (L) equals ceil(SLOT_BITS[12:0] / 8).
* ``probe`` is set, or ``generation`` equals the slot's generation.

A preparation request (``prep`` = 1) is granted when every condition below
holds.

* A read has ``words`` of 1 to 256 and ``offset + words`` at most 256. A write
  has ``words`` of 1 to 64 and ``offset + words`` at most 64.
* The opcode is SLOT_PREP and the slot is PREPARING.
* The requesting thread runs the slot's own preparation job.
* ``generation`` equals the slot's generation.

The probe of a host job reads word 0 under any generation and returns the
generation in ``o_key_info``. Every later request of the job names that
generation, so a key read after a ZEROIZE and a new LOCK of the same slot is
refused even when owner tag, policy, type and size still match.

Read and write bursts
=====================

The RAM does one access per cycle. Thread 0 owns the even cycles after reset
and thread 1 the odd cycles, so a burst proceeds at one word every two cycles
whatever the other thread does. In the other cycles, and in a thread's cycles
while it has no burst open, the port serves, in this order, the reset sweep, a
root-of-trust word write and the sweep of a zeroized slot.
``o_ks_wr_ready`` is low while the port is taken by a thread or the reset
sweep.

A granted read is one uninterrupted burst. Word ``offset + i`` is read in the
i-th cycle of the thread's phase and appears on ``o_key_word`` with
``o_key_word_valid`` one cycle later, with no backpressure. ``o_key_done``
follows one cycle after the last word. A refused request gives ``o_key_done``
with ``o_key_ok`` low two cycles after it was taken and no words.
``o_key_word`` is zero in every cycle without ``o_key_word_valid``, so one
thread's port never shows the other's words.

A granted write (``write`` = 1) stores its words at 192 + ``offset`` upward.
``o_kput_ready`` is high in the thread's cycles while the burst is open, and a
word is taken in a cycle where both ``i_kput_valid`` and ``o_kput_ready`` are
high. Each word is stored only if the slot is still PREPARING under the
request's generation with the same job running. Otherwise it is dropped and
the burst ends with ``o_key_ok`` low. ``o_key_done`` follows two cycles after
the last word is taken.

A ZEROIZE during a read burst does not stop it, so the thread receives the key
as it was when the request was taken, and ``o_key_info`` carries the
generation read at the request. The sweep of a zeroized slot starts only when
no burst of that slot is still moving words, and the sweeps of several
zeroized slots run one after another, lowest slot first. After reset the whole
RAM is written with zeros in 2,048 cycles while ``o_sweep_busy`` is high.

A parity error in any word of a read burst lets the burst run to its end and
then gives ``o_key_done`` with ``o_key_ok`` low and ``o_key_fault`` high. The
thread ends the job with FAULT.

Ports
=====

The key store's ports are listed below. Thread ports are packed arrays
indexed by thread. Every ready and valid output is low while ``i_rst_n`` is
low.

======================== === ======================== =======================================
Port                     Dir Type                     Use
======================== === ======================== =======================================
``i_clk``                in  1                        clock
``i_rst_n``              in  1                        synchronous reset, active low
``i_ks_cmd_valid``       in  1                        command pulse
``i_ks_cmd_slot``        in  slot_id_t                slot of the command
``i_ks_cmd``             in  key_cmd_e                LOAD, LOCK or ZEROIZE
``i_ks_wr_valid``        in  1                        word write offered
``o_ks_wr_ready``        out 1                        word write taken
``i_ks_wr_slot``         in  slot_id_t                slot of the write
``i_ks_wr_addr``         in  8                        word address in the slot
``i_ks_wr_data``         in  word_t                   key word
``i_slot_meta``          in  slot_meta_t [8]          type, bit lengths, owner tag, policy
``o_slot_state``         out slot_state_e [8]         state of each slot
``o_slot_gen``           out [8][8]                   generation of each slot
``o_sweep_busy``         out 1                        reset sweep under way
``o_slot_zeroized``      out [8]                      slot zeroized by a failed preparation, pulse
``i_job_free``           in  [2]                      thread requests a job
``i_host_grant``         in  [2]                      host job granted this cycle
``o_prep_pending``       out 1                        a preparation waits for a thread
``o_prep_grant_valid``   out [2]                      preparation offered and taken
``o_prep_grant``         out prep_grant_t             slot, generation, type, bit lengths
``o_prep_abort``         out [2]                      pulse, the thread's preparation is void
``i_prep_end``           in  [2]                      pulse, preparation job ended
``i_prep_ok``            in  [2]                      its status was OK, with end
``i_key_req_valid``      in  [2]                      request offered
``o_key_req_ready``      out [2]                      request taken
``i_key_req``            in  key_req_t [2]            slot, owner tag, opcode, L, generation,
                                                      probe, prep, write, offset, words
``o_key_word_valid``     out [2]                      key word valid
``o_key_word``           out word_t [2]               key word, zero when not valid
``o_key_done``           out [2]                      one-cycle pulse, request finished
``o_key_ok``             out [2]                      granted and completed without parity
                                                      error or dropped word, with done
``o_key_fault``          out [2]                      parity error in the burst, with done
``o_key_info``           out key_info_t [2]           type, bit lengths and generation of a
                                                      granted request, zero when refused
``i_kput_valid``         in  [2]                      constants word offered
``o_kput_ready``         out [2]                      constants word taken
``i_kput_word``          in  word_t [2]               constants word
======================== === ======================== =======================================

Verification
============

``make test-keystore`` runs ``dv/keystore/tb_keystore.sv``. The bench drives
the root-of-trust commands, word writes and metadata as the register port
would, plays the threads' side of preparation jobs, keeps its own copy of every
slot and compares every word read with it. A monitor checks that
``o_key_word`` is zero whenever it is not valid. The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Content
   * - Reset sweep
     - sweep length, ports closed in reset and in the first cycle after it,
       every slot EMPTY with generation 0
   * - Load, lock and read
     - one preparation job per LOCK, READY only at its OK end, full, partial
       and last-word reads on both threads, key info
   * - Checks
     - wrong and zero owner tag, read past the slot end, zero words, a job
       type without a policy bit, each policy bit against each job type
   * - Type, size and generation
     - ECC slot for RSA_CRT and RSA slot for ECDSA_SIGN refused, L one below
       and one above the key size, a host read under another generation, a
       probe under any generation, a write from a host job, a constants
       write to a READY slot
   * - Preparation rights
     - preparation reads of LOADING and READY slots, before dispatch, from
       the other thread and under another generation refused, the own job's
       read granted, constants writes granted, past the area and from the
       other thread refused, another thread's end ignored, constants read
       back after READY
   * - Preparation races
     - ZEROIZE while pending (no dispatch), in the cycle of the hand-over
       (abort pulse, read refused, OK end ignored) and while running (abort pulse,
       later read, write and OK end refused), a stale generation against the
       slot's next key, a failed preparation zeroizing the slot with one
       ``o_slot_zeroized`` pulse for that slot only, ZEROIZE in
       the middle of a constants write (no word of the old key remains)
   * - Dispatch
     - a host grant to the offered thread wins, lowest slot first, one
       thread per job, the second slot to the other thread
   * - Both threads
     - requests in the same cycle, each thread's own words on alternate
       cycles, burst time unchanged by the other thread
   * - Zeroize
     - in EMPTY, LOADING, READY and ZEROIZING, five slots queued for their
       sweeps, the swept slot reads zero beyond a new key, reuse of a slot
       with a new key and the old generation refused
   * - Races
     - ZEROIZE during a 256-word burst (burst intact, later request refused,
       sweep after the burst), ZEROIZE in the cycle a request is taken
   * - Writes
     - root-of-trust writes to READY slots and to the constants area ignored
   * - Parity
     - a flipped bit in the RAM gives a fault after the whole burst
   * - Reset
     - reset during a burst with one preparation running and one pending,
       nothing offered in the first cycle after it, slots EMPTY, the old key
       swept, and the old job's end ignored

With ``FORMAL`` defined the module adds single-expression properties for the
formal flow, and the same rules are concurrent assertions in simulation:
a grant goes only to a READY slot with an equal owner tag or to the slot's
own preparation job in PREPARING under the current generation, every key word
delivered belongs to such a burst, every constants word stored belongs to the
slot's own running job under the current generation, and a slot becomes READY
only at its preparation job's OK end. The rules are restated there rather
than taken from ``key_access_ok``. The proof is described in the Formal
Proofs document.
