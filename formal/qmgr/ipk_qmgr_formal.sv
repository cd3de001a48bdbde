// =============================================================================
// ipk_qmgr_formal.sv : job ordering proof harness for two queues
// =============================================================================

module ipk_qmgr_formal
  import ipk_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_hold_decisions,
    input logic      [NUM_THREADS-1:0] i_req,
    input logic      [NUM_THREADS-1:0] i_finish,
    input status_e   [NUM_THREADS-1:0] i_status,
    input logic      [RING_SIZE_W-1:0] i_sq_size_0,
    input logic      [RING_SIZE_W-1:0] i_sq_size_1,
    input logic      [RING_SIZE_W-1:0] i_cq_size_0,
    input logic      [RING_SIZE_W-1:0] i_cq_size_1,
    input logic      [            7:0] i_weight_0,
    input logic      [            7:0] i_weight_1,
    input logic                        i_enable_wr,
    input queue_id_t                   i_enable_q,
    input logic                        i_enable_val,
    input logic                        i_sq_tail_wr,
    input queue_id_t                   i_sq_tail_q,
    input ring_idx_t                   i_sq_tail_val,
    input logic                        i_tag_wr,
    input queue_id_t                   i_tag_q,
    input logic                        i_cq_head_wr,
    input queue_id_t                   i_cq_head_q,
    input ring_idx_t                   i_cq_head_val,
    input logic                        i_rec_ready,
    input logic                        i_rec_done,
    input logic      [            1:0] i_rec_resp
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned SIZE_MAX = 4;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic         [NUM_THREADS-1:0]                  job_req;
  logic         [NUM_THREADS-1:0]                  grant_valid;
  job_grant_t   [NUM_THREADS-1:0]                  grant;
  logic         [     QUEUES-1:0][     AXI_AW-1:0] sq_base;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0] sq_size;
  logic         [     QUEUES-1:0][            7:0] weight;
  owner_tag_t   [     QUEUES-1:0]                  owner_tag;
  logic         [     QUEUES-1:0][     AXI_AW-1:0] cq_base;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0] cq_size;
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0] irq_count;
  logic         [     QUEUES-1:0][           23:0] irq_timer;
  queue_state_e [     QUEUES-1:0]                  q_state;
  ring_idx_t    [     QUEUES-1:0]                  sq_head;
  ring_idx_t    [     QUEUES-1:0]                  sq_tail;
  status_e      [     QUEUES-1:0]                  q_err_code;
  ring_idx_t    [     QUEUES-1:0]                  q_err_index;
  logic         [     QUEUES-1:0]                  q_err_valid;
  logic         [     QUEUES-1:0]                  q_idle;
  logic                                            reserve_valid;
  queue_id_t                                       reserve_q;
  logic         [     QUEUES-1:0]                  ring_reset;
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
  ring_idx_t    [     QUEUES-1:0]                  cq_head;
  ring_idx_t    [     QUEUES-1:0]                  cq_tail;
  logic         [     QUEUES-1:0]                  cq_phase;
  cycles_t      [     QUEUES-1:0]                  job_count;
  cycles_t      [     QUEUES-1:0]                  err_count;
  cycles_t      [     QUEUES-1:0]                  drop_count;
  logic         [     QUEUES-1:0]                  irq;

  assign sq_base   = {64'h0000_0000_0002_0000, 64'h0000_0000_0001_0000};
  assign cq_base   = {64'h0000_0000_0020_0000, 64'h0000_0000_0010_0000};
  assign sq_size   = {i_sq_size_1, i_sq_size_0};
  assign cq_size   = {i_cq_size_1, i_cq_size_0};
  assign weight    = {i_weight_1, i_weight_0};
  assign owner_tag = {16'hB0B1, 16'hA0A1};
  assign irq_count = '0;
  assign irq_timer = '0;

  ipk_qmgr #(
      .QUEUES(QUEUES)
  ) u_qmgr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hold_decisions (i_hold_decisions),
      .i_job_req        (job_req),
      .o_job_grant_valid(grant_valid),
      .o_job_grant      (grant),
      .i_sq_base        (sq_base),
      .i_sq_size        (sq_size),
      .i_weight         (weight),
      .i_owner_tag      (owner_tag),
      .i_enable_wr      (i_enable_wr),
      .i_enable_q       (i_enable_q),
      .i_enable_val     (i_enable_val),
      .i_sq_tail_wr     (i_sq_tail_wr),
      .i_sq_tail_q      (i_sq_tail_q),
      .i_sq_tail_val    (i_sq_tail_val),
      .i_tag_wr         (i_tag_wr),
      .i_tag_q          (i_tag_q),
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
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

  always_ff @(posedge i_clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Threads
  // ---------------------------------------------------------------------------
  logic       [NUM_THREADS-1:0] holding_r;
  job_grant_t [NUM_THREADS-1:0] job_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      job_req[t]         = i_req[t] && !holding_r[t];
      done_valid[t]      = holding_r[t] && i_finish[t];
      done[t]            = '0;
      done[t].queue      = job_r[t].queue;
      done[t].cbuf_entry = job_r[t].cbuf_entry;
      done[t].sq_index   = job_r[t].sq_index;
      done[t].status     = i_status[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holding_r <= '0;
      job_r     <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (grant_valid[t]) begin
          holding_r[t] <= 1'b1;
          job_r[t]     <= grant[t];
        end else if (done_valid[t] && done_ready[t]) begin
          holding_r[t] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record channel
  // ---------------------------------------------------------------------------
  logic rec_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_out_r <= 1'b0;
    end else if (rec_valid && i_rec_ready) begin
      rec_out_r <= 1'b1;
    end else if (i_rec_done) begin
      rec_out_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of reservations in order
  // ---------------------------------------------------------------------------
  // Each queue keeps the ring indices of its reserved jobs, oldest first, and
  // the SQ head it expects the next grant to take. A retirement is taken from
  // the completion unit's retire strobe, and the counters must show it one
  // cycle later.
  logic      [QUEUES-1:0][2:0] count_r;
  ring_idx_t [QUEUES-1:0][1:0] index_r;
  ring_idx_t [QUEUES-1:0]      expect_head_r;
  cycles_t   [QUEUES-1:0]      job_count_r;
  logic      [QUEUES-1:0]      retire;
  logic      [QUEUES-1:0]      retired_r;
  logic      [QUEUES-1:0]      reserve;
  record_t                     record;
  logic                        rec_q;

  assign record = record_t'(rec.data);
  assign rec_q  = rec.addr[21];

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      retire[q]  = u_cmpl.retire_valid && (int'(u_cmpl.sel_q_r) == q);
      reserve[q] = reserve_valid && (int'(reserve_q) == q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      index_r       <= '0;
      expect_head_r <= '0;
      job_count_r   <= '0;
      retired_r     <= '0;
    end else begin
      job_count_r <= job_count;
      retired_r   <= retire;
      for (int q = 0; q < QUEUES; q++) begin
        case ({
          reserve[q], retire[q]
        })
          2'b10: begin
            index_r[q][count_r[q][0]] <= grant[0].sq_index;
            count_r[q]                <= count_r[q] + 1'b1;
          end
          2'b01: begin
            index_r[q][0] <= index_r[q][1];
            count_r[q]    <= count_r[q] - 1'b1;
          end
          2'b11: begin
            index_r[q][0] <= (count_r[q] == 3'd1) ? grant[0].sq_index : index_r[q][1];
            index_r[q][1] <= grant[0].sq_index;
          end
          default: ;
        endcase
        if (ring_reset[q]) begin
          expect_head_r[q] <= '0;
        end else if (reserve[q]) begin
          expect_head_r[q] <= ({1'b0, expect_head_r[q]} + 1'b1 == sq_size[q]) ? '0
                            : expect_head_r[q] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit state read by the lemmas
  // ---------------------------------------------------------------------------
  logic         [   QUEUES-1:0]      err_pending;
  logic         [   QUEUES-1:0]      alloc;
  ring_idx_t    [   QUEUES-1:0][1:0] entry_index;
  logic                              decide_valid;
  queue_id_t                         decide_q;
  logic                              decide_valid_2;
  queue_id_t                         decide_q_2;
  logic         [   QUEUES-1:0]      elig;
  logic         [NUM_THREADS:0]      slot_valid;
  queue_id_t    [NUM_THREADS:0]      slot_q;
  queue_id_t                         sel_q;
  logic         [          1:0]      rec_state;
  logic                              rec_held;
  logic         [   QUEUES-1:0]      drop;
  dma_rec_cmd_t                      rec_held_cmd;

  assign err_pending    = u_cmpl.err_pending;
  assign alloc          = u_cmpl.alloc_r;
  assign entry_index    = u_cmpl.entry_index_r;
  assign decide_valid   = u_qmgr.decide_valid_r;
  assign decide_q       = u_qmgr.decide_q_r;
  assign decide_valid_2 = u_qmgr.decide_valid_rr;
  assign decide_q_2     = u_qmgr.decide_q_rr;
  assign elig           = u_qmgr.elig_r;
  assign slot_valid     = u_cmpl.slot_valid_r;
  assign slot_q         = u_cmpl.slot_q_r;
  assign sel_q          = u_cmpl.sel_q_r;
  assign rec_state      = u_cmpl.rec_state_r;
  assign rec_held       = u_cmpl.rec_valid_r;
  assign drop           = u_cmpl.drop_r;
  assign rec_held_cmd   = u_cmpl.rec_r;

  // Completion buffer as the shadow sees it
  logic      [QUEUES-1:0]                       oldest;
  logic      [QUEUES-1:0][1:0]                  busy;
  logic      [QUEUES-1:0][1:0]                  finished;
  ring_idx_t [QUEUES-1:0][1:0]                  expect_index;
  logic      [QUEUES-1:0][1:0][NUM_THREADS-1:0] holder;
  logic                                         sel;

  assign sel = sel_q[0];

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      oldest[q]   = u_cmpl.retire_r[q];
      busy[q]     = u_cmpl.busy_r[q];
      finished[q] = u_cmpl.done_r[q];
      for (int e = 0; e < 2; e++) begin
        expect_index[q][e] = (e == int'(oldest[q])) ? index_r[q][0] : index_r[q][1];
        for (int t = 0; t < NUM_THREADS; t++) begin
          holder[q][e][t] = holding_r[t] && (int'(job_r[t].queue) == q)
                         && (int'(job_r[t].cbuf_entry) == e);
        end
      end
    end
  end

  // Completion-buffer lemmas shared with ipk_cmpl_formal
  ipk_cmpl_lemmas u_lemmas (.*);

  // Ring sizes change only while both queues are disabled
  logic [3:0][RING_SIZE_W-1:0] sizes_r;
  logic [1:0][            7:0] weights_r;

  always_ff @(posedge i_clk) begin
    sizes_r   <= {i_cq_size_1, i_cq_size_0, i_sq_size_1, i_sq_size_0};
    weights_r <= {i_weight_1, i_weight_0};
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment assumptions
  // ---------------------------------------------------------------------------
  // The same rules and properties run as concurrent SVA in fv_qmgr_sva, which
  // tb_fv_qmgr binds into this harness for the simulator.
  always_comb begin
    if (!started) assume (!i_rst_n);

    // Small rings and weights
    assume (i_sq_size_0 >= 2 && i_sq_size_0 <= SIZE_MAX);
    assume (i_sq_size_1 >= 2 && i_sq_size_1 <= SIZE_MAX);
    assume (i_cq_size_0 >= 2 && i_cq_size_0 <= SIZE_MAX);
    assume (i_cq_size_1 >= 2 && i_cq_size_1 <= SIZE_MAX);
    assume (i_weight_0 >= 1 && i_weight_0 <= 3);
    assume (i_weight_1 >= 1 && i_weight_1 <= 3);

    // Register port rules
    assume (int'(i_enable_q) < QUEUES);
    assume (int'(i_sq_tail_q) < QUEUES);
    assume (int'(i_tag_q) < QUEUES);
    assume (int'(i_cq_head_q) < QUEUES);
    assume (!i_sq_tail_wr || ({1'b0, i_sq_tail_val} < sq_size[i_sq_tail_q]));
    assume (!i_cq_head_wr || ({1'b0, i_cq_head_val} < cq_size[i_cq_head_q]));
    assume (!i_tag_wr || q_idle[i_tag_q]);

    // One record in flight, answered only after it was taken
    assume (!i_rec_done || rec_out_r);
  end

  always_comb begin
    if (started && i_rst_n && !(q_idle[0] && q_idle[1])) begin
      assume (sizes_r == {i_cq_size_1, i_cq_size_0, i_sq_size_1, i_sq_size_0});
      assume (weights_r == {i_weight_1, i_weight_0});
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        // Every reservation is held until it retires once, at most two are
        // held, and the counters show every retirement
        assert (count_r[q] <= 3'd2);
        assert (!retire[q] || (count_r[q] != '0));
        assert (q_inflight[q] == ((count_r[q] != '0) || err_pending[q]));
        assert (job_count[q] == job_count_r[q] + {31'd0, retired_r[q]});

        // Grants follow the ring without skipping or repeating an index
        assert (!reserve[q] || (grant[0].sq_index == expect_head_r[q]));
        assert (!reserve[q] || (q_state[q] == QS_ACTIVE));
        assert (sq_head[q] == expect_head_r[q]);

        // A disabled queue holds no job, so a ring reset never meets one
        assert ((q_state[q] != QS_DISABLED) || !q_inflight[q]);
        assert (!ring_reset[q] || !q_inflight[q]);
      end

      // A grant goes to one thread and reserves for its own queue
      assert (!(grant_valid[0] && grant_valid[1]));
      assert (reserve_valid == (grant_valid != '0));

      // Records leave in reservation order
      assert (!(rec_valid && i_rec_ready) || (count_r[rec_q] != '0));
      assert (!(rec_valid && i_rec_ready) || (record.sq_index == 16'(index_r[rec_q][0])));
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // These tie the shadow to the completion buffer, the threads and the record
  // pipeline, so that induction closes. Each is proved like the properties,
  // and those that hold without the queue manager stand in ipk_cmpl_lemmas.
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        assert (count_r[q] == {2'b00, busy[q][0]} + {2'b00, busy[q][1]});
        for (int e = 0; e < 2; e++) begin
          assert (!finished[q][e] || (entry_index[q][e] == expect_index[q][e]));
          for (int t = 0; t < NUM_THREADS; t++) begin
            assert (!holder[q][e][t] || (job_r[t].sq_index == expect_index[q][e]));
          end
        end
        assert (!(decide_valid && (int'(decide_q) == q)) || !busy[q][alloc[q]]);
        assert (!(decide_valid && (int'(decide_q) == q))
                || !(decide_valid_2 && (int'(decide_q_2) == q)));
        assert (!(elig[q] && !(decide_valid_2 && (int'(decide_q_2) == q))) || !busy[q][alloc[q]]);
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        assert (!holding_r[t] || (int'(job_r[t].queue) < QUEUES));
      end
      for (int s = 0; s < NUM_THREADS + 1; s++) begin
        assert (!slot_valid[s] || (q_state[slot_q[s][0]] != QS_DISABLED));
      end
      assert (int'(decide_q) < QUEUES);
      assert (int'(decide_q_2) < QUEUES);
      assert ((rec_state == 2'd3) == rec_out_r);
      assert ((rec_state != 2'd2)
              || ((rec_held_cmd.addr[21] == sel)
                  && (rec_held_cmd.data[15:0] == 16'(entry_index[sel][oldest[sel]]))));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      cover (count_r[0] == 3'd2 && count_r[1] == 3'd2);
      cover (rec_valid && i_rec_ready && rec_q && (index_r[1][0] == 2'd3));
      cover (drop_count[0] != '0);
      cover (q_state[1] == QS_ERROR && q_err_code[1] == ST_WRITE_ERROR);
      cover (q_state[0] == QS_DRAINING && q_inflight[0]);
      cover (q_state[0] == QS_DRAINING && err_pending[0] && (count_r[0] == '0));
    end
  end
`endif

endmodule
