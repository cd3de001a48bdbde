// =============================================================================
// ipk_cmpl.sv : completion buffer, ordered records, counters, interrupts
// =============================================================================

module ipk_cmpl
  import ipk_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Queue manager
    input  logic                   i_reserve_valid,
    input  queue_id_t              i_reserve_q,
    input  logic      [QUEUES-1:0] i_ring_reset,
    output logic      [QUEUES-1:0] o_room,
    output logic      [QUEUES-1:0] o_next_entry,
    output logic      [QUEUES-1:0] o_q_inflight,
    output logic                   o_qerr_valid,
    output queue_id_t              o_qerr_q,
    output status_e                o_qerr_code,
    output ring_idx_t              o_qerr_index,

    // Threads
    input  logic      [NUM_THREADS-1:0] i_done_valid,
    output logic      [NUM_THREADS-1:0] o_done_ready,
    input  job_done_t [NUM_THREADS-1:0] i_done,

    // Record channel
    output logic               o_rec_valid,
    input  logic               i_rec_ready,
    output dma_rec_cmd_t       o_rec,
    input  logic               i_rec_done,
    input  logic         [1:0] i_rec_resp,

    // Host registers
    input  logic      [QUEUES-1:0][     AXI_AW-1:0] i_cq_base,
    input  logic      [QUEUES-1:0][RING_SIZE_W-1:0] i_cq_size,
    input  logic      [QUEUES-1:0][RING_SIZE_W-1:0] i_irq_count,
    input  logic      [QUEUES-1:0][           23:0] i_irq_timer,
    input  logic                                    i_cq_head_wr,
    input  queue_id_t                               i_cq_head_q,
    input  ring_idx_t                               i_cq_head_val,
    output ring_idx_t [QUEUES-1:0]                  o_cq_head,
    output ring_idx_t [QUEUES-1:0]                  o_cq_tail,
    output logic      [QUEUES-1:0]                  o_cq_phase,
    output cycles_t   [QUEUES-1:0]                  o_job_count,
    output cycles_t   [QUEUES-1:0]                  o_err_count,
    output cycles_t   [QUEUES-1:0]                  o_drop_count,
    output logic      [QUEUES-1:0]                  o_irq
);

  localparam int unsigned ENTRIES = CBUF_PER_QUEUE;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned REC_SHIFT = 4;
  localparam int unsigned ERR_SLOTS = NUM_THREADS + 1;
  localparam int unsigned WR_SLOT = NUM_THREADS;

  typedef enum logic [1:0] {
    REC_IDLE  = 2'd0,
    REC_BUILD = 2'd1,
    REC_SEND  = 2'd2,
    REC_WAIT  = 2'd3
  } rec_state_e;

  // ---------------------------------------------------------------------------
  // Completion buffer
  // ---------------------------------------------------------------------------
  logic         [     QUEUES-1:0]                        alloc_r;
  logic         [     QUEUES-1:0]                        retire_r;
  logic         [     QUEUES-1:0][    ENTRIES-1:0]       busy_r;
  logic         [     QUEUES-1:0][    ENTRIES-1:0]       done_r;
  ring_idx_t    [     QUEUES-1:0][    ENTRIES-1:0]       entry_index_r;
  status_e      [     QUEUES-1:0][    ENTRIES-1:0]       entry_status_r;
  logic         [     QUEUES-1:0][    ENTRIES-1:0][15:0] entry_bytes_r;
  cycles_t      [     QUEUES-1:0][    ENTRIES-1:0]       entry_exec_r;
  cycles_t      [     QUEUES-1:0][    ENTRIES-1:0]       entry_total_r;

  // ---------------------------------------------------------------------------
  // Completion rings
  // ---------------------------------------------------------------------------
  ring_idx_t    [     QUEUES-1:0]                        head_r;
  ring_idx_t    [     QUEUES-1:0]                        tail_r;
  ring_idx_t    [     QUEUES-1:0]                        resv_next_r;
  ring_idx_t    [     QUEUES-1:0]                        tail_inc;
  ring_idx_t    [     QUEUES-1:0]                        resv_next_inc;
  logic         [     QUEUES-1:0]                        phase_r;
  logic         [     QUEUES-1:0]                        drop_r;
  cycles_t      [     QUEUES-1:0]                        job_count_r;
  cycles_t      [     QUEUES-1:0]                        err_count_r;
  cycles_t      [     QUEUES-1:0]                        drop_count_r;

  // ---------------------------------------------------------------------------
  // Record pipeline
  // ---------------------------------------------------------------------------
  rec_state_e                                            rec_state_r;
  queue_id_t                                             sel_q_r;
  queue_id_t                                             last_q_r;
  logic                                                  rec_valid_r;
  dma_rec_cmd_t                                          rec_r;
  logic         [     QUEUES-1:0]                        ready;
  logic                                                  found_above;
  queue_id_t                                             pick_above;
  logic                                                  found_any;
  queue_id_t                                             pick_any;
  logic                                                  pick_valid;
  queue_id_t                                             pick_q;

  logic                                                  sel_entry;
  logic                                                  rec_error;
  logic                                                  retire_valid;
  logic                                                  retire_drop;
  logic                                                  retire_failed;
  logic                                                  retire_written;
  status_e                                               retire_status;
  record_t                                               record;

  // ---------------------------------------------------------------------------
  // Queue error slots
  // ---------------------------------------------------------------------------
  // One slot per thread and one for failed record writes. A thread's
  // hand-over is held off while its slot is full.
  logic         [  ERR_SLOTS-1:0]                        slot_valid_r;
  logic         [  ERR_SLOTS-1:0]                        slot_valid_nxt;
  queue_id_t    [  ERR_SLOTS-1:0]                        slot_q_r;
  status_e      [  ERR_SLOTS-1:0]                        slot_code_r;
  ring_idx_t    [  ERR_SLOTS-1:0]                        slot_index_r;
  logic         [  ERR_SLOTS-1:0]                        slot_take;
  logic         [NUM_THREADS-1:0]                        done_ready_r;
  logic         [NUM_THREADS-1:0]                        done_accept;
  logic         [     QUEUES-1:0]                        err_pending;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic         [     QUEUES-1:0][RING_SIZE_W-1:0]       unacked;
  logic         [     QUEUES-1:0]                        rec_issued;
  logic         [     QUEUES-1:0]                        ack_ahead;
  logic         [     QUEUES-1:0]                        ahead_r;
  logic         [     QUEUES-1:0]                        timer_run_r;
  logic         [     QUEUES-1:0][    TIMER_W-1:0]       timer_r;
  logic         [     QUEUES-1:0]                        head_hit;
  logic         [     QUEUES-1:0]                        record_hit;
  logic         [     QUEUES-1:0]                        left_unacked;
  logic         [     QUEUES-1:0]                        count_hit_r;
  logic         [     QUEUES-1:0]                        timer_hit_r;

  // ---------------------------------------------------------------------------
  // Ring arithmetic
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic [RING_SIZE_W-1:0] diff;
      tail_inc[q] = ({1'b0, tail_r[q]} + 1'b1 == i_cq_size[q]) ? '0 : tail_r[q] + 1'b1;
      resv_next_inc[q] = ({1'b0, resv_next_r[q]} + 1'b1 == i_cq_size[q]) ? '0
                       : resv_next_r[q] + 1'b1;
      diff = {1'b0, tail_r[q]} - {1'b0, head_r[q]};
      if (ahead_r[q]) begin
        unacked[q] = '0;
      end else begin
        unacked[q] = diff[RING_SIZE_W-1] ? diff + i_cq_size[q] : diff;
      end
      o_room[q] = !busy_r[q][alloc_r[q]] && (resv_next_r[q] != head_r[q]);
      o_next_entry[q] = alloc_r[q];
      o_q_inflight[q] = (|busy_r[q]) || err_pending[q];
      ready[q] = busy_r[q][retire_r[q]] && done_r[q][retire_r[q]];
    end
  end

  // ---------------------------------------------------------------------------
  // Record queue choice
  // ---------------------------------------------------------------------------
  always_comb begin
    found_above = 1'b0;
    pick_above  = '0;
    found_any   = 1'b0;
    pick_any    = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (!found_above && ready[q] && (q > int'(last_q_r))) begin
        found_above = 1'b1;
        pick_above  = queue_id_t'(q);
      end
      if (!found_any && ready[q]) begin
        found_any = 1'b1;
        pick_any  = queue_id_t'(q);
      end
    end
  end

  assign pick_valid     = found_any && !slot_valid_r[WR_SLOT];
  assign pick_q         = found_above ? pick_above : pick_any;

  // ---------------------------------------------------------------------------
  // Record build and retire
  // ---------------------------------------------------------------------------
  assign sel_entry      = retire_r[sel_q_r];
  assign retire_status  = entry_status_r[sel_q_r][sel_entry];
  assign retire_drop    = (rec_state_r == REC_BUILD) && drop_r[sel_q_r];
  assign rec_error      = (i_rec_resp == RESP_SLVERR) || (i_rec_resp == RESP_DECERR);
  assign retire_failed  = (rec_state_r == REC_WAIT) && i_rec_done && rec_error;
  assign retire_written = (rec_state_r == REC_WAIT) && i_rec_done && !rec_error;
  assign retire_valid   = retire_drop || retire_failed || retire_written;

  always_comb begin
    record              = '0;
    record.phase        = phase_r[sel_q_r];
    record.result_bytes = entry_bytes_r[sel_q_r][sel_entry];
    record.exec_cycles  = entry_exec_r[sel_q_r][sel_entry];
    record.total_cycles = entry_total_r[sel_q_r][sel_entry];
    record.status       = retire_status;
    record.sq_index     = 16'(entry_index_r[sel_q_r][sel_entry]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_state_r <= REC_IDLE;
      sel_q_r     <= '0;
      last_q_r    <= queue_id_t'(QUEUES - 1);
      rec_valid_r <= 1'b0;
      rec_r       <= '0;
    end else begin
      case (rec_state_r)
        REC_IDLE: begin
          if (pick_valid) begin
            sel_q_r     <= pick_q;
            last_q_r    <= pick_q;
            rec_state_r <= REC_BUILD;
          end
        end
        REC_BUILD: begin
          if (drop_r[sel_q_r]) begin
            rec_state_r <= REC_IDLE;
          end else begin
            rec_r.addr  <= i_cq_base[sel_q_r] + {{(AXI_AW - RING_IDX_W - REC_SHIFT) {1'b0}},
                                                  tail_r[sel_q_r], {REC_SHIFT{1'b0}}};
            rec_r.data <= record;
            rec_valid_r <= 1'b1;
            rec_state_r <= REC_SEND;
          end
        end
        REC_SEND: begin
          if (i_rec_ready) begin
            rec_valid_r <= 1'b0;
            rec_state_r <= REC_WAIT;
          end
        end
        REC_WAIT: begin
          if (i_rec_done) begin
            rec_state_r <= REC_IDLE;
          end
        end
      endcase
    end
  end

  // Valid, ready and interrupt outputs are forced low while the reset is
  // asserted, including its first cycle, before the flops have been cleared.
  assign o_rec_valid = rec_valid_r && i_rst_n;
  assign o_rec       = rec_r;

  // ---------------------------------------------------------------------------
  // Buffer entries
  // ---------------------------------------------------------------------------
  assign done_accept = i_done_valid & done_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r  <= '0;
      retire_r <= '0;
      busy_r   <= '0;
      done_r   <= '0;
    end else begin
      if (i_reserve_valid) begin
        busy_r[i_reserve_q][alloc_r[i_reserve_q]] <= 1'b1;
        done_r[i_reserve_q][alloc_r[i_reserve_q]] <= 1'b0;
        alloc_r[i_reserve_q]                      <= ~alloc_r[i_reserve_q];
      end

      for (int t = 0; t < NUM_THREADS; t++) begin
        if (done_accept[t]) begin
          done_r[i_done[t].queue][i_done[t].cbuf_entry] <= 1'b1;
        end
      end

      if (retire_valid) begin
        busy_r[sel_q_r][sel_entry] <= 1'b0;
        done_r[sel_q_r][sel_entry] <= 1'b0;
        retire_r[sel_q_r]          <= ~retire_r[sel_q_r];
      end
    end
  end

  // Job results carry no control state and need no reset.
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (done_accept[t]) begin
        entry_index_r[i_done[t].queue][i_done[t].cbuf_entry]  <= i_done[t].sq_index;
        entry_status_r[i_done[t].queue][i_done[t].cbuf_entry] <= i_done[t].status;
        entry_bytes_r[i_done[t].queue][i_done[t].cbuf_entry]  <= i_done[t].result_bytes;
        entry_exec_r[i_done[t].queue][i_done[t].cbuf_entry]   <= i_done[t].exec_cycles;
        entry_total_r[i_done[t].queue][i_done[t].cbuf_entry]  <= i_done[t].total_cycles;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring pointers and counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      tail_r       <= '0;
      resv_next_r  <= {QUEUES{ring_idx_t'(1)}};
      phase_r      <= '0;
      drop_r       <= '0;
      job_count_r  <= '0;
      err_count_r  <= '0;
      drop_count_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (i_ring_reset[q]) begin
          head_r[q]      <= '0;
          tail_r[q]      <= '0;
          resv_next_r[q] <= ring_idx_t'(1);
          phase_r[q]     <= 1'b1;
          drop_r[q]      <= 1'b0;
        end else begin
          if (i_cq_head_wr && (int'(i_cq_head_q) == q)) begin
            head_r[q] <= i_cq_head_val;
          end
          if (i_reserve_valid && (int'(i_reserve_q) == q)) begin
            resv_next_r[q] <= resv_next_inc[q];
          end
          if (retire_written && (int'(sel_q_r) == q)) begin
            tail_r[q] <= tail_inc[q];
            if (tail_inc[q] == '0) begin
              phase_r[q] <= ~phase_r[q];
            end
          end
          if (retire_failed && (int'(sel_q_r) == q)) begin
            drop_r[q] <= 1'b1;
          end
        end
      end

      // Dropped records count as retired jobs as well
      if (retire_valid) begin
        job_count_r[sel_q_r] <= job_count_r[sel_q_r] + 1'b1;
        if (retire_status != ST_OK) begin
          err_count_r[sel_q_r] <= err_count_r[sel_q_r] + 1'b1;
        end
        if (retire_drop) begin
          drop_count_r[sel_q_r] <= drop_count_r[sel_q_r] + 1'b1;
        end
      end
    end
  end

  assign o_cq_head    = head_r;
  assign o_cq_tail    = tail_r;
  assign o_cq_phase   = phase_r;
  assign o_job_count  = job_count_r;
  assign o_err_count  = err_count_r;
  assign o_drop_count = drop_count_r;

  // ---------------------------------------------------------------------------
  // Queue errors
  // ---------------------------------------------------------------------------
  // A queue counts as in flight until its error has been reported, because
  // a report waiting behind others would otherwise reach a queue that has
  // already drained to DISABLED, or been enabled again.
  always_comb begin
    err_pending = '0;
    for (int s = 0; s < ERR_SLOTS; s++) begin
      if (slot_valid_r[s]) begin
        err_pending[slot_q_r[s]] = 1'b1;
      end
    end
  end

  always_comb begin
    logic taken;
    taken     = 1'b0;
    slot_take = '0;
    for (int s = 0; s < ERR_SLOTS; s++) begin
      if (!taken && slot_valid_r[s]) begin
        taken        = 1'b1;
        slot_take[s] = 1'b1;
      end
    end
  end

  always_comb begin
    o_qerr_valid = 1'b0;
    o_qerr_q     = '0;
    o_qerr_code  = ST_OK;
    o_qerr_index = '0;
    for (int s = 0; s < ERR_SLOTS; s++) begin
      if (slot_take[s]) begin
        o_qerr_valid = i_rst_n;
        o_qerr_q     = slot_q_r[s];
        o_qerr_code  = slot_code_r[s];
        o_qerr_index = slot_index_r[s];
      end
    end
  end

  always_comb begin
    slot_valid_nxt = slot_valid_r & ~slot_take;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (done_accept[t] && status_is_queue_error(i_done[t].status)) begin
        slot_valid_nxt[t] = 1'b1;
      end
    end
    if (retire_failed) begin
      slot_valid_nxt[WR_SLOT] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_q_r     <= '0;
      slot_code_r  <= {ERR_SLOTS{ST_OK}};
      slot_index_r <= '0;
      done_ready_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
      done_ready_r <= ~slot_valid_nxt[NUM_THREADS-1:0];
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (done_accept[t]) begin
          slot_q_r[t]     <= i_done[t].queue;
          slot_code_r[t]  <= i_done[t].status;
          slot_index_r[t] <= i_done[t].sq_index;
        end
      end
      if (retire_failed) begin
        slot_q_r[WR_SLOT]     <= sel_q_r;
        slot_code_r[WR_SLOT]  <= ST_WRITE_ERROR;
        slot_index_r[WR_SLOT] <= tail_r[sel_q_r];
      end
    end
  end

  assign o_done_ready = done_ready_r & {NUM_THREADS{i_rst_n}};

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  // A record written in the cycle of a CQ_HEAD write counts against the new
  // head, so the tail it leaves decides whether the timer restarts or stops.
  // A driver polling the phase can also write CQ_HEAD one past a record whose
  // write response has not returned yet, or past a record whose write failed.
  // That head acknowledges the record (ahead_r) instead of leaving CQ_SIZE - 1
  // records unacknowledged, and the record's response then starts no timer.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      head_hit[q] = i_cq_head_wr && (int'(i_cq_head_q) == q);
      record_hit[q] = retire_written && (int'(sel_q_r) == q);
      rec_issued[q] = (rec_state_r == REC_SEND || rec_state_r == REC_WAIT) && (int'(sel_q_r) == q);
      ack_ahead[q]  = !record_hit[q] && (rec_issued[q] || drop_r[q])
                    && (i_cq_head_val == tail_inc[q]);
      if (record_hit[q]) begin
        left_unacked[q] = i_cq_head_val != tail_inc[q];
      end else begin
        left_unacked[q] = (i_cq_head_val != tail_r[q]) && !ack_ahead[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_run_r <= '0;
      timer_r     <= '0;
      count_hit_r <= '0;
      timer_hit_r <= '0;
      ahead_r     <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        count_hit_r[q] <= (i_irq_count[q] != '0) && (unacked[q] >= i_irq_count[q]);
        timer_hit_r[q] <= timer_run_r[q] && (i_irq_timer[q] != '0)
                          && (timer_r[q] >= i_irq_timer[q]);

        if (i_ring_reset[q]) begin
          ahead_r[q] <= 1'b0;
        end else if (head_hit[q]) begin
          ahead_r[q] <= ack_ahead[q];
        end else if (record_hit[q]) begin
          ahead_r[q] <= 1'b0;
        end

        if (i_ring_reset[q]) begin
          timer_run_r[q] <= 1'b0;
          timer_r[q]     <= '0;
        end else if (head_hit[q]) begin
          timer_run_r[q] <= left_unacked[q];
          timer_r[q]     <= '0;
        end else if (record_hit[q] && !timer_run_r[q] && !ahead_r[q]) begin
          timer_run_r[q] <= 1'b1;
          timer_r[q]     <= '0;
        end else if (timer_run_r[q] && (timer_r[q] != '1)) begin
          timer_r[q] <= timer_r[q] + 1'b1;
        end
      end
    end
  end

  assign o_irq = (count_hit_r | timer_hit_r) & {QUEUES{i_rst_n}};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reservation order shadow
  logic [QUEUES-1:0][        7:0]      shadow_reserved_r;
  logic [QUEUES-1:0][        7:0]      shadow_retired_r;
  logic [QUEUES-1:0][ENTRIES-1:0][7:0] shadow_seq_r;
  logic [QUEUES-1:0][        7:0]      shadow_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_reserved_r <= '0;
      shadow_retired_r  <= '0;
    end else begin
      if (i_reserve_valid) begin
        shadow_seq_r[i_reserve_q][alloc_r[i_reserve_q]] <= shadow_reserved_r[i_reserve_q];
        shadow_reserved_r[i_reserve_q] <= shadow_reserved_r[i_reserve_q] + 1'b1;
      end
      if (retire_valid) begin
        shadow_retired_r[sel_q_r] <= shadow_retired_r[sel_q_r] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      shadow_busy[q] = 8'(busy_r[q][0]) + 8'(busy_r[q][1]);
    end
  end

  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_valid |-> shadow_seq_r[sel_q_r][sel_entry] == shadow_retired_r[sel_q_r]);

  a_retire_busy_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_valid |-> busy_r[sel_q_r][sel_entry] && done_r[sel_q_r][sel_entry]);

  for (genvar q = 0; q < QUEUES; q++) begin : g_shadow
    a_every_reservation_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shadow_reserved_r[q] - shadow_retired_r[q] == shadow_busy[q]);
  end

  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reserve_valid |-> !busy_r[i_reserve_q][alloc_r[i_reserve_q]]);

  a_done_busy_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_accept[0] |-> busy_r[i_done[0].queue][i_done[0].cbuf_entry]
                      && !done_r[i_done[0].queue][i_done[0].cbuf_entry]);

  a_done_busy_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_accept[1] |-> busy_r[i_done[1].queue][i_done[1].cbuf_entry]
                      && !done_r[i_done[1].queue][i_done[1].cbuf_entry]);

  a_done_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_accept[0] && done_accept[1]
      |-> (i_done[0].queue != i_done[1].queue) || (i_done[0].cbuf_entry != i_done[1].cbuf_entry));

  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  a_rec_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_done |-> rec_state_r == REC_WAIT);

  a_reset_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ring_reset != '0) |-> (i_ring_reset & o_q_inflight) == '0);

  // Both compare the pointers without CQ_SIZE, because software can rewrite
  // it while the queue is disabled with records still unacknowledged.
  for (genvar q = 0; q < QUEUES; q++) begin : g_timer
    a_timer_runs_with_records :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        timer_run_r[q] == ((tail_r[q] != head_r[q]) && !ahead_r[q]));

    a_ahead_of_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ahead_r[q] |-> (rec_issued[q] || drop_r[q]) && (head_r[q] != tail_r[q]));
  end

  a_head_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cq_head_wr |-> {1'b0, i_cq_head_val} < i_cq_size[i_cq_head_q]);
`endif

endmodule
