===============
Completion Unit
===============

.. sectnum::

Design
======

The completion unit (``ipk_cmpl``) holds the completion buffer, the completion
ring pointers of every queue, the job counters and the interrupt logic. It
writes the 16-byte records through the record channel of the DMA, one record
at a time.

Each queue owns two completion-buffer entries, used as a two-entry ring. An
allocation bit names the entry the next reservation gets
(``o_next_entry[q]``) and a retire bit names the oldest entry. A reservation
from the queue manager marks the entry busy and toggles the allocation bit. A
thread's hand-over marks the entry done and stores the record fields
(``sq_index``, status, result bytes and both cycle counts). Entries retire in
the order they were reserved, so records leave in submission order while the
threads may finish in any order.

Each queue has the CQ head written by software, the CQ tail where the next
record is written, and a reservation pointer. The reservation pointer holds the
ring index one past the last reserved record, wrapped at CQ_SIZE, and advances
with every reservation, so the distance from the CQ head to it counts the
records unacknowledged plus the jobs holding an entry, plus one. The queue has
room (``o_room[q]``) when its next entry is free and the reservation pointer
differs from the CQ head. That is the condition unacknowledged + reserved <
CQ_SIZE - 1 of the specification, computed from flops with one compare.
``o_room`` follows a reservation or a CQ_HEAD write in the next cycle. A ring
reset sets the reservation pointer to 1.

Records
=======

A record is built and written by a four-state pipeline.

=========  ===================================================================
State      Work
=========  ===================================================================
IDLE       picks the next queue whose oldest entry is done, in round-robin
           order after the last queue served
BUILD      forms the address CQ base + 16·CQ tail and the record with the
           queue's phase, or retires the entry at once if the queue is
           dropping
SEND       holds ``o_rec_valid`` until ``i_rec_ready``
WAIT       waits for ``i_rec_done`` and retires the entry
=========  ===================================================================

On ``i_rec_done`` with OKAY or EXOKAY the CQ tail advances, and the phase is
inverted when the tail wraps to 0. On SLVERR or DECERR the record is retired,
the CQ tail stays at the failed record's index, and the queue starts dropping.
A dropping queue retires every later entry in BUILD as soon as it is done,
without a bus write, and counts it in DROP_COUNT. Dropping ends with the next
``i_ring_reset[q]`` from the queue manager (enable or owner-tag write).
Records of other queues are not held up.

The counters are listed below. Each counts once per entry at its retirement
and wraps at 2^32.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Counts
   * - JOB_COUNT
     - every retired entry: record written, record failed, or dropped
   * - ERR_COUNT
     - retired entries whose status is not OK
   * - DROP_COUNT
     - entries dropped after a failed record write

Queue errors
============

A queue error is reported to the queue manager on ``o_qerr_valid`` with queue,
code and index. A hand-over whose status is a queue error (0x10 and above)
reports that status and the job's ``sq_index``, and its record is still
written. A failed record write reports WRITE_ERROR (0x13) and the ring index of
the failed record. Each thread and the record pipeline have one slot for a
pending report, and the slots are sent in the order thread 0, thread 1, record
pipeline, one per cycle. ``o_done_ready[t]`` is low while thread t's slot is
full, and the pipeline takes no new record while its own slot is full. A
report therefore reaches the queue manager at most three cycles after its
event.

``o_q_inflight[q]`` stays high while a report of queue q waits in a slot, not
only while an entry of q is busy. A failed record write frees the last entry
of a DRAINING queue in the cycle its report is loaded, and when both thread
slots are full at that moment the report waits two cycles. Without this term
the queue manager would move the queue to DISABLED first and drop the report,
or deliver it to the queue after a new enable.

Interrupts
==========

``o_irq[q]`` is the OR of a count condition and a timer condition. The count
condition is unacknowledged records >= IRQ_COUNT with IRQ_COUNT not 0. Each
queue has one timer of 24 bits with a run flag (``timer_run_r``). A record
written while none is unacknowledged starts it at 0. A CQ_HEAD write restarts
it at 0 when records stay unacknowledged and stops it when none do, and a
record written in the same cycle counts against the new head. The timer
saturates at 2^24 - 1, and its condition is timer >= IRQ_TIMER with the timer
running and IRQ_TIMER not 0. Both conditions are registered, so the line
follows them one cycle later. The latencies are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - From
     - To
   * - ``i_rec_done`` in cycle c making the count reach IRQ_COUNT
     - ``o_irq[q]`` high from cycle c + 2
   * - ``i_rec_done`` in cycle c with no record unacknowledged, or
       ``i_cq_head_wr`` in cycle c leaving records unacknowledged
     - ``o_irq[q]`` high from cycle c + IRQ_TIMER + 2, unless a later CQ_HEAD
       write restarts or stops the timer
   * - ``i_cq_head_wr`` in cycle h that clears both conditions
     - ``o_irq[q]`` low from cycle h + 2

A driver that polls the phase can see a record in host memory and write
CQ_HEAD one past it before the record's write response reaches the unit. Such
a head would read as CQ_SIZE - 1 records unacknowledged, so a CQ_HEAD write
whose value is one past the CQ tail while the queue's record is in SEND or
WAIT, or while the queue is dropping, sets an ahead flag (``ahead_r[q]``)
instead. The flag makes the count zero and keeps the timer stopped when the
record lands. It clears with the record's write or a ring reset, and every
later CQ_HEAD write sets or clears it anew. The room rule leaves at most
CQ_SIZE - 2 records unacknowledged while a record is issued or after it has
failed, so a head one past the tail cannot mean a full ring then.
The room compare is unchanged, so the job of the acknowledged record no longer
holds room, and a ring of two can take the next reservation while that
record's response is outstanding.

The run flag is set exactly when the CQ tail differs from the CQ head and the
ahead flag is clear, which an assertion checks in every cycle. The check does
not use CQ_SIZE, because software can change it while the queue is disabled
with records unacknowledged. The count condition is taken from the ring
pointers directly rather than from a registered count, so that both conditions
have the same latency and the line does not drop for a cycle when a CQ_HEAD
write restarts the timer while the count condition holds.

Ports
=====

The ports are listed below. ``Q`` is the parameter ``QUEUES``. Per-queue and
per-thread ports are packed arrays indexed by queue or thread.

.. list-table::
   :header-rows: 1
   :widths: 26 6 24 44

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_reserve_valid``, ``i_reserve_q``
     - in
     - logic, queue_id_t
     - reservation pulse from a grant
   * - ``i_ring_reset``
     - in
     - [Q] logic
     - CQ head, tail and reservation tail to 0, phase to 1, dropping ends
   * - ``o_room``
     - out
     - [Q] logic
     - a reservation can be taken
   * - ``o_next_entry``
     - out
     - [Q] logic
     - entry the next reservation gets
   * - ``o_q_inflight``
     - out
     - [Q] logic
     - an entry of the queue is busy or its queue error waits in a slot
   * - ``o_qerr_valid``, ``o_qerr_q``, ``o_qerr_code``, ``o_qerr_index``
     - out
     - logic, queue_id_t, status_e, ring_idx_t
     - queue error report
   * - ``i_done_valid``, ``o_done_ready``, ``i_done``
     - in, out, in
     - [2] logic, [2] logic, [2] job_done_t
     - hand-over from each thread
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - out, in, out
     - logic, logic, dma_rec_cmd_t
     - record write request
   * - ``i_rec_done``, ``i_rec_resp``
     - in
     - logic, [2]
     - record write response
   * - ``i_cq_base``, ``i_cq_size``
     - in
     - [Q][64], [Q][13]
     - completion ring base and entries
   * - ``i_irq_count``, ``i_irq_timer``
     - in
     - [Q][13], [Q][24]
     - interrupt thresholds
   * - ``i_cq_head_wr``, ``i_cq_head_q``, ``i_cq_head_val``
     - in
     - logic, queue_id_t, ring_idx_t
     - CQ_HEAD doorbell pulse, value below CQ_SIZE
   * - ``o_cq_head``, ``o_cq_tail``, ``o_cq_phase``
     - out
     - [Q] ring_idx_t, [Q] ring_idx_t, [Q] logic
     - completion ring pointers and phase
   * - ``o_job_count``, ``o_err_count``, ``o_drop_count``
     - out
     - [Q] cycles_t
     - counters
   * - ``o_irq``
     - out
     - [Q] logic
     - interrupt level

Verification
============

The testbench ``dv/cmpl/tb_cmpl.sv`` drives the unit directly with a
reservation driver, two thread models and a record channel model with random
ready and latency. Its reference model keeps every queue's reserved jobs in
order and checks each record's address, ``sq_index``, status, result bytes,
cycle counts, phase and reserved bits, ``o_room`` and ``o_q_inflight`` in every
cycle, every queue error report, that a queue never shows nothing in flight
before its error has been reported, and the counters, pointers and phase at
the end of each case. It also runs the interrupt timer of every queue by the
rule of the specification and compares each ``o_irq`` bit with it, one cycle
later, in every cycle of every case. A CQ_HEAD write one past a record that the
channel has taken and not yet answered, or one past a failed record, makes the
model count that record as acknowledged, for the count, the timer and the
room. The seed is 7 (``CMPL_SEED``). The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Checks
   * - in-order records, out-of-order completion
     - the second job of a queue finishes first on thread 1, and its record
       waits for the first
   * - failed record write with a later record waiting
     - SLVERR on the first record, the second dropped and counted, entries
       freed, another queue goes on. Then DECERR, and recovery by ring reset
   * - failed record write reported behind two thread errors
     - the last record of a queue fails in the cycle both threads hand over
       queue errors of two other queues, and ``o_q_inflight`` of the first
       stays high until its WRITE_ERROR is reported two cycles later
   * - queue-error status
     - DMA_ERROR and KEY_ACCESS hand-overs report queue errors, and their
       records are written
   * - phase
     - eight records on a ring of three entries
   * - interrupt by count
     - below, at and after acknowledgement of a threshold of three
   * - interrupt by timer
     - one record, threshold 60, then acknowledgement
   * - interrupt by timer after a partial acknowledgement
     - the second record does not restart the timer, the partial
       acknowledgement does, and the line drops and rises one threshold after
       it. The full acknowledgement stops the timer
   * - acknowledgement racing a new record
     - a CQ_HEAD write in the cycle a record lands, acknowledging the older
       records, acknowledging nothing, and with a count threshold of two
   * - acknowledgement before the write response, timer threshold 150
     - ring of eight, response 70 cycles after the channel takes the record,
       and CQ_HEAD one past the record in the next cycle. The line stays low
       until 450 cycles after the response, and head and tail end at 1
   * - acknowledgement before the write response, count threshold 1
     - the same sequence with a count threshold of 1 and no timer
   * - acknowledgement before the write response at every offset
     - response 8 cycles after the channel takes the record, and CQ_HEAD one
       past it at each offset from 0 to 8. Odd offsets also acknowledge an
       older record whose line is high. Count threshold 1, timer threshold
       3, and the ring of eight wraps
   * - acknowledgement before a failed write response, then ring reset
     - the last record of a ring of eight is acknowledged and then fails with
       SLVERR. The line stays low, WRITE_ERROR carries index 7 and the later
       record is dropped. The ring is resized to 16 before the ring reset,
       and the next record counts again
   * - acknowledgement before the write response on a ring of two
     - the acknowledgement gives room for the next job while the first
       response is outstanding, and only the second record counts once both
       are written
   * - acknowledgement in the cycle of the write response
     - CQ_HEAD one past the record in the cycle of an OKAY response behind an
       older record, and in the cycle of a SLVERR response
   * - interrupts of all queues under random traffic
     - 2,000 jobs on all sixteen queues with random count and timer
       thresholds, random partial acknowledgements, and in one cycle of 40
       an acknowledgement one past the record in flight or a failed record.
       Every queue with a threshold raises its line at least once
   * - random traffic
     - 3,000 jobs (20,000 with ``LONG=1``) over ring sizes 2 to 4096 with job
       and queue errors, failed record writes and recovery, and in one cycle
       of 16 an acknowledgement one past the record in flight or a failed
       record, then 1,000 jobs with an always-ready channel
   * - reset with both threads holding jobs
     - an interrupt is high when the reset starts, outputs are low from the
       first cycle of reset, every entry is free after it, and a reservation
       in the first cycle after it completes and raises the interrupt again
