// =============================================================================
// tb_qmgr.sv : queue manager and completion unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_qmgr;
  import ipk_pkg::*;

  localparam int unsigned QUEUES = NUM_QUEUES;
  localparam int unsigned DEFAULT_SEED = 5;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;
  localparam int unsigned QERR_WINDOW = 4;
  localparam int unsigned FETCH_LATENCY = 3;
  localparam logic [AXI_AW-1:0] SQ_REGION = 64'h5100_0000_0000_0000;
  localparam logic [AXI_AW-1:0] CQ_REGION = 64'hC700_0000_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------
  logic                                              clk = 1'b0;
  logic                                              rst_n;
  logic                                              hold_decisions;

  logic         [NUM_THREADS-1:0]                    job_req;
  logic         [NUM_THREADS-1:0]                    grant_valid;
  job_grant_t   [NUM_THREADS-1:0]                    grant;

  logic         [     QUEUES-1:0][     AXI_AW-1:0]   sq_base;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0]   sq_size;
  logic         [     QUEUES-1:0][            7:0]   weight;
  owner_tag_t   [     QUEUES-1:0]                    owner_tag;
  logic         [     QUEUES-1:0][     AXI_AW-1:0]   cq_base;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0]   cq_size;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0]   irq_count;
  logic         [     QUEUES-1:0][           23:0]   irq_timer;

  logic                                              enable_wr;
  queue_id_t                                         enable_q;
  logic                                              enable_val;
  logic                                              sq_tail_wr;
  queue_id_t                                         sq_tail_q;
  ring_idx_t                                         sq_tail_val;
  logic                                              tag_wr;
  queue_id_t                                         tag_q;
  logic                                              cq_head_wr;
  queue_id_t                                         cq_head_q;
  ring_idx_t                                         cq_head_val;

  queue_state_e [     QUEUES-1:0]                    q_state;
  ring_idx_t    [     QUEUES-1:0]                    sq_head;
  ring_idx_t    [     QUEUES-1:0]                    sq_tail;
  status_e      [     QUEUES-1:0]                    q_err_code;
  ring_idx_t    [     QUEUES-1:0]                    q_err_index;
  logic         [     QUEUES-1:0]                    q_err_valid;
  logic         [     QUEUES-1:0]                    q_idle;

  logic                                              reserve_valid;
  queue_id_t                                         reserve_q;
  logic         [     QUEUES-1:0]                    ring_reset;
  logic         [     QUEUES-1:0]                    room;
  logic         [     QUEUES-1:0]                    next_entry;
  logic         [     QUEUES-1:0]                    q_inflight;
  logic                                              qerr_valid;
  queue_id_t                                         qerr_q;
  status_e                                           qerr_code;
  ring_idx_t                                         qerr_index;

  logic         [NUM_THREADS-1:0]                    done_valid;
  logic         [NUM_THREADS-1:0]                    done_ready;
  job_done_t    [NUM_THREADS-1:0]                    done = '0;
  logic                                              rec_valid;
  logic                                              rec_ready;
  dma_rec_cmd_t                                      rec;
  logic                                              rec_done;
  logic         [            1:0]                    rec_resp;
  ring_idx_t    [     QUEUES-1:0]                    cq_head;
  ring_idx_t    [     QUEUES-1:0]                    cq_tail;
  logic         [     QUEUES-1:0]                    cq_phase;
  cycles_t      [     QUEUES-1:0]                    job_count;
  cycles_t      [     QUEUES-1:0]                    err_count;
  cycles_t      [     QUEUES-1:0]                    drop_count;
  logic         [     QUEUES-1:0]                    irq;

  always #5 clk = ~clk;

  ipk_qmgr #(
      .QUEUES(QUEUES)
  ) u_qmgr (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hold_decisions (hold_decisions),
      .i_job_req        (job_req),
      .o_job_grant_valid(grant_valid),
      .o_job_grant      (grant),
      .i_sq_base        (sq_base),
      .i_sq_size        (sq_size),
      .i_weight         (weight),
      .i_owner_tag      (owner_tag),
      .i_enable_wr      (enable_wr),
      .i_enable_q       (enable_q),
      .i_enable_val     (enable_val),
      .i_sq_tail_wr     (sq_tail_wr),
      .i_sq_tail_q      (sq_tail_q),
      .i_sq_tail_val    (sq_tail_val),
      .i_tag_wr         (tag_wr),
      .i_tag_q          (tag_q),
      .o_q_state        (q_state),
      .o_sq_head        (sq_head),
      .o_sq_tail        (sq_tail),
      .o_q_err_code     (q_err_code),
      .o_q_err_index    (q_err_index),
      .o_q_err_valid    (q_err_valid),
      .o_q_idle         (q_idle),
      .o_reserve_valid  (reserve_valid),
      .o_reserve_q      (reserve_q),
      .o_ring_reset     (ring_reset),
      .i_room           (room),
      .i_next_entry     (next_entry),
      .i_q_inflight     (q_inflight),
      .i_qerr_valid     (qerr_valid),
      .i_qerr_q         (qerr_q),
      .i_qerr_code      (qerr_code),
      .i_qerr_index     (qerr_index)
  );

  ipk_cmpl #(
      .QUEUES(QUEUES)
  ) u_cmpl (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reserve_valid(reserve_valid),
      .i_reserve_q    (reserve_q),
      .i_ring_reset   (ring_reset),
      .o_room         (room),
      .o_next_entry   (next_entry),
      .o_q_inflight   (q_inflight),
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
  int unsigned since_reset;
  int unsigned seed;
  int unsigned failures;
  int unsigned passed_cases;
  int unsigned failed_cases;

  always @(posedge clk) begin
    cycle       <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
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
  typedef struct {
    int        queue;
    ring_idx_t sq_index;
    bit        entry;
    status_e   status;
  } job_t;

  queue_state_e m_state     [QUEUES];
  int unsigned  m_sq_size   [QUEUES];
  int unsigned  m_sq_head   [QUEUES];
  int unsigned  m_sq_tail   [QUEUES];
  int unsigned  m_cq_size   [QUEUES];
  int unsigned  m_cq_head   [QUEUES];
  int unsigned  m_cq_tail   [QUEUES];
  bit           m_phase     [QUEUES];
  bit           m_drop      [QUEUES];
  int unsigned  m_grants    [QUEUES];
  int unsigned  m_records   [QUEUES];
  int unsigned  m_error_at  [QUEUES];
  bit           m_error_seen[QUEUES];
  status_e      m_err_code  [QUEUES];
  ring_idx_t    m_err_index [QUEUES];
  job_t         outstanding [QUEUES]  [$];
  int           grant_log   [$];
  int unsigned  dur_script  [QUEUES]  [$];
  status_e      status_script[QUEUES] [$];
  bit           fail_next   [QUEUES];

  function automatic int unsigned sq_pending(input int q);
    return (m_sq_tail[q] + m_sq_size[q] - m_sq_head[q]) % m_sq_size[q];
  endfunction

  function automatic int unsigned cq_unacked(input int q);
    return (m_cq_tail[q] + m_cq_size[q] - m_cq_head[q]) % m_cq_size[q];
  endfunction

  function automatic bit model_room(input int q);
    return (outstanding[q].size() < CBUF_PER_QUEUE)
        && (cq_unacked(q) + outstanding[q].size() < m_cq_size[q] - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Thread models
  // ---------------------------------------------------------------------------
  bit          thread_on   [NUM_THREADS];
  bit          thread_busy [NUM_THREADS];
  job_t        thread_job  [NUM_THREADS];
  int unsigned thread_due  [NUM_THREADS];
  int unsigned thread_rest [NUM_THREADS];
  int unsigned rest_cycles;
  int unsigned dur_min;
  int unsigned dur_max;
  int          last_grant_thread;
  int unsigned last_grant_cycle [NUM_THREADS];

  // Thread 1 drops its request one cycle late, as a thread with a registered
  // request would.
  bit          req_lag     [NUM_THREADS] = '{1'b0, 1'b1};
  bit          busy_seen   [NUM_THREADS];
  bit          req_block   [NUM_THREADS] = '{1'b0, 1'b0};

  always @(negedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      busy_seen[t] <= thread_busy[t];
      job_req[t]   <= rst_n && thread_on[t] && !req_block[t]
                   && !(req_lag[t] ? busy_seen[t] : thread_busy[t])
                   && (cycle >= thread_rest[t]);
      if (!thread_busy[t]) begin
        done_valid[t] <= 1'b0;
      end else if (rst_n && !done_valid[t] && (cycle >= thread_due[t])) begin
        done[t].queue        <= queue_id_t'(thread_job[t].queue);
        done[t].cbuf_entry   <= thread_job[t].entry;
        done[t].sq_index     <= thread_job[t].sq_index;
        done[t].status       <= thread_job[t].status;
        done[t].result_bytes <= 16'(thread_job[t].sq_index);
        done[t].exec_cycles  <= 32'(cycle);
        done[t].total_cycles <= 32'(thread_job[t].queue);
        done_valid[t]        <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record channel model
  // ---------------------------------------------------------------------------
  int          rec_ready_pct;
  int unsigned rec_latency_max;
  int unsigned rec_due;
  bit          rec_busy;
  int          rec_queue;
  logic [1:0]  rec_pending_resp;

  always @(negedge clk) begin
    rec_ready <= rst_n && (rnd(100) < rec_ready_pct);
    rec_done  <= 1'b0;
    rec_resp  <= RESP_OKAY;
    if (rst_n && rec_busy && (cycle >= rec_due)) begin
      rec_done <= 1'b1;
      rec_resp <= rec_pending_resp;
    end
  end

  // ---------------------------------------------------------------------------
  // Host acknowledgements
  // ---------------------------------------------------------------------------
  bit auto_ack [QUEUES];

  // ---------------------------------------------------------------------------
  // Checks at the clock edge
  // ---------------------------------------------------------------------------
  // Mostly OK, some job errors and a few queue errors
  bit          random_status;
  bit          m_late_error [QUEUES];
  bit          m_err_unknown[QUEUES];
  int unsigned m_event_at   [QUEUES];
  int unsigned m_error_total;

  function automatic status_e pick_status();
    int unsigned roll;
    roll = rnd(100);
    return (roll < 8) ? ST_OPERAND_RANGE : (roll < 11) ? ST_DMA_ERROR : ST_OK;
  endfunction

  task automatic check_grant(input int t);
    int         q;
    job_t       job;
    job_grant_t g;
    g = grant[t];
    q = int'(g.queue);
    check((since_reset % 2) == t, $sformatf("thread %0d granted on the other parity", t));
    check(thread_on[t] && !thread_busy[t] && job_req[t],
          $sformatf("thread %0d granted while busy or not asking", t));
    check((m_state[q] == QS_ACTIVE) || ((m_state[q] == QS_ERROR) && m_error_seen[q]
          && (cycle <= m_error_at[q] + QERR_WINDOW)),
          $sformatf("grant from queue %0d in state %0d", q, m_state[q]));
    check(sq_pending(q) > 0, $sformatf("grant from empty queue %0d", q));
    check(model_room(q), $sformatf("grant from queue %0d without room", q));
    check(g.sq_index == ring_idx_t'(m_sq_head[q]),
          $sformatf("queue %0d grant index %0d, expected %0d", q, g.sq_index, m_sq_head[q]));
    check(g.desc_addr == sq_base[q] + 64'(m_sq_head[q] * 64), $sformatf("queue %0d desc_addr", q));
    check(g.owner_tag == owner_tag[q], $sformatf("queue %0d owner tag", q));
    job.queue    = q;
    job.sq_index = g.sq_index;
    job.entry    = g.cbuf_entry;
    job.status   = (status_script[q].size() > 0) ? status_script[q].pop_front()
                 : random_status ? pick_status() : ST_OK;
    outstanding[q].push_back(job);
    m_sq_head[q] = (m_sq_head[q] + 1) % m_sq_size[q];
    m_grants[q]++;
    grant_log.push_back(q);
    thread_busy[t] = 1'b1;
    thread_job[t]  = job;
    thread_due[t]  = cycle + ((dur_script[q].size() > 0) ? dur_script[q].pop_front()
                                                          : dur_min + rnd(dur_max - dur_min + 1));
    last_grant_thread   = t;
    last_grant_cycle[t] = cycle;
  endtask

  task automatic check_record(input int q);
    record_t r;
    r = record_t'(rec.data);
    check(!m_drop[q], $sformatf("record of queue %0d after its failed record write", q));
    check(outstanding[q].size() > 0, $sformatf("record of queue %0d without a job", q));
    if (outstanding[q].size() == 0) return;
    check(r.sq_index == 16'(outstanding[q][0].sq_index),
          $sformatf("queue %0d record for index %0d, expected %0d", q, r.sq_index,
                    outstanding[q][0].sq_index));
    check(r.status == outstanding[q][0].status, $sformatf("queue %0d record status", q));
    check(rec.addr == cq_base[q] + 64'(m_cq_tail[q] * 16), $sformatf("queue %0d record address", q));
    check(r.phase == m_phase[q], $sformatf("queue %0d record phase", q));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Grants, checked against the state before this cycle's writes
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (grant_valid[t]) check_grant(t);
      end

      // Hand-over
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (done_valid[t] && done_ready[t]) begin
          int q;
          q = thread_job[t].queue;
          if (status_is_queue_error(thread_job[t].status)) m_event_at[q] = cycle;
          if (status_is_queue_error(thread_job[t].status)
              && (m_state[q] == QS_ACTIVE || m_state[q] == QS_DRAINING)) begin
            m_state[q]      = QS_ERROR;
            m_error_total++;
            m_error_seen[q] = 1'b1;
            m_error_at[q]   = cycle;
            m_err_code[q]   = thread_job[t].status;
            m_err_index[q]  = thread_job[t].sq_index;
          end
          thread_busy[t] = 1'b0;
          thread_rest[t] = cycle + rest_cycles;
        end
      end

      // Records
      if (rec_valid && rec_ready) begin
        int q;
        q = int'(rec.addr[31:24]);
        check(!rec_busy, "second record in flight");
        check_record(q);
        rec_busy         = 1'b1;
        rec_queue        = q;
        rec_due          = cycle + 1 + rnd(rec_latency_max);
        rec_pending_resp = fail_next[q] ? RESP_SLVERR : RESP_OKAY;
        fail_next[q]     = 1'b0;
      end
      if (rec_done) begin
        int q;
        q        = rec_queue;
        rec_busy = 1'b0;
        void'(outstanding[q].pop_front());
        m_records[q]++;
        if (rec_resp == RESP_OKAY) begin
          m_cq_tail[q] = (m_cq_tail[q] + 1) % m_cq_size[q];
          if (m_cq_tail[q] == 0) m_phase[q] = ~m_phase[q];
        end else begin
          m_drop[q]     = 1'b1;
          m_event_at[q] = cycle;
          if (m_state[q] == QS_ACTIVE || m_state[q] == QS_DRAINING) begin
            m_state[q]      = QS_ERROR;
            m_error_total++;
            m_error_seen[q] = 1'b1;
            m_error_at[q]   = cycle;
            m_err_code[q]   = ST_WRITE_ERROR;
            m_err_index[q]  = ring_idx_t'(m_cq_tail[q]);
          end
        end
      end
      for (int q = 0; q < QUEUES; q++) begin
        if (drop_count[q] != 0 && m_drop[q] && outstanding[q].size() > 0
            && job_count[q] == m_records[q] + 1) begin
          void'(outstanding[q].pop_front());
          m_records[q]++;
        end
      end

      // Register writes take effect at this edge
      if (sq_tail_wr) m_sq_tail[int'(sq_tail_q)] = int'(sq_tail_val);
      if (cq_head_wr) m_cq_head[int'(cq_head_q)] = int'(cq_head_val);
      if (enable_wr) begin
        int q;
        q = int'(enable_q);
        if (enable_val && m_state[q] == QS_DISABLED) begin
          m_state[q]      = QS_ACTIVE;
          m_sq_head[q]    = 0;
          m_sq_tail[q]    = 0;
          m_cq_head[q]    = 0;
          m_cq_tail[q]    = 0;
          m_phase[q]      = 1'b1;
          m_drop[q]       = 1'b0;
          m_error_seen[q] = 1'b0;
          m_err_unknown[q] = 1'b0;
        end else if (!enable_val && (m_state[q] == QS_ACTIVE || m_state[q] == QS_ERROR)) begin
          // An error still on its way may land after this write
          m_late_error[q] = (cycle <= m_event_at[q] + QERR_WINDOW);
          m_state[q]      = QS_DRAINING;
        end
      end
      if (tag_wr && (m_state[int'(tag_q)] == QS_DISABLED) && (outstanding[int'(tag_q)].size() == 0))
      begin
        int q;
        q = int'(tag_q);
        m_sq_head[q] = 0;
        m_sq_tail[q] = 0;
        m_cq_head[q] = 0;
        m_cq_tail[q] = 0;
        m_phase[q]   = 1'b1;
        m_drop[q]    = 1'b0;
      end
      for (int q = 0; q < QUEUES; q++) begin
        if (m_state[q] == QS_DRAINING && outstanding[q].size() == 0
            && q_state[q] == QS_DISABLED) begin
          m_state[q] = QS_DISABLED;
        end
      end
    end
  end

  // State and pointers follow the model except in the few cycles an error
  // takes to reach the queue manager. An ENABLE = 0 written in those cycles
  // may be overtaken by the error, which then leaves the queue in ERROR.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (m_late_error[q] && (m_state[q] == QS_DRAINING) && (q_state[q] == QS_ERROR)) begin
          m_state[q]       = QS_ERROR;
          m_err_unknown[q] = 1'b1;
        end
        if (cycle > m_event_at[q] + QERR_WINDOW) m_late_error[q] = 1'b0;
        check(sq_head[q] == ring_idx_t'(m_sq_head[q]), $sformatf("queue %0d SQ head", q));
        check(sq_tail[q] == ring_idx_t'(m_sq_tail[q]), $sformatf("queue %0d SQ tail", q));
        if (!(m_error_seen[q] && cycle <= m_error_at[q] + QERR_WINDOW)
            && !(m_state[q] == QS_DRAINING && q_state[q] == QS_DISABLED
                 && outstanding[q].size() == 0)) begin
          check(q_state[q] == m_state[q], $sformatf("queue %0d state %0d, expected %0d", q,
                                                    q_state[q], m_state[q]));
        end
        if (m_state[q] == QS_ERROR && !(cycle <= m_error_at[q] + QERR_WINDOW) && !m_err_unknown[q]) begin
          check(q_err_valid[q] && q_err_code[q] == m_err_code[q]
                && q_err_index[q] == m_err_index[q], $sformatf("queue %0d ERROR register", q));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host register writes
  // ---------------------------------------------------------------------------
  task automatic write_enable(input int q, input bit value);
    @(negedge clk);
    enable_wr  = 1'b1;
    enable_q   = queue_id_t'(q);
    enable_val = value;
    @(negedge clk);
    enable_wr = 1'b0;
  endtask

  task automatic doorbell(input int q, input int unsigned tail);
    @(negedge clk);
    sq_tail_wr  = 1'b1;
    sq_tail_q   = queue_id_t'(q);
    sq_tail_val = ring_idx_t'(tail);
    @(negedge clk);
    sq_tail_wr = 1'b0;
  endtask

  task automatic post(input int q, input int unsigned count);
    doorbell(q, (m_sq_tail[q] + count) % m_sq_size[q]);
  endtask

  // One acknowledgement per cycle at most, for queues that ask for it
  always @(negedge clk) begin
    if (rst_n) begin
      cq_head_wr <= 1'b0;
      for (int k = 0; k < QUEUES; k++) begin
        int q;
        q = (cycle + k) % QUEUES;
        if (auto_ack[q] && cq_unacked(q) > 0 && rnd(4) == 0) begin
          cq_head_wr  <= 1'b1;
          cq_head_q   <= queue_id_t'(q);
          cq_head_val <= ring_idx_t'(m_cq_tail[q]);
          break;
        end
      end
    end
  end

  task automatic configure(input int q, input int unsigned sq_entries, input int unsigned cq_entries,
                           input int unsigned queue_weight);
    check(m_state[q] == QS_DISABLED, $sformatf("queue %0d configured while not disabled", q));
    sq_size[q]   = RING_SIZE_W'(sq_entries);
    cq_size[q]   = RING_SIZE_W'(cq_entries);
    weight[q]    = 8'(queue_weight);
    m_sq_size[q] = sq_entries;
    m_cq_size[q] = cq_entries;
    write_enable(q, 1'b1);
  endtask

  task automatic wait_cond_queue_idle(input int q, input int unsigned limit);
    int unsigned start;
    start = cycle;
    while (!(sq_pending(q) == 0 && outstanding[q].size() == 0) && (cycle - start < limit)) begin
      @(negedge clk);
    end
    check(sq_pending(q) == 0 && outstanding[q].size() == 0,
          $sformatf("queue %0d did not drain (pending %0d, outstanding %0d)", q, sq_pending(q),
                    outstanding[q].size()));
  endtask

  task automatic shutdown(input int q);
    write_enable(q, 1'b0);
    repeat (50) @(negedge clk);
    wait_state(q, QS_DISABLED, 5000);
  endtask

  task automatic wait_state(input int q, input queue_state_e state, input int unsigned limit);
    int unsigned start;
    start = cycle;
    while (q_state[q] != state && (cycle - start < limit)) @(negedge clk);
    check(q_state[q] == state, $sformatf("queue %0d did not reach state %0d", q, state));
  endtask

  task automatic finish_case(input string name, input int unsigned failures_at_start);
    if (failures == failures_at_start) begin
      passed_cases++;
      $display("PASS %s", name);
    end else begin
      failed_cases++;
      $display("FAIL %s", name);
    end
  endtask

  // An enable of first_queue (if not negative) is written in the first cycle
  // after the reset ends.
  task automatic apply_reset(input int first_queue = -1);
    rst_n = 1'b0;
    #1;
    check((grant_valid == '0) && !reserve_valid && !rec_valid && (done_ready == '0) && (irq == '0),
          "outputs not low in the first cycle of reset");
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_busy[t] = 1'b0;
      thread_on[t]   = 1'b0;
      thread_rest[t] = 0;
    end
    repeat (3) @(posedge clk);
    check((grant_valid == '0) && !reserve_valid && !rec_valid && (done_ready == '0) && (irq == '0),
          "outputs not low in reset");
    for (int q = 0; q < QUEUES; q++) begin
      m_state[q]      = QS_DISABLED;
      m_sq_head[q]    = 0;
      m_sq_tail[q]    = 0;
      m_cq_head[q]    = 0;
      m_cq_tail[q]    = 0;
      m_phase[q]      = 1'b1;
      m_drop[q]       = 1'b0;
      m_error_seen[q] = 1'b0;
      m_records[q]    = 0;
      auto_ack[q]     = 1'b0;
      fail_next[q]    = 1'b0;
      outstanding[q].delete();
      dur_script[q].delete();
      status_script[q].delete();
    end
    rec_busy = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    if (first_queue >= 0) begin
      enable_wr  = 1'b1;
      enable_q   = queue_id_t'(first_queue);
      enable_val = 1'b1;
      @(negedge clk);
      enable_wr = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_ring_wrap(input int q, input int unsigned size, input int unsigned total);
    int unsigned start_failures;
    int unsigned posted;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(q, size, size, 4);
    auto_ack[q] = 1'b1;
    dur_min     = 2;
    dur_max     = 8;
    rest_cycles = 4;
    thread_on   = '{1'b1, 1'b1};
    posted      = 0;
    while (posted < total) begin
      int unsigned count;
      while (sq_pending(q) > 0) @(negedge clk);
      count = 1 + rnd(size - 1);
      if (count > total - posted) count = total - posted;
      post(q, count);
      posted += count;
    end
    wait_cond_queue_idle(q, 40 * total);
    dur_min     = 5;
    dur_max     = 40;
    rest_cycles = 20;
    check(m_grants[q] == total, $sformatf("queue %0d grants %0d, expected %0d", q, m_grants[q], total));
    repeat (20) @(negedge clk);
    check(cq_tail[q] == ring_idx_t'(m_cq_tail[q]) && cq_phase[q] == m_phase[q],
          "CQ tail and phase");
    check(job_count[q] == m_records[q], "JOB_COUNT");
    thread_on = '{1'b0, 1'b0};
    auto_ack[q] = 1'b0;
    shutdown(q);
    finish_case($sformatf("ring wrap at size %0d", size), start_failures);
  endtask

  // Weights of four saturated queues; the grant order must follow the
  // round-robin rule exactly, so the shares follow.
  task automatic case_wrr_shares(input int unsigned rounds);
    int unsigned start_failures;
    int          queues [4] = '{1, 4, 9, 14};
    int unsigned weights[4] = '{1, 2, 5, 3};
    int unsigned sum;
    int          expected [$];
    int unsigned counts [QUEUES];
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    apply_reset();
    rest_cycles = 40;
    sum = 0;
    foreach (queues[i]) begin
      configure(queues[i], 4096, 4096, weights[i]);
      auto_ack[queues[i]] = 1'b1;
      post(queues[i], 4000);
      sum += weights[i];
    end
    for (int r = 0; r < rounds; r++) begin
      foreach (queues[i]) begin
        for (int k = 0; k < weights[i]; k++) expected.push_back(queues[i]);
      end
    end
    grant_log.delete();
    dur_min   = 30;
    dur_max   = 60;
    thread_on = '{1'b1, 1'b1};
    while (grant_log.size() < rounds * sum) @(negedge clk);
    thread_on = '{1'b0, 1'b0};
    foreach (counts[q]) counts[q] = 0;
    for (int i = 0; i < rounds * sum; i++) begin
      counts[grant_log[i]]++;
      if (grant_log[i] != expected[i]) begin
        check(0, $sformatf("grant %0d from queue %0d, expected queue %0d", i, grant_log[i],
                           expected[i]));
        break;
      end
    end
    foreach (queues[i]) begin
      $display("  queue %0d weight %0d: %0d of %0d grants", queues[i], weights[i],
               counts[queues[i]], rounds * sum);
      check(counts[queues[i]] == rounds * weights[i], $sformatf("share of queue %0d", queues[i]));
    end
    repeat (200) @(negedge clk);
    foreach (queues[i]) begin
      auto_ack[queues[i]] = 1'b0;
      shutdown(queues[i]);
    end
    dur_min     = 5;
    dur_max     = 40;
    rest_cycles = 20;
    finish_case("weighted round-robin shares", start_failures);
  endtask

  task automatic case_both_threads();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(2, 8, 8, 2);
    auto_ack[2] = 1'b1;
    post(2, 5);
    @(negedge clk);
    thread_on = '{1'b1, 1'b1};
    repeat (12) @(negedge clk);
    check(m_grants[2] == 2 && last_grant_cycle[0] != last_grant_cycle[1],
          "both threads were granted in different cycles");
    wait_cond_queue_idle(2, 2000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[2] = 1'b0;
    shutdown(2);
    finish_case("both threads requesting in one cycle", start_failures);
  endtask

  // The doorbell lands in the grant cycle of the queue's only descriptor.
  task automatic case_doorbell_and_fetch();
    int unsigned start_failures;
    int unsigned rung;
    int unsigned latency;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(3, 8, 8, 1);
    auto_ack[3] = 1'b1;
    thread_on   = '{1'b1, 1'b0};
    repeat (10) @(negedge clk);
    rung        = cycle;
    sq_tail_wr  = 1'b1;
    sq_tail_q   = 3;
    sq_tail_val = 1;
    @(negedge clk);
    sq_tail_wr = 1'b0;
    while (grant_valid == '0) @(negedge clk);
    latency = cycle - rung;
    check(latency >= FETCH_LATENCY && latency <= FETCH_LATENCY + 1,
          $sformatf("doorbell to grant latency %0d", latency));
    sq_tail_wr  = 1'b1;
    sq_tail_q   = 3;
    sq_tail_val = 2;
    @(negedge clk);
    sq_tail_wr = 1'b0;
    check(m_grants[3] == 1, "one grant from the old tail");
    wait_cond_queue_idle(3, 2000);
    check(m_grants[3] == 2, "the posted descriptor was fetched later");
    thread_on = '{1'b0, 1'b0};
    auto_ack[3] = 1'b0;
    shutdown(3);
    finish_case("doorbell and fetch in one cycle", start_failures);
  endtask

  // The request falls in exactly the cycle that carries the grant, so the
  // decision taken one cycle earlier must be dropped.
  task automatic case_request_withdrawn();
    int unsigned start_failures;
    int unsigned grant_cycle;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(14, 8, 8, 1);
    auto_ack[14] = 1'b1;
    thread_on    = '{1'b1, 1'b0};
    repeat (10) @(negedge clk);
    sq_tail_wr  = 1'b1;
    sq_tail_q   = 14;
    sq_tail_val = 1;
    grant_cycle = cycle + FETCH_LATENCY + ((since_reset + FETCH_LATENCY) % 2);
    @(negedge clk);
    sq_tail_wr = 1'b0;
    while (cycle < grant_cycle - 1) @(negedge clk);
    @(posedge clk);
    #1;
    req_block[0] = 1'b1;
    repeat (4) @(negedge clk);
    check(m_grants[14] == 0 && sq_head[14] == 0 && !q_inflight[14],
          "no grant and no reservation without a request");
    req_block[0] = 1'b0;
    wait_cond_queue_idle(14, 2000);
    check(m_grants[14] == 1, "the descriptor was fetched once");
    thread_on = '{1'b0, 1'b0};
    auto_ack[14] = 1'b0;
    shutdown(14);
    finish_case("request withdrawn in the grant cycle", start_failures);
  endtask

  // Software takes its posting back in the decision cycle; the grant that
  // follows must be dropped.
  task automatic case_tail_retracted();
    int unsigned start_failures;
    int unsigned grant_cycle;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(13, 8, 8, 1);
    auto_ack[13] = 1'b1;
    thread_on    = '{1'b1, 1'b0};
    repeat (10) @(negedge clk);
    sq_tail_wr  = 1'b1;
    sq_tail_q   = 13;
    sq_tail_val = 1;
    grant_cycle = cycle + FETCH_LATENCY + ((since_reset + FETCH_LATENCY) % 2);
    @(negedge clk);
    sq_tail_wr = 1'b0;
    while (cycle < grant_cycle - 1) @(negedge clk);
    sq_tail_wr  = 1'b1;
    sq_tail_val = 0;
    @(negedge clk);
    sq_tail_wr = 1'b0;
    repeat (6) @(negedge clk);
    check(m_grants[13] == 0 && sq_head[13] == 0 && !q_inflight[13],
          "no grant after the posting was taken back");
    post(13, 2);
    wait_cond_queue_idle(13, 2000);
    check(m_grants[13] == 2, "later postings fetched");
    thread_on = '{1'b0, 1'b0};
    auto_ack[13] = 1'b0;
    shutdown(13);
    finish_case("posting taken back in the decision cycle", start_failures);
  endtask

  task automatic case_drain();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(6, 16, 16, 3);
    configure(7, 16, 16, 3);
    auto_ack[6] = 1'b1;
    auto_ack[7] = 1'b1;
    dur_script[6].push_back(300);
    dur_script[6].push_back(200);
    post(6, 10);
    thread_on = '{1'b1, 1'b1};
    while (m_grants[6] < 2) @(negedge clk);
    write_enable(6, 1'b0);
    check(q_state[6] == QS_DRAINING, "DRAINING after disable with jobs in flight");
    check(!q_idle[6], "draining queue is not idle");
    post(7, 6);
    wait_state(6, QS_DISABLED, 2000);
    check(m_records[6] == 2 && outstanding[6].size() == 0, "both records written before DISABLED");
    check(q_idle[6], "disabled queue is idle");
    check(m_grants[6] == 2, "no grant while draining");
    wait_cond_queue_idle(7, 2000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[6] = 1'b0;
    auto_ack[7] = 1'b0;
    shutdown(7);
    finish_case("disable with jobs in flight", start_failures);
  endtask

  task automatic case_queue_error();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(8, 16, 16, 1);
    configure(10, 16, 16, 1);
    auto_ack[8]  = 1'b1;
    auto_ack[10] = 1'b1;
    status_script[8].push_back(ST_OK);
    status_script[8].push_back(ST_DMA_ERROR);
    post(8, 8);
    post(10, 8);
    thread_on = '{1'b1, 1'b1};
    wait_cond_queue_idle(10, 4000);
    repeat (100) @(negedge clk);
    check(q_state[8] == QS_ERROR, "queue error moves the queue to ERROR");
    check(q_err_valid[8] && q_err_code[8] == ST_DMA_ERROR, "ERROR register code");
    check(err_count[8] == 1, "ERR_COUNT counts the queue error");

    // Recovery
    thread_on = '{1'b0, 1'b0};
    shutdown(8);
    write_enable(8, 1'b1);
    check(!q_err_valid[8], "ERROR cleared on enable");
    post(8, 3);
    thread_on = '{1'b1, 1'b1};
    wait_cond_queue_idle(8, 2000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[8]  = 1'b0;
    auto_ack[10] = 1'b0;
    shutdown(8);
    shutdown(10);
    finish_case("queue error stops its own queue", start_failures);
  endtask

  task automatic case_error_while_draining();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(11, 8, 8, 1);
    auto_ack[11] = 1'b1;
    status_script[11].push_back(ST_KEY_ACCESS);
    dur_script[11].push_back(100);
    post(11, 3);
    thread_on = '{1'b1, 1'b0};
    while (m_grants[11] < 1) @(negedge clk);
    write_enable(11, 1'b0);
    wait_state(11, QS_ERROR, 500);
    repeat (20) @(negedge clk);
    check(q_state[11] == QS_ERROR, "error while draining leaves the queue in ERROR");
    thread_on = '{1'b0, 1'b0};
    auto_ack[11] = 1'b0;
    shutdown(11);
    finish_case("queue error while draining", start_failures);
  endtask

  task automatic case_full_cq();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(12, 32, 4, 2);
    configure(13, 32, 64, 2);
    auto_ack[13] = 1'b1;
    post(12, 10);
    post(13, 20);
    thread_on = '{1'b1, 1'b1};
    wait_cond_queue_idle(13, 8000);
    repeat (50) @(negedge clk);
    check(m_grants[12] == 3, $sformatf("full ring stopped its queue after %0d grants", m_grants[12]));
    check(m_grants[13] == 20, "other queue went on");
    auto_ack[12] = 1'b1;
    wait_cond_queue_idle(12, 8000);
    check(m_grants[12] == 10, "queue resumed after the acknowledgement");
    thread_on = '{1'b0, 1'b0};
    auto_ack[12] = 1'b0;
    auto_ack[13] = 1'b0;
    shutdown(12);
    shutdown(13);
    finish_case("full completion ring stalls only its own queue", start_failures);
  endtask

  task automatic case_entries_busy();
    int unsigned start_failures;
    int          other;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(0, 16, 16, 4);
    configure(15, 16, 16, 4);
    auto_ack[0]  = 1'b1;
    auto_ack[15] = 1'b1;
    dur_script[0].push_back(400);
    dur_script[0].push_back(5);
    post(0, 4);
    thread_on = '{1'b1, 1'b1};
    while (m_grants[0] < 2) @(negedge clk);
    post(15, 4);
    repeat (150) @(negedge clk);
    check(outstanding[0].size() == 2, "first job of queue 0 still running");
    check(m_grants[0] == 2, "queue with both entries busy was not granted");
    check(m_grants[15] > 0, "other queue was granted while queue 0 waited");
    wait_cond_queue_idle(0, 4000);
    wait_cond_queue_idle(15, 4000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[0]  = 1'b0;
    auto_ack[15] = 1'b0;
    shutdown(0);
    shutdown(15);
    finish_case("queue with both entries busy does not block others", start_failures);
  endtask

  task automatic case_owner_tag();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    @(negedge clk);
    owner_tag[5] = 16'hBEEF;
    check(q_idle[5], "queue 5 idle before the tag write");
    tag_wr = 1'b1;
    tag_q  = 5;
    @(negedge clk);
    tag_wr = 1'b0;
    configure(5, 8, 8, 1);
    auto_ack[5] = 1'b1;
    post(5, 2);
    thread_on = '{1'b1, 1'b1};
    wait_cond_queue_idle(5, 2000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[5] = 1'b0;
    shutdown(5);
    finish_case("owner tag latched at grant", start_failures);
  endtask

  task automatic tag_write(input int q, input owner_tag_t tag);
    @(negedge clk);
    owner_tag[q] = tag;
    tag_wr       = 1'b1;
    tag_q        = queue_id_t'(q);
    @(negedge clk);
    tag_wr = 1'b0;
  endtask

  // The port accepts a tag write only while o_q_idle is high, so the flag must
  // stay low from enable until the last job of the queue has its record.
  task automatic case_owner_tag_busy();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    tag_write(9, 16'h0A0A);
    configure(9, 16, 16, 1);
    post(9, 5);
    repeat (4) @(negedge clk);
    check(!q_idle[9] && q_state[9] == QS_ACTIVE, "ACTIVE queue is not idle");

    // Draining with a job in flight, then waiting for its record
    dur_script[9].push_back(400);
    thread_on = '{1'b1, 1'b0};
    while (m_grants[9] < 1) @(negedge clk);
    thread_on = '{1'b0, 1'b0};
    write_enable(9, 1'b0);
    while (q_state[9] != QS_DISABLED) begin
      check(!q_idle[9], "queue idle while DRAINING");
      check(!(q_idle[9] && outstanding[9].size() != 0), "queue idle with a job in flight");
      @(negedge clk);
    end
    check(outstanding[9].size() == 0 && m_records[9] > 0, "DISABLED only after the last record");

    // Idle: the write resets both rings as an enable does
    check(q_idle[9], "disabled queue is idle");
    tag_write(9, 16'h0C0C);
    repeat (2) @(negedge clk);
    check(sq_head[9] == 0 && sq_tail[9] == 0 && q_state[9] == QS_DISABLED,
          "tag write while idle reset the SQ pointers");

    // Tag write and enable in one cycle, then a job carries the new tag
    @(negedge clk);
    owner_tag[9] = 16'h0D0D;
    tag_wr       = 1'b1;
    tag_q        = queue_id_t'(9);
    enable_wr    = 1'b1;
    enable_q     = queue_id_t'(9);
    enable_val   = 1'b1;
    @(negedge clk);
    tag_wr    = 1'b0;
    enable_wr = 1'b0;
    check(q_state[9] == QS_ACTIVE, "enable beside a tag write");
    post(9, 1);
    thread_on = '{1'b1, 1'b1};
    wait_cond_queue_idle(9, 2000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[9] = 1'b0;
    shutdown(9);
    finish_case("owner tag write only while idle, and beside an enable", start_failures);
  endtask

  task automatic case_hold();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    hold_decisions = 1'b1;
    configure(1, 8, 8, 1);
    auto_ack[1] = 1'b1;
    post(1, 2);
    thread_on = '{1'b1, 1'b1};
    repeat (50) @(negedge clk);
    check(m_grants[1] == 0, "no grant while decisions are held");
    hold_decisions = 1'b0;
    wait_cond_queue_idle(1, 2000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[1] = 1'b0;
    shutdown(1);
    finish_case("no grant while decisions are held", start_failures);
  endtask

  task automatic case_failed_record();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(9, 16, 16, 2);
    configure(4, 16, 16, 2);
    auto_ack[9] = 1'b1;
    auto_ack[4] = 1'b1;
    dur_script[9].push_back(20);
    dur_script[9].push_back(25);
    fail_next[9] = 1'b1;
    post(9, 6);
    post(4, 6);
    thread_on = '{1'b1, 1'b1};
    wait_cond_queue_idle(4, 4000);
    repeat (200) @(negedge clk);
    check(q_state[9] == QS_ERROR && q_err_code[9] == ST_WRITE_ERROR, "failed record write");
    check(!q_inflight[9], "entries of the failed queue freed");
    check(drop_count[9] + job_count[9] >= 1, "records retired or dropped");
    thread_on = '{1'b0, 1'b0};
    auto_ack[9] = 1'b0;
    auto_ack[4] = 1'b0;
    shutdown(9);
    shutdown(4);
    finish_case("failed record write stops only its queue", start_failures);
  endtask

  // All queues at once with random sizes and weights, postings, disables,
  // queue errors, failed record writes and recoveries.
  task automatic case_random_queues(input int unsigned steps);
    int unsigned start_failures;
    int unsigned sq_sizes[5] = '{2, 3, 5, 8, 64};
    int unsigned cq_sizes[4] = '{2, 3, 4, 16};
    int unsigned total;
    int unsigned drops;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    for (int q = 0; q < QUEUES; q++) begin
      configure(q, sq_sizes[rnd(5)], cq_sizes[rnd(4)], 1 + rnd(4));
      auto_ack[q] = 1'b1;
    end
    random_status = 1'b1;
    dur_min       = 5;
    dur_max       = 80;
    thread_on     = '{1'b1, 1'b1};
    for (int unsigned step = 0; step < steps; step++) begin
      int q;
      q = rnd(QUEUES);
      case (m_state[q])
        QS_ACTIVE: begin
          if (rnd(200) == 0) begin
            write_enable(q, 1'b0);
          end else if (sq_pending(q) < m_sq_size[q] - 1) begin
            post(q, 1 + rnd(m_sq_size[q] - 1 - sq_pending(q)));
          end
          if (rnd(60) == 0) fail_next[q] = 1'b1;
        end
        QS_ERROR: write_enable(q, 1'b0);
        QS_DISABLED: if (rnd(4) == 0) write_enable(q, 1'b1);
        default: ;
      endcase
      repeat (rnd(12)) @(negedge clk);
    end
    random_status = 1'b0;

    // A record write failed by the last steps can stop a queue while it
    // drains, so a queue that reaches ERROR is not waited for
    for (int q = 0; q < QUEUES; q++) fail_next[q] = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      int unsigned start;
      start = cycle;
      while ((m_state[q] == QS_ACTIVE) && !(sq_pending(q) == 0 && outstanding[q].size() == 0)
             && (cycle - start < 20000)) begin
        @(negedge clk);
      end
      check((m_state[q] != QS_ACTIVE) || (sq_pending(q) == 0 && outstanding[q].size() == 0),
            $sformatf("queue %0d did not drain (pending %0d, outstanding %0d)", q, sq_pending(q),
                      outstanding[q].size()));
    end
    thread_on = '{1'b0, 1'b0};
    repeat (100) @(negedge clk);
    total = 0;
    for (int q = 0; q < QUEUES; q++) begin
      total += m_grants[q];
      auto_ack[q]  = 1'b0;
      fail_next[q] = 1'b0;
      if (m_state[q] != QS_DISABLED) shutdown(q);
      status_script[q].delete();
    end
    drops = 0;
    for (int q = 0; q < QUEUES; q++) drops += drop_count[q];
    $display("  %0d grants, %0d queue errors, %0d dropped records over %0d steps", total,
             m_error_total, drops, steps);
    check(m_error_total > 0 && drops > 0, "random traffic reached queue errors and drops");
    check(total > steps / 8, "random traffic made progress");
    dur_min = 5;
    dur_max = 40;
    finish_case("random traffic on all queues", start_failures);
  endtask

  task automatic case_reset_busy();
    int unsigned start_failures;
    start_failures = failures;
    foreach (m_grants[q]) m_grants[q] = 0;
    configure(2, 16, 16, 1);
    dur_script[2].push_back(500);
    dur_script[2].push_back(500);
    post(2, 4);
    thread_on = '{1'b1, 1'b1};
    while (m_grants[2] < 2) @(negedge clk);
    repeat (10) @(negedge clk);
    apply_reset(2);
    check(q_state[2] == QS_ACTIVE, "enable in the first cycle after reset");
    check(q_inflight == '0, "no job in flight after reset");
    for (int q = 0; q < QUEUES; q++) begin
      m_grants[q] = 0;
      if (q != 2) check(q_state[q] == QS_DISABLED, $sformatf("queue %0d disabled after reset", q));
    end
    auto_ack[2] = 1'b1;
    post(2, 2);
    thread_on = '{1'b1, 1'b1};
    wait_cond_queue_idle(2, 2000);
    thread_on = '{1'b0, 1'b0};
    auto_ack[2] = 1'b0;
    shutdown(2);
    finish_case("reset with both threads busy, enable in the first cycle after", start_failures);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned long_run;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    if (!$value$plusargs("long=%d", long_run)) long_run = 0;
    void'($urandom(seed));
    $display("tb_qmgr seed %0d", seed);

    cycle               = 0;
    failures            = 0;
    passed_cases        = 0;
    failed_cases        = 0;
    hold_decisions      = 1'b0;
    enable_wr           = 1'b0;
    enable_q            = '0;
    enable_val          = 1'b0;
    sq_tail_wr          = 1'b0;
    sq_tail_q           = '0;
    sq_tail_val         = '0;
    tag_wr              = 1'b0;
    tag_q               = '0;
    rest_cycles         = 20;
    dur_min             = 5;
    dur_max             = 40;
    rec_ready_pct       = 80;
    rec_latency_max     = 6;
    for (int q = 0; q < QUEUES; q++) begin
      sq_base[q]   = SQ_REGION | (64'(q) << 24);
      cq_base[q]   = CQ_REGION | (64'(q) << 24);
      sq_size[q]   = 2;
      cq_size[q]   = 2;
      m_sq_size[q] = 2;
      m_cq_size[q] = 2;
      weight[q]    = 1;
      owner_tag[q] = 16'(q * 16'h1111);
      irq_count[q] = '0;
      irq_timer[q] = '0;
      m_grants[q]  = 0;
    end
    apply_reset();

    case_ring_wrap(2, 2, 9);
    case_ring_wrap(3, 3, 14);
    case_ring_wrap(4, 4096, long_run ? 9000 : 4200);
    case_wrr_shares(long_run ? 200 : 40);
    case_both_threads();
    case_doorbell_and_fetch();
    case_request_withdrawn();
    case_tail_retracted();
    case_drain();
    case_queue_error();
    case_error_while_draining();
    case_full_cq();
    case_entries_busy();
    case_owner_tag();
    case_owner_tag_busy();
    case_hold();
    case_failed_record();
    case_random_queues(long_run ? 20000 : 3000);
    case_reset_busy();

    $display("%0d passed, %0d failed", passed_cases, failed_cases);
    if (failed_cases != 0) $fatal(1, "tb_qmgr failed");
    $finish;
  end

endmodule
