// =============================================================================
// ipk_cmpl_formal.sv : completion acknowledgement proof harness, two queues
// =============================================================================

module ipk_cmpl_formal
  import ipk_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_reserve_valid,
    input queue_id_t                   i_reserve_q,
    input logic                        i_reserve_thread,
    input logic      [            1:0] i_ring_reset,
    input logic      [NUM_THREADS-1:0] i_finish,
    input status_e   [NUM_THREADS-1:0] i_status,
    input logic                        i_rec_ready,
    input logic                        i_rec_done,
    input logic      [            1:0] i_rec_resp,
    input logic      [RING_SIZE_W-1:0] i_cq_size_0,
    input logic      [RING_SIZE_W-1:0] i_cq_size_1,
    input logic      [RING_SIZE_W-1:0] i_irq_count_0,
    input logic      [RING_SIZE_W-1:0] i_irq_count_1,
    input logic      [           23:0] i_irq_timer_0,
    input logic      [           23:0] i_irq_timer_1,
    input logic                        i_cq_head_wr,
    input queue_id_t                   i_cq_head_q,
    input ring_idx_t                   i_cq_head_val
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned SIZE_MAX = 4;
  localparam int unsigned TIMER_W = 24;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic         [     QUEUES-1:0]                  room;
  logic         [     QUEUES-1:0]                  next_entry;
  logic         [     QUEUES-1:0]                  q_inflight;
  logic                                            qerr_valid;
  queue_id_t                                       qerr_q;
  status_e                                         qerr_code;
  ring_idx_t                                       qerr_index;
  logic         [NUM_THREADS-1:0]                  done_valid;
  logic         [NUM_THREADS-1:0]                  done_ready;
  job_done_t    [NUM_THREADS-1:0]                  done;
  logic                                            rec_valid;
  dma_rec_cmd_t                                    rec;
  logic         [     QUEUES-1:0][     AXI_AW-1:0] cq_base;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0] cq_size;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0] irq_count;
  logic         [     QUEUES-1:0][    TIMER_W-1:0] irq_timer;
  ring_idx_t    [     QUEUES-1:0]                  cq_head;
  ring_idx_t    [     QUEUES-1:0]                  cq_tail;
  logic         [     QUEUES-1:0]                  cq_phase;
  cycles_t      [     QUEUES-1:0]                  job_count;
  cycles_t      [     QUEUES-1:0]                  err_count;
  cycles_t      [     QUEUES-1:0]                  drop_count;
  logic         [     QUEUES-1:0]                  irq;

  assign cq_base   = {64'h0000_0000_0020_0000, 64'h0000_0000_0010_0000};
  assign cq_size   = {i_cq_size_1, i_cq_size_0};
  assign irq_count = {i_irq_count_1, i_irq_count_0};
  assign irq_timer = {i_irq_timer_1, i_irq_timer_0};

  ipk_cmpl #(
      .QUEUES(QUEUES)
  ) u_cmpl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reserve_valid(i_reserve_valid),
      .i_reserve_q    (i_reserve_q),
      .i_ring_reset   (i_ring_reset),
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
      .i_rec_ready    (i_rec_ready),
      .o_rec          (rec),
      .i_rec_done     (i_rec_done),
      .i_rec_resp     (i_rec_resp),
      .i_cq_base      (cq_base),
      .i_cq_size      (cq_size),
      .i_irq_count    (irq_count),
      .i_irq_timer    (irq_timer),
      .i_cq_head_wr   (i_cq_head_wr),
      .i_cq_head_q    (i_cq_head_q),
      .i_cq_head_val  (i_cq_head_val),
      .o_cq_head      (cq_head),
      .o_cq_tail      (cq_tail),
      .o_cq_phase     (cq_phase),
      .o_job_count    (job_count),
      .o_err_count    (err_count),
      .o_drop_count   (drop_count),
      .o_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    rst_n_r <= i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Threads
  // ---------------------------------------------------------------------------
  // A reservation hands its job to a free thread, which gives it back with
  // any status after any delay.
  logic [NUM_THREADS-1:0] holding_r;
  logic [NUM_THREADS-1:0] job_q_r;
  logic [NUM_THREADS-1:0] job_entry_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      done_valid[t]      = holding_r[t] && i_finish[t];
      done[t]            = '0;
      done[t].queue      = queue_id_t'(job_q_r[t]);
      done[t].cbuf_entry = job_entry_r[t];
      done[t].status     = i_status[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holding_r   <= '0;
      job_q_r     <= '0;
      job_entry_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_reserve_valid && (int'(i_reserve_thread) == t)) begin
          holding_r[t]   <= 1'b1;
          job_q_r[t]     <= i_reserve_q[0];
          job_entry_r[t] <= next_entry[i_reserve_q[0]];
        end else if (done_valid[t] && done_ready[t]) begin
          holding_r[t] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record shadow
  // ---------------------------------------------------------------------------
  // Kept from the port handshakes alone. A record is issued when the record
  // channel takes it, and written or failed when its response is taken. The
  // ahead flag marks a CQ_HEAD write one past the issued or failed record.
  ring_idx_t [QUEUES-1:0]                  head_r;
  ring_idx_t [QUEUES-1:0]                  tail_r;
  logic      [QUEUES-1:0]                  phase_r;
  logic      [QUEUES-1:0][            2:0] unacked_r;
  logic      [QUEUES-1:0][            1:0] pending_r;
  logic      [QUEUES-1:0]                  issued_r;
  logic      [QUEUES-1:0]                  failed_r;
  logic      [QUEUES-1:0]                  ahead_r;
  logic      [QUEUES-1:0]                  run_r;
  logic      [QUEUES-1:0][    TIMER_W-1:0] age_r;
  logic      [QUEUES-1:0]                  count_irq_r;
  logic      [QUEUES-1:0]                  timer_irq_r;
  logic      [QUEUES-1:0]                  any_unacked_r;

  logic                                    rec_error;
  logic                                    issue;
  logic                                    issue_q;
  record_t                                 record;
  logic      [QUEUES-1:0]                  reserve;
  logic      [QUEUES-1:0]                  head_hit;
  logic      [QUEUES-1:0]                  written;
  logic      [QUEUES-1:0]                  failed;
  logic      [QUEUES-1:0]                  open;
  logic      [QUEUES-1:0][RING_SIZE_W-1:0] distance;
  logic      [QUEUES-1:0][RING_SIZE_W-1:0] reach;
  logic      [QUEUES-1:0]                  ack_open;
  logic      [QUEUES-1:0][            2:0] unacked_nxt;
  logic      [QUEUES-1:0]                  ahead_nxt;
  ring_idx_t [QUEUES-1:0]                  tail_inc;
  logic      [QUEUES-1:0]                  room_rule;
  logic      [QUEUES-1:0][RING_SIZE_W-1:0] ring_used;

  assign rec_error = (i_rec_resp == RESP_SLVERR) || (i_rec_resp == RESP_DECERR);
  assign issue     = rec_valid && i_rec_ready;
  assign issue_q   = rec.addr[21];
  assign record    = record_t'(rec.data);

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      reserve[q] = i_reserve_valid && (int'(i_reserve_q) == q);
      head_hit[q] = i_cq_head_wr && (int'(i_cq_head_q) == q);
      written[q] = i_rec_done && !rec_error && issued_r[q];
      failed[q] = i_rec_done && rec_error && issued_r[q];
      open[q] = issued_r[q] || failed_r[q];
      tail_inc[q] = ({1'b0, tail_r[q]} + 1'b1 == cq_size[q]) ? '0 : tail_r[q] + 1'b1;

      // Legal CQ_HEAD values run from the head up to one past the last record
      // written, issued or failed
      distance[q] = (i_cq_head_val >= head_r[q])
                  ? RING_SIZE_W'(i_cq_head_val) - RING_SIZE_W'(head_r[q])
                  : RING_SIZE_W'(i_cq_head_val) + cq_size[q] - RING_SIZE_W'(head_r[q]);
      reach[q] = ahead_r[q] ? '0 : RING_SIZE_W'(unacked_r[q]) + RING_SIZE_W'(open[q]);
      ack_open[q] = !ahead_r[q] && open[q] && (distance[q] == RING_SIZE_W'(unacked_r[q]) + 1'b1);

      // A record written in the cycle of a CQ_HEAD write counts against the
      // new head
      if (head_hit[q]) begin
        unacked_nxt[q] = (ahead_r[q] || ack_open[q]) ? 3'd0
                       : unacked_r[q] - 3'(distance[q]) + 3'(written[q]);
        ahead_nxt[q] = (ahead_r[q] || ack_open[q]) && !written[q];
      end else begin
        unacked_nxt[q] = unacked_r[q] + 3'(written[q] && !ahead_r[q]);
        ahead_nxt[q]   = ahead_r[q] && !written[q];
      end

      // Arbitration rule, where a job whose record was acknowledged ahead of
      // its response still holds its entry but takes no room in the ring
      ring_used[q] = RING_SIZE_W'(unacked_r[q]) + RING_SIZE_W'(pending_r[q])
                   - RING_SIZE_W'(ahead_r[q]);
      room_rule[q] = (pending_r[q] < 2'd2) && (ring_used[q] + 1'b1 < cq_size[q]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      tail_r        <= '0;
      phase_r       <= '0;
      unacked_r     <= '0;
      pending_r     <= '0;
      issued_r      <= '0;
      failed_r      <= '0;
      ahead_r       <= '0;
      run_r         <= '0;
      age_r         <= '0;
      count_irq_r   <= '0;
      timer_irq_r   <= '0;
      any_unacked_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        count_irq_r[q]   <= (irq_count[q] != '0) && (RING_SIZE_W'(unacked_r[q]) >= irq_count[q]);
        timer_irq_r[q]   <= run_r[q] && (irq_timer[q] != '0) && (age_r[q] >= irq_timer[q]);
        any_unacked_r[q] <= unacked_r[q] != '0;

        if (issue && (int'(issue_q) == q)) begin
          issued_r[q] <= 1'b1;
        end else if (i_rec_done) begin
          issued_r[q] <= 1'b0;
        end

        if (i_ring_reset[q]) begin
          head_r[q]    <= '0;
          tail_r[q]    <= '0;
          phase_r[q]   <= 1'b1;
          unacked_r[q] <= '0;
          pending_r[q] <= '0;
          failed_r[q]  <= 1'b0;
          ahead_r[q]   <= 1'b0;
          run_r[q]     <= 1'b0;
          age_r[q]     <= '0;
        end else begin
          if (head_hit[q]) begin
            head_r[q] <= i_cq_head_val;
          end
          if (written[q]) begin
            tail_r[q] <= tail_inc[q];
            if (tail_inc[q] == '0) begin
              phase_r[q] <= ~phase_r[q];
            end
          end
          if (failed[q]) begin
            failed_r[q] <= 1'b1;
          end
          unacked_r[q] <= unacked_nxt[q];
          ahead_r[q]   <= ahead_nxt[q];

          // Jobs after a failed record write are dropped, which the ports do
          // not show, so the count stops there
          if (!failed_r[q]) begin
            pending_r[q] <= pending_r[q] + 2'(reserve[q]) - 2'(written[q] || failed[q]);
          end

          // Interrupt timer
          if (head_hit[q]) begin
            run_r[q] <= unacked_nxt[q] != '0;
            age_r[q] <= '0;
          end else if (written[q] && !ahead_r[q] && (unacked_r[q] == '0)) begin
            run_r[q] <= 1'b1;
            age_r[q] <= '0;
          end else if (run_r[q] && (age_r[q] != '1)) begin
            age_r[q] <= age_r[q] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit state read by the lemmas
  // ---------------------------------------------------------------------------
  logic         [          1:0]                                   rec_state;
  queue_id_t                                                      sel_q;
  logic                                                           sel;
  logic                                                           rec_held;
  dma_rec_cmd_t                                                   rec_held_cmd;
  record_t                                                        rec_held_record;
  logic         [   QUEUES-1:0]                                   oldest;
  logic         [   QUEUES-1:0]                                   alloc;
  logic         [   QUEUES-1:0][            1:0]                  busy;
  logic         [   QUEUES-1:0][            1:0]                  finished;
  logic         [   QUEUES-1:0][            2:0]                  busy_count;
  logic         [   QUEUES-1:0][RING_SIZE_W-1:0]                  tail_distance;
  logic         [   QUEUES-1:0][RING_SIZE_W-1:0]                  unit_unacked;
  ring_idx_t    [   QUEUES-1:0]                                   unit_head;
  ring_idx_t    [   QUEUES-1:0]                                   unit_tail;
  ring_idx_t    [   QUEUES-1:0]                                   unit_resv_next;
  ring_idx_t    [   QUEUES-1:0]                                   resv_expect;
  logic         [   QUEUES-1:0]                                   unit_phase;
  logic         [   QUEUES-1:0]                                   unit_drop;
  logic         [   QUEUES-1:0]                                   unit_ahead;
  logic         [   QUEUES-1:0]                                   timer_run;
  logic         [   QUEUES-1:0][    TIMER_W-1:0]                  timer;
  logic         [   QUEUES-1:0]                                   count_hit;
  logic         [   QUEUES-1:0]                                   timer_hit;
  logic         [NUM_THREADS:0]                                   slot_valid;
  queue_id_t    [NUM_THREADS:0]                                   slot_q;
  logic         [   QUEUES-1:0][            1:0][NUM_THREADS-1:0] holder;

  assign rec_state       = u_cmpl.rec_state_r;
  assign sel_q           = u_cmpl.sel_q_r;
  assign sel             = sel_q[0];
  assign rec_held        = u_cmpl.rec_valid_r;
  assign rec_held_cmd    = u_cmpl.rec_r;
  assign rec_held_record = record_t'(rec_held_cmd.data);
  assign oldest          = u_cmpl.retire_r;
  assign alloc           = u_cmpl.alloc_r;
  assign busy            = u_cmpl.busy_r;
  assign finished        = u_cmpl.done_r;
  assign unit_unacked    = u_cmpl.unacked;
  assign unit_head       = u_cmpl.head_r;
  assign unit_tail       = u_cmpl.tail_r;
  assign unit_resv_next  = u_cmpl.resv_next_r;
  assign unit_phase      = u_cmpl.phase_r;
  assign unit_drop       = u_cmpl.drop_r;
  assign unit_ahead      = u_cmpl.ahead_r;
  assign timer_run       = u_cmpl.timer_run_r;
  assign timer           = u_cmpl.timer_r;
  assign count_hit       = u_cmpl.count_hit_r;
  assign timer_hit       = u_cmpl.timer_hit_r;
  assign slot_valid      = u_cmpl.slot_valid_r;
  assign slot_q          = u_cmpl.slot_q_r;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic [RING_SIZE_W-1:0] sum;
      busy_count[q] = 3'(busy[q][0]) + 3'(busy[q][1]);
      tail_distance[q] = (tail_r[q] >= head_r[q])
                       ? RING_SIZE_W'(tail_r[q]) - RING_SIZE_W'(head_r[q])
                       : RING_SIZE_W'(tail_r[q]) + cq_size[q] - RING_SIZE_W'(head_r[q]);
      sum = RING_SIZE_W'(tail_r[q]) + RING_SIZE_W'(pending_r[q]) + 1'b1;
      if (sum >= cq_size[q]) sum = sum - cq_size[q];
      if (sum >= cq_size[q]) sum = sum - cq_size[q];
      resv_expect[q] = ring_idx_t'(sum);
      for (int e = 0; e < 2; e++) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          holder[q][e][t] = holding_r[t] && (int'(job_q_r[t]) == q) && (int'(job_entry_r[t]) == e);
        end
      end
    end
  end

  // Completion-buffer lemmas shared with ipk_qmgr_formal
  ipk_cmpl_lemmas u_lemmas (
      .drop(unit_drop),
      .*
  );

  // Ring sizes change only in reset or in the cycle after a ring reset
  logic [QUEUES-1:0][RING_SIZE_W-1:0] size_r;
  logic [QUEUES-1:0]                  ring_reset_r;

  always_ff @(posedge i_clk) begin
    size_r       <= cq_size;
    ring_reset_r <= i_ring_reset;
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment assumptions
  // ---------------------------------------------------------------------------
  // The same rules and properties run as concurrent SVA in fv_cmpl_sva, which
  // tb_fv_cmpl binds into this harness for the simulator.
  always_comb begin
    if (!started) assume (!i_rst_n);

    for (int q = 0; q < QUEUES; q++) begin
      assume (cq_size[q] >= 2 && cq_size[q] <= SIZE_MAX);
      if (rst_n_r && !ring_reset_r[q]) assume (cq_size[q] == size_r[q]);
      assume (!i_ring_reset[q] || !q_inflight[q]);
      assume (!(i_ring_reset[q] && reserve[q]));
    end

    assume (int'(i_reserve_q) < QUEUES);
    assume (int'(i_cq_head_q) < QUEUES);
    assume (!i_reserve_valid || (room[i_reserve_q[0]] && !holding_r[i_reserve_thread]));
    assume (!i_cq_head_wr || ({1'b0, i_cq_head_val} < cq_size[i_cq_head_q[0]]));
    assume (!i_cq_head_wr || (distance[i_cq_head_q[0]] <= reach[i_cq_head_q[0]]));
    assume (!i_rec_done || (issued_r != '0));
    assume (!i_rec_done || (i_rec_resp != RESP_EXOKAY));
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (i_status[t] <= ST_UNSUPPORTED
              || (i_status[t] >= ST_MALFORMED && i_status[t] <= ST_DMA_ERROR));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        // Count, timer and interrupt against the written, unacknowledged
        // records
        assert (unit_unacked[q] == RING_SIZE_W'(unacked_r[q]));
        assert (timer_run[q] == (unacked_r[q] != '0));
        assert (timer[q] == age_r[q]);
        assert (irq[q] == (count_irq_r[q] || timer_irq_r[q]));
        assert (!irq[q] || any_unacked_r[q]);

        // Room and ring capacity
        assert (failed_r[q] || (room[q] == room_rule[q]));
        assert (failed_r[q] || (ring_used[q] < cq_size[q]));
        assert (RING_SIZE_W'(unacked_r[q]) < cq_size[q]);
      end

      // Records go to the shadow's tail with its phase, one at a time
      assert (!issue || (issued_r == '0));
      assert (!issue || ((pending_r[issue_q] != '0) && !failed_r[issue_q]));
      assert (!issue || (rec.addr == cq_base[issue_q] + {48'd0, tail_r[issue_q], 4'd0}));
      assert (!issue || (record.phase == phase_r[issue_q]));
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        assert ((unit_head[q] == head_r[q]) && ({1'b0, head_r[q]} < cq_size[q]));
        assert ((unit_tail[q] == tail_r[q]) && ({1'b0, tail_r[q]} < cq_size[q]));
        assert (unit_phase[q] == phase_r[q]);
        assert (unit_drop[q] == failed_r[q]);
        assert (unit_ahead[q] == ahead_r[q]);
        assert ((count_hit[q] == count_irq_r[q]) && (timer_hit[q] == timer_irq_r[q]));
        assert (run_r[q] == (unacked_r[q] != '0));
        assert (!ahead_r[q] || (open[q] && (head_r[q] == tail_inc[q]) && (unacked_r[q] == '0)));
        assert (ahead_r[q] || (tail_distance[q] == RING_SIZE_W'(unacked_r[q])));
        assert (!(failed_r[q] && !ahead_r[q]) || (RING_SIZE_W'(unacked_r[q]) + 1'b1 < cq_size[q]));
        assert (pending_r[q] <= 2'd2);
        assert (failed_r[q] || ((busy_count[q] == 3'(pending_r[q])) && (unit_resv_next[q] == resv_expect[q])));
        assert (!issued_r[q] || ((pending_r[q] != '0) && !failed_r[q]));
        assert (issued_r[q] == ((rec_state == 2'd3) && (int'(sel) == q)));
      end
      assert (!(issued_r[0] && issued_r[1]));
      assert ((rec_state != 2'd2)
              || ((rec_held_cmd.addr == cq_base[sel] + {48'd0, tail_r[sel], 4'd0})
                  && (rec_held_record.phase == phase_r[sel])));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic [QUEUES-1:0][2:0] records_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!i_rst_n || i_ring_reset[q]) begin
        records_r[q] <= '0;
      end else if (written[q] && (records_r[q] != '1)) begin
        records_r[q] <= records_r[q] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      cover (ahead_r[0] && written[0]);
      cover (ahead_r[1] && failed[1]);
      cover (failed_r[0] && ack_open[0] && head_hit[0]);
      cover (head_hit[0] && written[0] && ack_open[0]);
      cover (irq[0] && timer_irq_r[0] && (cq_size[0] == 2) && (tail_r[0] == '0) && phase_r[0]);
      cover (irq[1] && count_irq_r[1] && (unacked_r[1] == 3'd3));
      cover (ahead_r[0] && (pending_r[0] == 2'd2) && (cq_size[0] == 3));
      cover ((cq_size[0] == 2) && written[0] && ahead_r[0] && (records_r[0] == 3'd3));
    end
  end
`endif

endmodule
