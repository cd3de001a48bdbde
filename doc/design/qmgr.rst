=============
Queue Manager
=============

.. sectnum::

Design
======

The queue manager (``ipk_qmgr``) holds the state of the sixteen queues and
their submission ring pointers, and hands jobs to the two threads. Each queue
has a state, an SQ head and an SQ tail, and an error register. The ring base,
size, weight and owner tag are held by the register ports and read as inputs.
The weighted round-robin arbiter (``ipk_wrr_arb``) sits inside the queue
manager and is shared by both threads.

A queue is eligible when it is ACTIVE, its SQ head differs from its SQ tail,
and the completion unit reports room for it (``i_room``, a free
completion-buffer entry and a free completion-ring entry). Eligibility is
registered once per cycle, so the arbiter works from flops and its decision is
registered again before it leaves the unit. A grant is therefore three stages
long:

========  ==================================================================
Cycle     Work
========  ==================================================================
E         the eligibility vector is registered from the queue state, the
          ring pointers and ``i_room``
D         the arbiter decides for the thread whose grant slot comes next,
          and the decision and the chosen queue's SQ base are registered
G         the grant pulse, the reservation pulse to the completion unit and
          the SQ head increment
========  ==================================================================

In cycle G the grant carries the queue, the SQ head as ``sq_index``, the
descriptor address SQ base + 64·``sq_index``, the queue's owner tag and the
completion-buffer entry ``i_next_entry[q]``. A thread must register the grant
in cycle G. The SQ head wraps to 0 when the incremented value equals
``i_sq_size[q]``, which is a compare and needs no modulo operator.

A cycle parity bit is reset to 0 and toggles every cycle. Thread 0 is granted
only in cycles with parity 0 and thread 1 only in cycles with parity 1, so the
decision in cycle D serves the thread whose parity comes in cycle D + 1. One
decision is taken per cycle, and both threads can never take the same
descriptor.

Ports
=====

The ports are listed below. ``Q`` is the parameter ``QUEUES`` (16 in the
engine, 2 in the proof). Per-queue and per-thread ports are packed arrays
indexed by queue or thread.

.. list-table::
   :header-rows: 1
   :widths: 24 6 26 44

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_hold_decisions``
     - in
     - logic
     - no decision is taken while high (reset sweep, clears after a job, or
       a slot preparation pending)
   * - ``i_job_req``
     - in
     - [2] logic
     - thread free and its entropy pool full (level)
   * - ``o_job_grant_valid``
     - out
     - [2] logic
     - one-cycle grant pulse
   * - ``o_job_grant``
     - out
     - [2] job_grant_t
     - grant contents, valid with the pulse
   * - ``i_sq_base``
     - in
     - [Q][64]
     - SQ base address
   * - ``i_sq_size``
     - in
     - [Q][13]
     - SQ entries, 2 to 4096
   * - ``i_weight``
     - in
     - [Q][8]
     - grants per round, 1 to 255
   * - ``i_owner_tag``
     - in
     - [Q] owner_tag_t
     - owner tag from the root-of-trust port
   * - ``i_enable_wr``, ``i_enable_q``, ``i_enable_val``
     - in
     - logic, queue_id_t, logic
     - CTRL.ENABLE write pulse
   * - ``i_sq_tail_wr``, ``i_sq_tail_q``, ``i_sq_tail_val``
     - in
     - logic, queue_id_t, ring_idx_t
     - SQ_TAIL doorbell pulse, value below SQ_SIZE
   * - ``i_tag_wr``, ``i_tag_q``
     - in
     - logic, queue_id_t
     - accepted owner-tag write pulse
   * - ``o_q_state``
     - out
     - [Q] queue_state_e
     - queue state
   * - ``o_sq_head``, ``o_sq_tail``
     - out
     - [Q] ring_idx_t
     - SQ pointers
   * - ``o_q_err_code``, ``o_q_err_index``, ``o_q_err_valid``
     - out
     - [Q] status_e, ring_idx_t, logic
     - ERROR register fields
   * - ``o_q_idle``
     - out
     - [Q] logic
     - DISABLED with no job in flight
   * - ``o_reserve_valid``, ``o_reserve_q``
     - out
     - logic, queue_id_t
     - reservation pulse, in the grant cycle
   * - ``o_ring_reset``
     - out
     - [Q] logic
     - pulse on enable or tag write, resets the completion ring
   * - ``i_room``, ``i_next_entry``, ``i_q_inflight``
     - in
     - [Q] logic
     - room for a reservation, entry it would get, reserved entries not
       yet retired
   * - ``i_qerr_valid``, ``i_qerr_q``, ``i_qerr_code``, ``i_qerr_index``
     - in
     - logic, queue_id_t, status_e, ring_idx_t
     - queue error from the completion unit

Queue states
============

The transitions are listed below. A row higher in the table wins when two
events meet in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Event
     - From
     - Result
   * - ENABLE = 1
     - DISABLED
     - ACTIVE. SQ head and tail set to 0, ERROR cleared, ``o_ring_reset[q]``
       pulsed
   * - queue error
     - ACTIVE, DRAINING
     - ERROR, code and index latched with the valid bit
   * - ENABLE = 0
     - ACTIVE, ERROR
     - DRAINING
   * - no job in flight
     - DRAINING
     - DISABLED, when ``i_q_inflight[q]`` is low
   * - owner-tag write
     - DISABLED and idle
     - SQ head and tail set to 0, ``o_ring_reset[q]`` pulsed, state kept

Every other write has no effect on the state. A queue error that reaches an
ERROR queue is ignored, so the ERROR register keeps the first error. A queue
error during DRAINING moves the queue to ERROR, and software then writes
ENABLE = 0 again to reach DISABLED. A queue error reaches the queue manager up
to three cycles after the hand-over or failed record write that caused it, so
an ENABLE = 0 written in those cycles can be overtaken by the error and leave
the queue in ERROR. An SQ_TAIL doorbell is taken in every
state. An owner-tag write in the cycle of an SQ_TAIL doorbell of the same
queue resets the tail, and the doorbell is lost.

``o_q_idle[q]`` is the only condition the root-of-trust port checks before it
accepts an owner-tag write. It is high while the queue is DISABLED and
``i_q_inflight[q]`` is low. A job holds its completion-buffer entry from its
grant until its record is written, failed or dropped, and the completion unit
keeps ``i_q_inflight[q]`` high until the queue's pending error has been
reported. A DRAINING queue becomes DISABLED only after both, so a tag write
never meets a job in flight, a job waiting for its record or a late error. The write resets both rings as an
enable does, and a job granted later carries the new tag.

Arbitration
===========

The arbiter keeps the queue whose turn it is and the grants left in its turn.
The current queue is granted again while it is eligible and has grants left.
Otherwise the next eligible queue after it in round-robin order starts a turn
of WEIGHT grants. A queue whose turn ends because it is no longer eligible
loses the grants left, and its next turn starts in full.

The registered eligibility of a queue granted in cycle D is stale in D + 1 and
D + 2, because the SQ head and the completion unit change only at the end of
the grant cycle. The queue is masked from the arbiter in those two cycles. If
it still has grants left in its turn, the arbiter waits for it rather than
passing the turn on, so a saturated queue receives exactly WEIGHT grants per
round. The wait lasts at most two cycles.

A decision taken in the cycle of a write of ENABLE = 0 or of a queue error is
dropped in cycle G, because the queue is then no longer ACTIVE. Its thread
keeps requesting and is served two cycles later. The grant credit of the
dropped decision is lost.

A decision is also dropped when its thread's request is low in cycle G, so a
thread that withdraws its request never receives a grant. The same holds when,
between D and G, an SQ_TAIL write has made the ring empty or a CQ_HEAD write
has taken the queue's room away. Both writes move a pointer backwards, which
software must not do, and the check keeps the ring pointers consistent if it
does.

A thread's request is ignored in the cycle after its grant. A thread may
therefore register its request, provided that ``i_job_req[t]`` is low from the
third cycle after the grant until the thread is free again.

Timing
======

The latencies that verification relies on are listed below. They hold while
the thread is requesting and no other queue competes.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - From
     - To
   * - SQ_TAIL doorbell in cycle n on an empty queue
     - grant pulse in cycle n + 3, or n + 4 when cycle n + 3 has the other
       thread's parity
   * - SQ_TAIL doorbell in the grant cycle of the same queue
     - the grant uses the tail before the write, and a descriptor posted by
       the write is fetched later
   * - grant in cycle G
     - the same queue can be granted again in cycle G + 3 at the earliest
   * - queue error on ``i_qerr_valid`` in cycle e
     - ERROR from cycle e + 1, and no grant of the queue from cycle e + 1

Verification
============

The testbench ``dv/qmgr/tb_qmgr.sv`` runs the queue manager together with the
completion unit, two thread models and a model of the record channel. Its
reference model follows the queue states, ring pointers and completion-ring
occupancy from the register writes and records. It checks every grant (parity,
request, ACTIVE state, non-empty ring, room, ``sq_index``, descriptor address,
owner tag) and every record (queue, ``sq_index`` in submission order, status,
address and phase), and it compares the state, pointers and ERROR register
every cycle. The model allows the state four cycles to follow a queue error.
Thread 1 keeps its request one cycle longer after a grant than thread 0. The
seed is 5 (``QMGR_SEED``). The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Checks
   * - ring wrap at sizes 2, 3 and 4096
     - every index fetched once and in order through several wraps, CQ tail
       and phase
   * - weighted round-robin shares
     - four saturated queues with weights 1, 2, 5 and 3. The grant order
       follows the round-robin rule exactly over 40 rounds (200 with
       ``LONG=1``), and each share is WEIGHT/11
   * - both threads requesting in one cycle
     - two grants in different cycles, each on its own parity
   * - doorbell and fetch in one cycle
     - doorbell-to-grant latency, the grant sees the old tail
   * - request withdrawn in the grant cycle
     - no grant and no reservation, the descriptor is fetched once later
   * - posting taken back in the decision cycle
     - an SQ_TAIL write back to the head drops the grant that follows
   * - disable with jobs in flight
     - DRAINING, no grant, both records written, then DISABLED and idle
   * - queue error
     - ERROR with code and index, no further grant, other queue goes on,
       recovery by disable and enable
   * - queue error while draining
     - DRAINING to ERROR, then DISABLED after a second ENABLE = 0
   * - full completion ring
     - a ring of four entries stops its queue after three jobs while another
       queue finishes, and resumes after acknowledgement
   * - both entries of a queue busy
     - a finished job waits behind a long one, and the free thread takes
       another queue's job
   * - random traffic on all queues
     - 3,000 steps (20,000 with ``LONG=1``) of postings, disables and
       re-enables on sixteen queues with random ring sizes and weights, job
       and queue errors and failed record writes, with every grant, record,
       state and pointer checked. The model accepts ERROR for a disable that
       a late queue error overtakes
   * - owner tag write only while idle, and beside an enable
     - ``o_q_idle`` low while ACTIVE, while DRAINING with a job in flight and
       until its record is written. A tag write while idle resets the SQ
       pointers, and a tag write in the cycle of an enable gives the new tag
       to the first grant
   * - owner tag, held decisions, failed record write, reset with both
       threads busy
     - tag carried in the grant, no grant while ``i_hold_decisions``, ERROR
       with WRITE_ERROR, outputs low from the first cycle of reset, all queues
       DISABLED after it, and an enable in the first cycle after it

The SymbiYosys job ``formal/qmgr/qmgr.sby`` checks the queue manager and the
completion unit together, with two queues, rings of 2 to 4 entries and weights
of 1 to 3. The threads, the register writes and the record channel are
unconstrained apart from the port rules (tail and head values below the ring
size, owner-tag writes only to idle queues, one record in flight, ring sizes
and weights changed only while both queues are idle). The harness keeps, for
each queue, the ring indices of its reserved jobs in order and the SQ index
the next grant must take. It proves the properties below.

* Every grant takes the expected SQ index of an ACTIVE queue, and the SQ head
  follows it.
* At most two reservations of a queue are held, ``i_q_inflight`` shows exactly
  whether any is or a queue error of the queue waits to be reported, every
  retirement ends one of them, and JOB_COUNT counts each retirement.
* Every record written carries the ``sq_index`` of its queue's oldest
  reservation.
* A DISABLED queue holds no job and no waiting queue error, so a ring reset
  never meets one.

The proof is unbounded, by k-induction of depth 4. It holds because of lemmas
in the harness that tie the shadow to the completion-buffer entries, the
threads' jobs, the record pipeline and the queue manager's decision registers,
and each lemma is proved with the properties. A cover task shows that both
queues reach two reservations, that records are written, dropped and failed,
that a queue drains with a job in flight, and that a DRAINING queue with no
reservation left still waits for its error report, within 22 cycles. The same
ordering rules are concurrent assertions in ``ipk_cmpl`` for simulation
(``a_retire_in_order``, ``a_every_reservation_once``, ``a_reset_idle``). Both
tasks run with ``make formal-qmgr`` in under a minute.
