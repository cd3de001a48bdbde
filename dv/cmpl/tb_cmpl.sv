// =============================================================================
// tb_cmpl.sv : completion unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_cmpl;
  import ipk_pkg::*;

  localparam int unsigned QUEUES = NUM_QUEUES;
  localparam int unsigned DEFAULT_SEED = 7;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned IRQ_LATENCY = 1;
  localparam logic [AXI_AW-1:0] CQ_REGION = 64'hA5C0_0000_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------
  logic                                                clk = 1'b0;
  logic                                                rst_n;

  logic                                                reserve_valid;
  queue_id_t                                           reserve_q;
  logic         [     QUEUES-1:0]                      ring_reset;
  logic         [     QUEUES-1:0]                      room;
  logic         [     QUEUES-1:0]                      next_entry;
  logic         [     QUEUES-1:0]                      inflight;
  logic                                                qerr_valid;
  queue_id_t                                           qerr_q;
  status_e                                             qerr_code;
  ring_idx_t                                           qerr_index;
  logic         [NUM_THREADS-1:0]                      done_valid;
  logic         [NUM_THREADS-1:0]                      done_ready;
  job_done_t    [NUM_THREADS-1:0]                      done = '0;
  logic                                                rec_valid;
  logic                                                rec_ready;
  dma_rec_cmd_t                                        rec;
  logic                                                rec_done;
  logic         [            1:0]                      rec_resp;
  logic         [     QUEUES-1:0][     AXI_AW-1:0]     cq_base;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0]     cq_size;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0]     irq_count;
  logic         [     QUEUES-1:0][           23:0]     irq_timer;
  logic                                                cq_head_wr;
  queue_id_t                                           cq_head_q;
  ring_idx_t                                           cq_head_val;
  ring_idx_t    [     QUEUES-1:0]                      cq_head;
  ring_idx_t    [     QUEUES-1:0]                      cq_tail;
  logic         [     QUEUES-1:0]                      cq_phase;
  cycles_t      [     QUEUES-1:0]                      job_count;
  cycles_t      [     QUEUES-1:0]                      err_count;
  cycles_t      [     QUEUES-1:0]                      drop_count;
  logic         [     QUEUES-1:0]                      irq;

  always #5 clk = ~clk;

  ipk_cmpl #(
      .QUEUES(QUEUES)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reserve_valid(reserve_valid),
      .i_reserve_q    (reserve_q),
      .i_ring_reset   (ring_reset),
      .o_room         (room),
      .o_next_entry   (next_entry),
      .o_q_inflight   (inflight),
      .o_qerr_valid   (qerr_valid),
      .o_qerr_q       (qerr_q),
      .o_qerr_code    (qerr_code),
      .o_qerr_index   (qerr_index),
      .i_done_valid   (done_valid),
      .o_done_ready   (done_ready),
      .i_done         (done),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .i_rec_done     (rec_done),
      .i_rec_resp     (rec_resp),
      .i_cq_base      (cq_base),
      .i_cq_size      (cq_size),
      .i_irq_count    (irq_count),
      .i_irq_timer    (irq_timer),
      .i_cq_head_wr   (cq_head_wr),
      .i_cq_head_q    (cq_head_q),
      .i_cq_head_val  (cq_head_val),
      .o_cq_head      (cq_head),
      .o_cq_tail      (cq_tail),
      .o_cq_phase     (cq_phase),
      .o_job_count    (job_count),
      .o_err_count    (err_count),
      .o_drop_count   (drop_count),
      .o_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned seed;
  int unsigned failures;
  int unsigned passed_cases;
  int unsigned failed_cases;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed_cases, failed_cases + 1);
      $fatal(1, "watchdog");
    end
  end

  // Failures are counted and the run goes on; the closing line decides.
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      failures++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int unsigned rnd(input int unsigned range);
    return (range <= 1) ? 0 : $urandom_range(range - 1, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Jobs are kept in a table; each queue lists its reserved jobs in
  // reservation order, which is the order its records must leave in.
  typedef struct {
    int          queue;
    bit          entry;
    ring_idx_t   sq_index;
    status_e     status;
    logic [15:0] bytes;
    cycles_t     exec_cycles;
    cycles_t     total_cycles;
    bit          handed;
  } job_t;

  typedef struct {
    int        queue;
    status_e   code;
    ring_idx_t index;
  } qerr_t;

  job_t        jobs          [$];
  int          pending       [QUEUES]  [$];
  int unsigned m_size        [QUEUES];
  int unsigned m_head        [QUEUES];
  int unsigned m_tail        [QUEUES];
  bit          m_phase       [QUEUES];
  bit          m_drop        [QUEUES];
  bit          m_ahead       [QUEUES];
  bit          m_alloc       [QUEUES];
  int unsigned m_sq          [QUEUES];
  int unsigned m_jobs        [QUEUES];
  int unsigned m_errs        [QUEUES];
  int unsigned m_drops       [QUEUES];
  bit          fail_next     [QUEUES];
  logic [1:0]  fail_resp     [QUEUES];
  qerr_t       expected_qerr [$];
  qerr_t       write_error;
  int unsigned early_acks;
  int unsigned record_cycle  [QUEUES]  [$];
  bit          timer_run     [QUEUES];
  int unsigned timer_value   [QUEUES];
  int unsigned timer_start   [QUEUES];
  logic [IRQ_LATENCY:0] irq_history[QUEUES];

  // A CQ_HEAD write one past an issued or failed record acknowledges it
  // (m_ahead), so nothing is unacknowledged until the head moves again.
  function automatic int unsigned unacked(input int q);
    if (m_ahead[q]) return 0;
    return (m_tail[q] + m_size[q] - m_head[q]) % m_size[q];
  endfunction

  function automatic bit error_pending(input int q);
    foreach (expected_qerr[i]) begin
      if (expected_qerr[i].queue == q) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The job of an acknowledged record adds nothing to the ring
  function automatic bit model_room(input int q);
    int unsigned waiting;
    waiting = pending[q].size() - ((m_ahead[q] && !m_drop[q]) ? 1 : 0);
    return (pending[q].size() < CBUF_PER_QUEUE) && (unacked(q) + waiting < m_size[q] - 1);
  endfunction

  task automatic model_ring_reset(input int q);
    m_head[q]  = 0;
    m_tail[q]  = 0;
    m_phase[q] = 1'b1;
    m_drop[q]  = 1'b0;
    m_ahead[q] = 1'b0;
    m_sq[q]    = 0;
    record_cycle[q].delete();
    timer_run[q]   = 1'b0;
    timer_value[q] = 0;
    irq_history[q][0] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Thread models
  // ---------------------------------------------------------------------------
  int          thread_job [NUM_THREADS];
  int unsigned thread_due [NUM_THREADS];

  task automatic load_done(input int t);
    job_t job;
    job                  = jobs[thread_job[t]];
    done[t].queue        = queue_id_t'(job.queue);
    done[t].cbuf_entry   = job.entry;
    done[t].sq_index     = job.sq_index;
    done[t].status       = job.status;
    done[t].result_bytes = job.bytes;
    done[t].exec_cycles  = job.exec_cycles;
    done[t].total_cycles = job.total_cycles;
  endtask

  always @(negedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_job[t] < 0) begin
        done_valid[t] <= 1'b0;
      end else if (rst_n && !done_valid[t] && (cycle >= thread_due[t])) begin
        load_done(t);
        done_valid[t] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record channel model
  // ---------------------------------------------------------------------------
  int          rec_ready_pct;
  int unsigned rec_latency_max;
  int          rec_latency_fixed;
  int unsigned rec_done_cycle;
  int unsigned rec_due;
  bit          rec_busy;
  logic [1:0]  rec_pending_resp;
  int          rec_queue;

  function automatic bit record_issued(input int q);
    return rec_busy && (rec_queue == q);
  endfunction

  always @(negedge clk) begin
    rec_ready <= rst_n && (rnd(100) < rec_ready_pct);
    rec_done  <= 1'b0;
    rec_resp  <= RESP_OKAY;
    if (rst_n && rec_busy && (cycle >= rec_due)) begin
      rec_done <= 1'b1;
      rec_resp <= rec_pending_resp;
    end
  end

  task automatic check_record(input int q);
    record_t r;
    job_t    job;
    r = record_t'(rec.data);
    check(pending[q].size() > 0, $sformatf("record for queue %0d without a reservation", q));
    if (pending[q].size() == 0) return;
    job = jobs[pending[q][0]];
    check(!m_drop[q], $sformatf("record for queue %0d after a failed record write", q));
    check(job.handed, $sformatf("record of queue %0d before its job was handed over", q));
    check(rec.addr == cq_base[q] + 64'(m_tail[q] * 16),
          $sformatf("queue %0d record address %h, expected tail %0d", q, rec.addr, m_tail[q]));
    check(r.sq_index == 16'(job.sq_index),
          $sformatf("queue %0d record sq_index %0d, expected %0d", q, r.sq_index, job.sq_index));
    check(r.status == job.status, $sformatf("queue %0d record status", q));
    check(r.result_bytes == job.bytes, $sformatf("queue %0d record result_bytes", q));
    check(r.exec_cycles == job.exec_cycles, $sformatf("queue %0d record exec_cycles", q));
    check(r.total_cycles == job.total_cycles, $sformatf("queue %0d record total_cycles", q));
    check(r.phase == m_phase[q],
          $sformatf("queue %0d record phase %0d, expected %0d", q, r.phase, m_phase[q]));
    check((r.reserved == '0) && (r.reserved1 == '0), "record reserved bits not zero");
  endtask

  task automatic retire_model(input int q, input bit dropped);
    job_t job;
    job = jobs[pending[q].pop_front()];
    m_jobs[q]++;
    if (job.status != ST_OK) m_errs[q]++;
    if (dropped) m_drops[q]++;
  endtask

  // ---------------------------------------------------------------------------
  // Sampling at the clock edge
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit landed_acked[QUEUES];
    if (rst_n) begin
      foreach (landed_acked[q]) landed_acked[q] = 1'b0;

      // Reservation
      if (reserve_valid) begin
        job_t job;
        int   q;
        q = int'(reserve_q);
        check(room[q], $sformatf("reservation of queue %0d without room", q));
        check(next_entry[q] == m_alloc[q], $sformatf("queue %0d next entry", q));
        job.queue        = q;
        job.entry        = next_entry[q];
        job.sq_index     = ring_idx_t'(m_sq[q]);
        job.status       = ST_OK;
        job.bytes        = 16'($urandom);
        job.exec_cycles  = $urandom;
        job.total_cycles = $urandom;
        job.handed       = 1'b0;
        m_sq[q]          = (m_sq[q] + 1) % 4096;
        m_alloc[q]       = ~m_alloc[q];
        jobs.push_back(job);
        pending[q].push_back(jobs.size() - 1);
      end

      // Hand-over
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (done_valid[t] && done_ready[t]) begin
          jobs[thread_job[t]].handed = 1'b1;
          if (status_is_queue_error(jobs[thread_job[t]].status)) begin
            expected_qerr.push_back('{jobs[thread_job[t]].queue, jobs[thread_job[t]].status,
                                      jobs[thread_job[t]].sq_index});
          end
          thread_job[t] = -1;
        end
      end

      // Record accepted
      if (rec_valid && rec_ready) begin
        int q;
        q = int'(rec.addr[23:20]);
        check(!rec_busy, "second record while one is in flight");
        check_record(q);
        rec_busy  = 1'b1;
        rec_queue = q;
        rec_due   = (rec_latency_fixed > 0) ? cycle + rec_latency_fixed
                                             : cycle + 1 + rnd(rec_latency_max);
        rec_pending_resp = fail_next[q] ? fail_resp[q] : RESP_OKAY;
        fail_next[q] = 1'b0;
      end

      // Record written or failed
      if (rec_done) begin
        int q;
        q = rec_queue;
        rec_busy = 1'b0;
        rec_done_cycle = cycle;
        if (rec_resp == RESP_OKAY) begin
          landed_acked[q] = m_ahead[q];
          if (!m_ahead[q]) record_cycle[q].push_back(cycle);
          m_ahead[q] = 1'b0;
          m_tail[q] = (m_tail[q] + 1) % m_size[q];
          if (m_tail[q] == 0) m_phase[q] = ~m_phase[q];
          retire_model(q, 1'b0);
        end else begin
          expected_qerr.push_back('{q, ST_WRITE_ERROR, ring_idx_t'(m_tail[q])});
          m_drop[q] = 1'b1;
          retire_model(q, 1'b0);
        end
      end

      // Dropped records show as a counter step
      for (int q = 0; q < QUEUES; q++) begin
        if (drop_count[q] != m_drops[q]) begin
          check(drop_count[q] == m_drops[q] + 1, $sformatf("queue %0d drop count jumped", q));
          check(m_drop[q], $sformatf("queue %0d dropped a record without a failed write", q));
          check(pending[q].size() > 0 && jobs[pending[q][0]].handed,
                $sformatf("queue %0d dropped a record before its hand-over", q));
          if (pending[q].size() > 0) retire_model(q, 1'b1);
        end
      end

      // Acknowledgement
      if (cq_head_wr) begin
        int unsigned q;
        q = int'(cq_head_q);
        m_ahead[q] = (record_issued(q) || m_drop[q])
                   && (int'(cq_head_val) == (m_tail[q] + 1) % m_size[q]);
        if (m_ahead[q]) begin
          early_acks++;
          record_cycle[q].delete();
        end else begin
          for (int unsigned k = 0; k < (cq_head_val + m_size[q] - m_head[q]) % m_size[q]; k++) begin
            if (record_cycle[q].size() > 0) void'(record_cycle[q].pop_front());
          end
        end
        m_head[q] = cq_head_val;
      end

      // Interrupt timer, one per queue
      for (int q = 0; q < QUEUES; q++) begin
        bit head_write;
        bit record_write;
        head_write   = cq_head_wr && (int'(cq_head_q) == q);
        record_write = rec_done && (rec_resp == RESP_OKAY) && (rec_queue == q);
        if (head_write) begin
          timer_run[q]   = unacked(q) != 0;
          timer_value[q] = 0;
          timer_start[q] = cycle;
        end else if (record_write && !timer_run[q] && !landed_acked[q]) begin
          timer_run[q]   = 1'b1;
          timer_value[q] = 0;
          timer_start[q] = cycle;
        end else if (timer_run[q]) begin
          timer_value[q]++;
        end
        irq_history[q] = {irq_history[q][IRQ_LATENCY-1:0], model_irq(q)};
      end

      // Queue errors
      if (qerr_valid) begin
        int found;
        found = -1;
        foreach (expected_qerr[i]) begin
          if (found < 0 && expected_qerr[i].queue == int'(qerr_q)
              && expected_qerr[i].code == qerr_code && expected_qerr[i].index == qerr_index) begin
            found = i;
          end
        end
        check(found >= 0, $sformatf("unexpected queue error q %0d code %0h index %0d", qerr_q,
                                    qerr_code, qerr_index));
        if (found >= 0) expected_qerr.delete(found);
        if (qerr_code == ST_WRITE_ERROR) write_error = '{int'(qerr_q), qerr_code, qerr_index};
      end
    end
  end

  // Room must match the model for every queue that is not dropping
  bit check_room;

  always @(negedge clk) begin
    if (rst_n && check_room) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (!m_drop[q]) begin
          check(room[q] == model_room(q), $sformatf("queue %0d room %0d, expected %0d", q,
                                                    room[q], model_room(q)));
          check(inflight[q] == ((pending[q].size() > 0) || error_pending(q)),
                $sformatf("queue %0d inflight", q));
        end

        // The queue manager may disable a queue once it shows nothing in
        // flight, and it takes a queue error ahead of that in the same cycle
        if (error_pending(q) && !(qerr_valid && (int'(qerr_q) == q))) begin
          check(inflight[q], $sformatf("queue %0d idle before its queue error was reported", q));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt monitor
  // ---------------------------------------------------------------------------
  // The line follows the model exactly IRQ_LATENCY cycles later

  function automatic bit model_irq(input int q);
    bit by_count;
    bit by_timer;
    by_count = (irq_count[q] != 0) && (unacked(q) >= irq_count[q]);
    by_timer = timer_run[q] && (irq_timer[q] != 0) && (timer_value[q] >= irq_timer[q]);
    return by_count || by_timer;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (irq_history[q][IRQ_LATENCY] && !irq[q]) begin
          check(1'b0, $sformatf("queue %0d interrupt missing", q));
        end
        if (!irq_history[q][IRQ_LATENCY] && irq[q]) begin
          check(1'b0, $sformatf("queue %0d interrupt without cause", q));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic reserve(input int q, input int t, input int unsigned delay, input status_e status);
    @(negedge clk);
    while (thread_job[t] >= 0 || done_valid[t]) @(negedge clk);
    check(room[q], $sformatf("queue %0d has no room for a directed job", q));
    reserve_valid = 1'b1;
    reserve_q     = queue_id_t'(q);
    @(posedge clk);
    #1;
    reserve_valid = 1'b0;
    jobs[jobs.size() - 1].status = status;
    thread_job[t] = jobs.size() - 1;
    thread_due[t] = cycle + delay;
  endtask

  task automatic ack(input int q, input int unsigned head);
    @(negedge clk);
    cq_head_wr  = 1'b1;
    cq_head_q   = queue_id_t'(q);
    cq_head_val = ring_idx_t'(head);
    @(posedge clk);
    #1;
    cq_head_wr = 1'b0;
  endtask

  task automatic ring_reset_queue(input int q);
    @(negedge clk);
    check(!inflight[q], $sformatf("ring reset of queue %0d with jobs in flight", q));
    ring_reset[q] = 1'b1;
    @(posedge clk);
    #1;
    ring_reset[q] = 1'b0;
    model_ring_reset(q);
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned start;
    bit          busy;
    start = cycle;
    do begin
      @(negedge clk);
      busy = rec_busy || rec_valid || (done_valid != '0);
      for (int t = 0; t < NUM_THREADS; t++) busy |= (thread_job[t] >= 0);
      for (int q = 0; q < QUEUES; q++) busy |= (pending[q].size() > 0) || inflight[q];
    end while (busy && (cycle - start < limit));
    check(!busy, "completion unit did not go idle");
    repeat (4) @(negedge clk);
  endtask

  task automatic check_counters();
    for (int q = 0; q < QUEUES; q++) begin
      check(job_count[q] == m_jobs[q], $sformatf("queue %0d JOB_COUNT %0d, expected %0d", q,
                                                 job_count[q], m_jobs[q]));
      check(err_count[q] == m_errs[q], $sformatf("queue %0d ERR_COUNT %0d, expected %0d", q,
                                                 err_count[q], m_errs[q]));
      check(drop_count[q] == m_drops[q], $sformatf("queue %0d DROP_COUNT %0d, expected %0d", q,
                                                   drop_count[q], m_drops[q]));
      check(cq_tail[q] == m_tail[q], $sformatf("queue %0d CQ tail %0d, expected %0d", q,
                                               cq_tail[q], m_tail[q]));
      check(cq_phase[q] == m_phase[q], $sformatf("queue %0d CQ phase", q));
      check(cq_head[q] == m_head[q], $sformatf("queue %0d CQ head", q));
    end
    check(expected_qerr.size() == 0,
          $sformatf("%0d queue errors were not reported", expected_qerr.size()));
    expected_qerr.delete();
  endtask

  // Size and ring reset change together, as at an enable of a disabled queue
  task automatic setup_queue(input int q, input int unsigned size);
    check_room   = 1'b0;
    cq_size[q]   = RING_SIZE_W'(size);
    m_size[q]    = size;
    irq_count[q] = '0;
    irq_timer[q] = '0;
    ring_reset_queue(q);
    check_room = 1'b1;
  endtask

  task automatic finish_case(input string name, input int unsigned failures_before);
    if (failures == failures_before) begin
      passed_cases++;
      $display("PASS %s", name);
    end else begin
      failed_cases++;
      $display("FAIL %s", name);
    end
  endtask

  // A reservation for first_queue (if not negative) comes in the first cycle
  // after the reset ends, and thread 0 finishes it.
  task automatic apply_reset(input int first_queue = -1);
    rst_n         = 1'b0;
    #1;
    check(!rec_valid && (done_ready == '0) && (irq == '0) && !qerr_valid,
          "outputs not low in the first cycle of reset");
    reserve_valid = 1'b0;
    reserve_q     = '0;
    ring_reset    = '0;
    for (int t = 0; t < NUM_THREADS; t++) thread_job[t] = -1;
    cq_head_wr    = 1'b0;
    cq_head_q     = '0;
    cq_head_val   = '0;
    repeat (3) @(posedge clk);
    check(!rec_valid && (done_ready == '0) && (irq == '0) && !qerr_valid,
          "outputs not low in reset");
    @(negedge clk);
    rst_n = 1'b1;
    rec_busy = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      pending[q].delete();
      model_ring_reset(q);
      irq_history[q] = '0;
      m_phase[q]   = 1'b0;
      m_alloc[q]   = 1'b0;
      m_jobs[q]    = 0;
      m_errs[q]    = 0;
      m_drops[q]   = 0;
      fail_next[q] = 1'b0;
    end
    expected_qerr.delete();
    if (first_queue >= 0) begin
      reserve_valid = 1'b1;
      reserve_q     = queue_id_t'(first_queue);
      @(posedge clk);
      #1;
      reserve_valid = 1'b0;
      thread_job[0] = jobs.size() - 1;
      thread_due[0] = cycle + 3;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_out_of_order();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(3, 16);
    reserve(3, 0, 80, ST_OK);
    reserve(3, 1, 5, ST_OK);
    repeat (40) @(negedge clk);
    check(inflight[3] && (m_tail[3] == 0), "later job's record overtook the earlier one");
    wait_idle(500);
    check(m_tail[3] == 2, "both records written");
    check_counters();
    finish_case("in-order records, out-of-order completion", start_failures);
  endtask

  task automatic case_failed_write();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(5, 16);
    setup_queue(6, 16);
    fail_next[5] = 1'b1;
    fail_resp[5] = RESP_SLVERR;
    reserve(5, 0, 30, ST_OK);
    reserve(5, 1, 10, ST_OPERAND_RANGE);
    repeat (5) @(negedge clk);
    reserve(6, 1, 60, ST_OK);
    wait_idle(1000);
    check(m_drops[5] == 1, "later record of the failed queue was not dropped");
    check(!inflight[5] && !inflight[6], "entries not freed");
    check(m_tail[6] == 1, "other queue did not go on");
    check_counters();

    // A second failure with DECERR, then recovery by ring reset
    ring_reset_queue(5);
    fail_next[5] = 1'b1;
    fail_resp[5] = RESP_DECERR;
    reserve(5, 0, 5, ST_OK);
    wait_idle(500);
    ring_reset_queue(5);
    reserve(5, 1, 5, ST_OK);
    wait_idle(500);
    check(m_tail[5] == 1, "queue did not recover after the ring reset");
    check_counters();
    finish_case("failed record write with a later record waiting", start_failures);
  endtask

  // A failed record write retires the last job of its queue in the cycle in
  // which both threads hand over queue errors of other queues, so its own
  // report waits two cycles behind theirs.
  task automatic case_error_behind_others();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(12, 16);
    setup_queue(13, 16);
    setup_queue(14, 16);
    rec_ready_pct   = 0;
    rec_latency_max = 1;
    fail_next[12]   = 1'b1;
    fail_resp[12]   = RESP_SLVERR;
    reserve(12, 0, 3, ST_OK);
    reserve(13, 1, 100000, ST_DMA_ERROR);
    reserve(14, 0, 100000, ST_KEY_ACCESS);
    rec_ready_pct = 100;
    do begin
      @(negedge clk);
      #1;
    end while (!(rec_valid && rec_ready));
    check(int'(rec.addr[23:20]) == 12, "record of queue 12 offered");
    thread_due[0] = cycle + 1;
    thread_due[1] = cycle + 1;
    @(negedge clk);
    #1;
    check(rec_done && (done_valid == 2'b11), "record failure and both hand-overs in one cycle");
    wait_idle(500);
    check(m_drops[12] == 0 && !inflight[12], "queue 12 idle after its report");
    check_counters();
    rec_ready_pct   = 70;
    rec_latency_max = 12;
    finish_case("failed record write reported behind two thread errors", start_failures);
  endtask

  task automatic case_queue_error_status();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(2, 8);
    reserve(2, 0, 10, ST_DMA_ERROR);
    reserve(2, 1, 12, ST_KEY_ACCESS);
    wait_idle(500);
    check(m_tail[2] == 2, "records of queue-error jobs are written");
    check_counters();
    finish_case("queue-error status raises a queue error", start_failures);
  endtask

  task automatic case_phase();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(7, 3);
    for (int i = 0; i < 8; i++) begin
      reserve(7, i % 2, 3 + rnd(10), ST_OK);
      wait_idle(300);
      ack(7, m_tail[7]);
    end
    check(m_phase[7] == 1'b1 && m_tail[7] == 2, "model phase after eight records");
    check_counters();
    finish_case("phase flips at each wrap", start_failures);
  endtask

  task automatic case_irq_count();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(8, 16);
    irq_count[8] = 3;
    for (int i = 0; i < 2; i++) begin
      reserve(8, i % 2, 5, ST_OK);
      wait_idle(300);
    end
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[8], "count interrupt below the threshold");
    reserve(8, 0, 5, ST_OK);
    wait (record_cycle[8].size() == 3);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(irq[8], "count interrupt at the threshold");
    check(irq == 16'h0100, "interrupt of another queue");
    ack(8, 1);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[8], "count interrupt after the acknowledgement");
    ack(8, 3);
    irq_count[8] = 0;
    check_counters();
    finish_case("interrupt by count", start_failures);
  endtask

  // The line must stay low until the model timer reaches its threshold and
  // rise within the latency after.
  task automatic watch_timer(input int q, input string what);
    int unsigned due;
    due = timer_start[q] + irq_timer[q];
    while (cycle <= due) begin
      check(!irq[q], $sformatf("timer interrupt early (%s)", what));
      @(negedge clk);
    end
    while (!irq[q] && (cycle <= due + IRQ_LATENCY + 1)) @(negedge clk);
    check(irq[q], $sformatf("timer interrupt missing (%s)", what));
  endtask

  // The record of the job on queue q lands at the next clock edge
  task automatic wait_record_edge(input int q);
    do @(negedge clk); while (!(rec_busy && (rec_queue == q) && (cycle >= rec_due)));
  endtask

  task automatic case_irq_timer();
    int unsigned start_failures;
    int unsigned ack_cycle;
    start_failures = failures;
    setup_queue(9, 16);
    irq_timer[9] = 60;
    reserve(9, 0, 5, ST_OK);
    wait (record_cycle[9].size() == 1);
    watch_timer(9, "one record");
    ack(9, m_tail[9]);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[9], "timer interrupt after the acknowledgement");
    finish_case("interrupt by timer", start_failures);

    // A partial acknowledgement restarts the timer, so the line drops and
    // rises again one threshold after the CQ_HEAD write.
    start_failures = failures;
    reserve(9, 0, 5, ST_OK);
    wait (record_cycle[9].size() == 1);
    repeat (20) @(negedge clk);
    reserve(9, 1, 5, ST_OK);
    wait (record_cycle[9].size() == 2);
    check(timer_start[9] < record_cycle[9][1], "second record restarted the timer");
    watch_timer(9, "two records");
    ack(9, (m_head[9] + 1) % m_size[9]);
    ack_cycle = cycle;
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[9], "timer interrupt stays after a partial acknowledgement");
    check(timer_run[9] && (timer_start[9] + 1 == ack_cycle), "timer restarted by CQ_HEAD");
    watch_timer(9, "second record after a partial acknowledgement");
    ack(9, m_tail[9]);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[9] && !timer_run[9], "timer stopped by the full acknowledgement");
    irq_timer[9] = 0;
    check_counters();
    finish_case("interrupt by timer after a partial acknowledgement", start_failures);
  endtask

  // CQ_HEAD writes that meet a record write of the same queue in one cycle
  task automatic case_irq_race();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(10, 8);
    irq_timer[10] = 50;

    // Full acknowledgement of the old record as the new one lands
    reserve(10, 0, 5, ST_OK);
    wait (record_cycle[10].size() == 1);
    watch_timer(10, "first record");
    reserve(10, 1, 20, ST_OK);
    wait_record_edge(10);
    cq_head_wr  = 1'b1;
    cq_head_q   = queue_id_t'(10);
    cq_head_val = ring_idx_t'(m_tail[10]);
    @(posedge clk);
    #1;
    cq_head_wr = 1'b0;
    check(unacked(10) == 1, "raced record counts as unacknowledged");
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[10], "timer restarted by the raced acknowledgement");
    watch_timer(10, "record raced by an acknowledgement");

    // A CQ_HEAD write that acknowledges nothing, with nothing waiting
    ack(10, m_tail[10]);
    reserve(10, 0, 10, ST_OK);
    wait_record_edge(10);
    cq_head_wr  = 1'b1;
    cq_head_q   = queue_id_t'(10);
    cq_head_val = ring_idx_t'(m_head[10]);
    @(posedge clk);
    #1;
    cq_head_wr = 1'b0;
    check(timer_run[10] && (unacked(10) == 1), "timer started by a record beside an empty write");
    watch_timer(10, "record beside an empty acknowledgement");

    // Count threshold reached by the raced record
    irq_count[10] = 2;
    reserve(10, 1, 10, ST_OK);
    wait_record_edge(10);
    cq_head_wr  = 1'b1;
    cq_head_q   = queue_id_t'(10);
    cq_head_val = ring_idx_t'(m_head[10]);
    @(posedge clk);
    #1;
    cq_head_wr = 1'b0;
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(irq[10] && (unacked(10) == 2), "count interrupt from the raced record");
    ack(10, m_tail[10]);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[10], "interrupt after the final acknowledgement");
    irq_count[10] = 0;
    irq_timer[10] = 0;
    check_counters();
    finish_case("acknowledgement racing a new record", start_failures);
  endtask

  // ---------------------------------------------------------------------------
  // Acknowledgement ahead of the write response
  // ---------------------------------------------------------------------------
  task automatic channel_fixed(input int unsigned latency);
    rec_ready_pct     = 100;
    rec_latency_fixed = latency;
  endtask

  task automatic channel_random();
    rec_ready_pct     = 70;
    rec_latency_fixed = 0;
  endtask

  // CQ_HEAD one past the next record of queue q, written offset cycles after
  // the edge at which the record channel takes that record
  task automatic ack_after_accept(input int q, input int unsigned offset,
                                  output int unsigned accept_cycle);
    do begin
      @(negedge clk);
      #1;
    end while (!(rec_valid && rec_ready && (int'(rec.addr[23:20]) == q)));
    accept_cycle = cycle;
    repeat (offset) @(negedge clk);
    cq_head_wr  = 1'b1;
    cq_head_q   = queue_id_t'(q);
    cq_head_val = ring_idx_t'((m_tail[q] + 1) % m_size[q]);
    @(posedge clk);
    #1;
    cq_head_wr = 1'b0;
  endtask

  // The line must stay low until the record's response and for a number of
  // cycles after it
  task automatic hold_low(input int q, input int unsigned after, input string what);
    int unsigned high;
    int unsigned total;
    high  = 0;
    total = 0;
    while (record_issued(q)) begin
      @(negedge clk);
      high += irq[q];
      total++;
    end
    repeat (after) begin
      @(negedge clk);
      high += irq[q];
      total++;
    end
    check(high == 0, $sformatf("queue %0d interrupt high in %0d of %0d cycles (%s)", q, high,
                               total, what));
  endtask

  task automatic case_early_ack_timer();
    int unsigned start_failures;
    int unsigned accepted;
    start_failures = failures;
    setup_queue(11, 8);
    channel_fixed(70);
    irq_timer[11] = 150;
    reserve(11, 0, 5, ST_OK);
    ack_after_accept(11, 1, accepted);
    check(cq_head[11] == 1, "CQ head one past the record");
    hold_low(11, 450, "timer threshold 150");
    check(rec_done_cycle == accepted + 70, "record response 70 cycles after acceptance");
    check((m_head[11] == 1) && (m_tail[11] == 1) && m_phase[11], "model pointers and phase");
    check_counters();
    finish_case("acknowledgement before the write response, timer threshold 150", start_failures);

    start_failures = failures;
    irq_timer[11] = 0;
    irq_count[11] = 1;
    reserve(11, 1, 5, ST_OK);
    ack_after_accept(11, 1, accepted);
    check(cq_head[11] == 2, "CQ head one past the second record");
    hold_low(11, 450, "count threshold 1");
    check((m_head[11] == 2) && (m_tail[11] == 2) && m_phase[11], "model pointers and phase");
    irq_count[11] = 0;
    check_counters();
    channel_random();
    finish_case("acknowledgement before the write response, count threshold 1", start_failures);
  endtask

  // Every offset from the record's acceptance (0) to its response (8). Odd
  // offsets acknowledge an older record as well, whose interrupt is already
  // high, and the ring wraps on the way.
  task automatic case_early_ack_sweep();
    int unsigned start_failures;
    int unsigned accepted;
    start_failures = failures;
    setup_queue(13, 8);
    channel_fixed(8);
    irq_count[13] = 1;
    irq_timer[13] = 3;
    for (int unsigned offset = 0; offset <= 8; offset++) begin
      if (offset % 2 == 1) begin
        reserve(13, 1, 3, ST_OK);
        wait_idle(300);
        check(irq[13], "older record raises the interrupt");
      end
      reserve(13, 0, 3, ST_OK);
      ack_after_accept(13, offset, accepted);
      repeat (IRQ_LATENCY + 1) @(negedge clk);
      hold_low(13, 20, $sformatf("acknowledgement %0d cycles after acceptance", offset));
      check((cq_head[13] == m_head[13]) && (cq_tail[13] == m_tail[13])
            && (m_head[13] == m_tail[13]), $sformatf("pointers after offset %0d", offset));
    end
    check(m_tail[13] == 5 && !m_phase[13], "model pointers after the sweep");
    irq_count[13] = 0;
    irq_timer[13] = 0;
    check_counters();
    channel_random();
    finish_case("acknowledgement before the write response at every offset", start_failures);
  endtask

  // The failed record is the last of the ring, so its acknowledgement wraps
  // to 0. The ring is then resized while the queue drops, as software may do
  // while the queue is disabled, before the ring reset of the next enable.
  task automatic case_early_ack_failed();
    int unsigned start_failures;
    int unsigned accepted;
    start_failures = failures;
    setup_queue(14, 8);
    channel_fixed(30);
    for (int i = 0; i < 7; i++) begin
      reserve(14, i % 2, 3, ST_OK);
      wait_idle(300);
      ack(14, m_tail[14]);
    end
    irq_count[14] = 1;
    irq_timer[14] = 20;
    fail_next[14] = 1'b1;
    fail_resp[14] = RESP_SLVERR;
    write_error   = '{-1, ST_OK, '0};
    reserve(14, 0, 3, ST_OK);
    reserve(14, 1, 10, ST_OK);
    ack_after_accept(14, 1, accepted);
    check(cq_head[14] == 0, "CQ head one past the last record of the ring");
    hold_low(14, 100, "failed record acknowledged before its response");
    wait_idle(500);
    check(!irq[14], "interrupt after the failed record");
    check(m_drop[14] && (m_drops[14] == 1), "later record dropped");
    check((write_error.queue == 14) && (write_error.index == 7),
          "WRITE_ERROR with the failed index");
    check(cq_tail[14] == 7, "CQ tail stays at the failed record");
    check_counters();

    cq_size[14] = 16;
    m_size[14]  = 16;
    repeat (8) @(negedge clk);
    check(!irq[14], "interrupt after the ring was resized");
    ring_reset_queue(14);
    reserve(14, 0, 3, ST_OK);
    wait_idle(300);
    check(irq[14] && (m_tail[14] == 1), "record after the ring reset counts");
    ack(14, 1);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[14], "interrupt after the final acknowledgement");
    irq_count[14] = 0;
    irq_timer[14] = 0;
    check_counters();
    channel_random();
    finish_case("acknowledgement before a failed write response, then ring reset", start_failures);
  endtask

  // On a ring of two the acknowledged record leaves room for the next job
  // while its response is still outstanding.
  task automatic case_early_ack_two_entries();
    int unsigned start_failures;
    int unsigned accepted;
    start_failures = failures;
    setup_queue(15, 2);
    channel_fixed(40);
    irq_count[15] = 1;
    reserve(15, 0, 3, ST_OK);
    @(negedge clk);
    check(!room[15], "no room with one job on a ring of two");
    ack_after_accept(15, 1, accepted);
    @(negedge clk);
    check(room[15] && record_issued(15), "room after the acknowledgement, response outstanding");
    reserve(15, 1, 5, ST_OK);
    check(record_issued(15), "second job reserved before the first record's response");
    hold_low(15, 0, "first record acknowledged before its response");
    check(!room[15], "no room with the second job reserved");
    wait_idle(500);
    check((m_tail[15] == 0) && !m_phase[15] && (unacked(15) == 1), "both records written");
    check(irq[15], "count interrupt from the second record");
    ack(15, 0);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[15], "interrupt after the final acknowledgement");
    irq_count[15] = 0;
    check_counters();
    channel_random();
    finish_case("acknowledgement before the write response on a ring of two", start_failures);
  endtask

  // CQ_HEAD one past the record in the cycle its response is taken, with
  // OKAY behind an older record and then with SLVERR
  task automatic case_early_ack_at_response();
    int unsigned start_failures;
    int unsigned accepted;
    start_failures = failures;
    setup_queue(1, 8);
    channel_fixed(20);
    irq_count[1] = 2;
    irq_timer[1] = 10;
    reserve(1, 0, 3, ST_OK);
    wait_idle(300);
    reserve(1, 1, 3, ST_OK);
    ack_after_accept(1, 20, accepted);
    check(rec_done_cycle == accepted + 20, "acknowledgement in the cycle of the response");
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    hold_low(1, 100, "acknowledgement with the OKAY response");
    check((cq_head[1] == 2) && (cq_tail[1] == 2), "pointers after the OKAY response");

    fail_next[1] = 1'b1;
    fail_resp[1] = RESP_SLVERR;
    write_error  = '{-1, ST_OK, '0};
    reserve(1, 0, 3, ST_OK);
    ack_after_accept(1, 20, accepted);
    check(rec_done_cycle == accepted + 20, "acknowledgement in the cycle of the failed response");
    hold_low(1, 100, "acknowledgement with the SLVERR response");
    check((cq_head[1] == 3) && (cq_tail[1] == 2), "pointers after the SLVERR response");
    check((write_error.queue == 1) && (write_error.index == 2),
          "WRITE_ERROR with the failed index");
    wait_idle(300);
    check_counters();
    ring_reset_queue(1);
    repeat (IRQ_LATENCY + 1) @(negedge clk);
    check(!irq[1], "interrupt after the ring reset");
    irq_count[1] = 0;
    irq_timer[1] = 0;
    channel_random();
    finish_case("acknowledgement in the cycle of the write response", start_failures);
  endtask

  task automatic case_random(input int unsigned job_total, input bit with_irq = 1'b0);
    int unsigned start_failures;
    int unsigned issued;
    int unsigned sizes[7] = '{2, 3, 4, 5, 8, 16, 4096};
    logic [QUEUES-1:0] irq_seen;
    start_failures = failures;
    for (int q = 0; q < QUEUES; q++) setup_queue(q, sizes[rnd(7)]);
    irq_seen   = '0;
    early_acks = 0;
    if (with_irq) begin
      for (int q = 0; q < QUEUES; q++) begin
        irq_count[q] = RING_SIZE_W'((rnd(3) == 0) ? 0 : 1 + rnd(m_size[q] > 4 ? 4 : m_size[q] - 1));
        irq_timer[q] = 24'((rnd(4) == 0) ? 0 : 1 + rnd(120));
      end
    end
    issued = 0;
    while (issued < job_total) begin
      int thread;
      int unsigned roll;
      @(negedge clk);
      #1;
      thread = -1;

      // Host acknowledges some records now and then
      if (rnd(8) == 0) begin
        int q;
        q = rnd(QUEUES);
        if (unacked(q) > 0) begin
          cq_head_wr  = 1'b1;
          cq_head_q   = queue_id_t'(q);
          cq_head_val = ring_idx_t'((m_head[q] + 1 + rnd(unacked(q))) % m_size[q]);
        end
      end

      // Host reads a record before its response arrives, or skips a failed
      // one. The record may also be taken by the channel at the coming edge.
      if (!cq_head_wr && (rnd(with_irq ? 40 : 16) == 0)) begin
        int q;
        bit taking;
        taking = rec_valid && rec_ready;
        q = taking ? int'(rec.addr[23:20]) : rec_busy ? rec_queue : rnd(QUEUES);
        if (taking || record_issued(q) || m_drop[q]) begin
          cq_head_wr  = 1'b1;
          cq_head_q   = queue_id_t'(q);
          cq_head_val = ring_idx_t'((m_tail[q] + 1) % m_size[q]);
        end
      end

      // Recover queues whose record write failed
      for (int q = 0; q < QUEUES; q++) begin
        if (m_drop[q] && pending[q].size() == 0 && !inflight[q]) ring_reset[q] = 1'b1;
      end

      // New job on a free thread
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thread < 0 && thread_job[t] < 0 && !done_valid[t] && rnd(3) == 0) begin
          int q;
          q = rnd(QUEUES);
          if (!m_drop[q] && !ring_reset[q] && model_room(q)) begin
            reserve_valid = 1'b1;
            reserve_q     = queue_id_t'(q);
            thread        = t;
          end
        end
      end

      @(posedge clk);
      #1;
      cq_head_wr = 1'b0;
      irq_seen |= irq;
      for (int q = 0; q < QUEUES; q++) begin
        if (ring_reset[q]) begin
          ring_reset[q] = 1'b0;
          model_ring_reset(q);
        end
      end
      if (thread >= 0) begin
        int q;
        q             = int'(reserve_q);
        reserve_valid = 1'b0;
        roll          = rnd(100);
        jobs[jobs.size()-1].status = (roll < 8) ? ST_OPERAND_RANGE
                                   : (roll < 12) ? ST_DMA_ERROR : ST_OK;
        if (rnd(40) == 0) begin
          fail_next[q] = 1'b1;
          fail_resp[q] = rnd(2) ? RESP_SLVERR : RESP_DECERR;
        end
        thread_job[thread] = jobs.size() - 1;
        thread_due[thread] = cycle + 1 + rnd(30);
        issued++;
      end
    end
    wait_idle(5000);
    check_counters();
    check(early_acks > 0, "no acknowledgement before a write response");
    $display("acknowledgements before the write response: %0d", early_acks);
    if (with_irq) begin
      for (int q = 0; q < QUEUES; q++) begin
        if ((irq_count[q] != 0) || (irq_timer[q] != 0)) begin
          check(irq_seen[q], $sformatf("queue %0d never raised its interrupt", q));
        end
        ack(q, m_tail[q]);
        irq_count[q] = '0;
        irq_timer[q] = '0;
      end
      finish_case($sformatf("interrupts of all queues under random traffic, %0d jobs", job_total),
                  start_failures);
    end else begin
      finish_case($sformatf("random traffic, %0d jobs", job_total), start_failures);
    end
  endtask

  task automatic case_reset_in_traffic();
    int unsigned start_failures;
    start_failures = failures;
    setup_queue(4, 8);
    irq_count[4] = 1;
    irq_timer[4] = 5;
    reserve(4, 0, 3, ST_OK);
    wait_idle(300);
    reserve(4, 0, 200, ST_OK);
    reserve(4, 1, 3, ST_OK);
    repeat (20) @(negedge clk);
    check(irq[4], "interrupt high before the reset");
    apply_reset(4);
    check(job_count[4] == 0, "counters after reset");
    wait_idle(300);
    check(m_tail[4] == 1, "reservation in the first cycle after reset completed");
    check(irq[4], "interrupt raised again after the reset");
    irq_count[4] = 0;
    irq_timer[4] = 0;
    check_counters();
    finish_case("reset with both threads holding jobs, reservation in the first cycle after",
                start_failures);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned long_run;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    if (!$value$plusargs("long=%d", long_run)) long_run = 0;
    void'($urandom(seed));
    $display("tb_cmpl seed %0d", seed);

    cycle           = 0;
    failures        = 0;
    passed_cases    = 0;
    failed_cases    = 0;
    check_room      = 1'b0;
    rec_ready_pct   = 70;
    rec_latency_max = 12;
    rec_latency_fixed = 0;
    for (int q = 0; q < QUEUES; q++) begin
      cq_base[q]   = CQ_REGION | (64'(q) << 20);
      cq_size[q]   = 16;
      m_size[q]    = 16;
      irq_count[q] = '0;
      irq_timer[q] = '0;
    end
    apply_reset();
    check_room = 1'b1;

    case_out_of_order();
    case_failed_write();
    case_queue_error_status();
    case_error_behind_others();
    case_phase();
    case_irq_count();
    case_irq_timer();
    case_irq_race();
    case_early_ack_timer();
    case_early_ack_sweep();
    case_early_ack_failed();
    case_early_ack_two_entries();
    case_early_ack_at_response();
    case_random(long_run ? 20000 : 3000);
    case_random(2000, 1'b1);
    rec_ready_pct   = 100;
    rec_latency_max = 1;
    case_random(1000);
    case_reset_in_traffic();

    $display("%0d passed, %0d failed", passed_cases, failed_cases);
    if (failed_cases != 0) $fatal(1, "tb_cmpl failed");
    $finish;
  end

endmodule
