// =============================================================================
// ipk_qmgr.sv : queue states, submission rings and job grants
// =============================================================================

module ipk_qmgr
  import ipk_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold_decisions,

    // Threads
    input  logic       [NUM_THREADS-1:0] i_job_req,
    output logic       [NUM_THREADS-1:0] o_job_grant_valid,
    output job_grant_t [NUM_THREADS-1:0] o_job_grant,

    // Queue configuration
    input logic       [QUEUES-1:0][     AXI_AW-1:0] i_sq_base,
    input logic       [QUEUES-1:0][RING_SIZE_W-1:0] i_sq_size,
    input logic       [QUEUES-1:0][            7:0] i_weight,
    input owner_tag_t [QUEUES-1:0]                  i_owner_tag,

    // Register writes
    input logic      i_enable_wr,
    input queue_id_t i_enable_q,
    input logic      i_enable_val,
    input logic      i_sq_tail_wr,
    input queue_id_t i_sq_tail_q,
    input ring_idx_t i_sq_tail_val,
    input logic      i_tag_wr,
    input queue_id_t i_tag_q,

    // Queue status
    output queue_state_e [QUEUES-1:0] o_q_state,
    output ring_idx_t    [QUEUES-1:0] o_sq_head,
    output ring_idx_t    [QUEUES-1:0] o_sq_tail,
    output status_e      [QUEUES-1:0] o_q_err_code,
    output ring_idx_t    [QUEUES-1:0] o_q_err_index,
    output logic         [QUEUES-1:0] o_q_err_valid,
    output logic         [QUEUES-1:0] o_q_idle,

    // Completion unit
    output logic                   o_reserve_valid,
    output queue_id_t              o_reserve_q,
    output logic      [QUEUES-1:0] o_ring_reset,
    input  logic      [QUEUES-1:0] i_room,
    input  logic      [QUEUES-1:0] i_next_entry,
    input  logic      [QUEUES-1:0] i_q_inflight,
    input  logic                   i_qerr_valid,
    input  queue_id_t              i_qerr_q,
    input  status_e                i_qerr_code,
    input  ring_idx_t              i_qerr_index
);

  localparam int unsigned DESC_SHIFT = 6;

  // ---------------------------------------------------------------------------
  // Cycle parity and decision registers
  // ---------------------------------------------------------------------------
  // A decision is taken in the cycle before the grant pulse, for the thread
  // whose parity comes next. Thread 0 is granted on even cycles.
  logic                           parity_r;
  thread_id_t                     turn;
  logic                           decide_valid_r;
  queue_id_t                      decide_q_r;
  thread_id_t                     decide_thread_r;
  logic                           decide_valid_rr;
  queue_id_t                      decide_q_rr;
  logic         [NUM_THREADS-1:0] granted_r;

  logic                           arb_req;
  logic                           arb_valid;
  queue_id_t                      arb_q;
  logic                           grant_ok;
  job_grant_t                     grant;
  logic         [     AXI_AW-1:0] grant_base_r;

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  queue_state_e [     QUEUES-1:0] state_r;
  ring_idx_t    [     QUEUES-1:0] head_r;
  ring_idx_t    [     QUEUES-1:0] tail_r;
  ring_idx_t    [     QUEUES-1:0] head_inc;
  status_e      [     QUEUES-1:0] err_code_r;
  ring_idx_t    [     QUEUES-1:0] err_index_r;
  logic         [     QUEUES-1:0] err_valid_r;
  logic         [     QUEUES-1:0] elig_r;
  logic         [     QUEUES-1:0] active;
  logic         [     QUEUES-1:0] recent;
  logic         [     QUEUES-1:0] elig_now;
  logic         [     QUEUES-1:0] hold_now;
  logic         [     QUEUES-1:0] enable_hit;
  logic         [     QUEUES-1:0] disable_hit;
  logic         [     QUEUES-1:0] tag_hit;
  logic         [     QUEUES-1:0] tail_hit;
  logic         [     QUEUES-1:0] qerr_hit;
  logic         [     QUEUES-1:0] grant_hit;
  logic         [     QUEUES-1:0] ring_reset;

  assign turn = ~parity_r;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      active[q] = (state_r[q] == QS_ACTIVE);
      recent[q]      = (decide_valid_r && (int'(decide_q_r) == q))
                    || (decide_valid_rr && (int'(decide_q_rr) == q));
      elig_now[q] = elig_r[q] && active[q] && !recent[q];
      hold_now[q] = elig_r[q] && active[q] && recent[q];
      head_inc[q] = ({1'b0, head_r[q]} + 1'b1 == i_sq_size[q]) ? '0 : head_r[q] + 1'b1;
      enable_hit[q]  = i_enable_wr && (int'(i_enable_q) == q) && i_enable_val
                    && (state_r[q] == QS_DISABLED);
      disable_hit[q] = i_enable_wr && (int'(i_enable_q) == q) && !i_enable_val
                    && ((state_r[q] == QS_ACTIVE) || (state_r[q] == QS_ERROR));
      tag_hit[q] = i_tag_wr && (int'(i_tag_q) == q) && o_q_idle[q];
      tail_hit[q] = i_sq_tail_wr && (int'(i_sq_tail_q) == q);
      qerr_hit[q]    = i_qerr_valid && (int'(i_qerr_q) == q)
                    && ((state_r[q] == QS_ACTIVE) || (state_r[q] == QS_DRAINING));
      grant_hit[q] = grant_ok && (int'(decide_q_r) == q);
      ring_reset[q] = enable_hit[q] || tag_hit[q];
    end
  end

  // ---------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------
  // A thread's request is ignored in the cycle after its grant, because the
  // thread may still show the request it made for the granted job.
  assign arb_req = i_job_req[turn] && !granted_r[turn] && !i_hold_decisions;

  ipk_wrr_arb #(
      .QUEUES  (QUEUES),
      .WEIGHT_W(8)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (arb_req),
      .i_elig       (elig_now),
      .i_hold       (hold_now),
      .i_weight     (i_weight),
      .o_grant_valid(arb_valid),
      .o_grant_q    (arb_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r        <= 1'b0;
      decide_valid_r  <= 1'b0;
      decide_q_r      <= '0;
      decide_thread_r <= '0;
      decide_valid_rr <= 1'b0;
      decide_q_rr     <= '0;
      granted_r       <= '0;
      grant_base_r    <= '0;
    end else begin
      parity_r        <= ~parity_r;
      decide_valid_r  <= arb_valid;
      decide_q_r      <= arb_q;
      decide_thread_r <= turn;
      decide_valid_rr <= decide_valid_r;
      decide_q_rr     <= decide_q_r;
      granted_r       <= o_job_grant_valid;
      grant_base_r    <= i_sq_base[arb_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  // The SQ base of the chosen queue is registered with the decision, so the
  // descriptor address adder starts from a flop.
  // A decision is dropped here if its queue has left ACTIVE (a disable or a
  // queue error in the decision cycle), if its thread has withdrawn the
  // request, or if a doorbell or CQ_HEAD write that moved a pointer backwards
  // took the descriptor or the room away. The reset term keeps the grant low
  // in the first cycle of a reset.
  assign grant_ok = i_rst_n && decide_valid_r && (state_r[decide_q_r] == QS_ACTIVE)
                 && i_job_req[decide_thread_r] && (head_r[decide_q_r] != tail_r[decide_q_r])
                 && i_room[decide_q_r];

  always_comb begin
    grant.queue = decide_q_r;
    grant.sq_index = head_r[decide_q_r];
    grant.desc_addr = grant_base_r + {{(AXI_AW - RING_IDX_W - DESC_SHIFT) {1'b0}},
                                      head_r[decide_q_r], {DESC_SHIFT{1'b0}}};
    grant.owner_tag = i_owner_tag[decide_q_r];
    grant.cbuf_entry = i_next_entry[decide_q_r];
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_job_grant_valid[t] = grant_ok && (int'(decide_thread_r) == t);
      o_job_grant[t]       = grant;
    end
  end

  assign o_reserve_valid = grant_ok;
  assign o_reserve_q     = decide_q_r;
  assign o_ring_reset    = ring_reset;

  // ---------------------------------------------------------------------------
  // Per-queue registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= {QUEUES{QS_DISABLED}};
      head_r      <= '0;
      tail_r      <= '0;
      err_code_r  <= {QUEUES{ST_OK}};
      err_index_r <= '0;
      err_valid_r <= '0;
      elig_r      <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        elig_r[q] <= active[q] && (head_r[q] != tail_r[q]) && i_room[q];

        // Ring pointers
        if (ring_reset[q]) begin
          head_r[q] <= '0;
          tail_r[q] <= '0;
        end else begin
          if (grant_hit[q]) begin
            head_r[q] <= head_inc[q];
          end
          if (tail_hit[q]) begin
            tail_r[q] <= i_sq_tail_val;
          end
        end

        // State
        if (enable_hit[q]) begin
          state_r[q]     <= QS_ACTIVE;
          err_code_r[q]  <= ST_OK;
          err_index_r[q] <= '0;
          err_valid_r[q] <= 1'b0;
        end else if (qerr_hit[q]) begin
          state_r[q]     <= QS_ERROR;
          err_code_r[q]  <= i_qerr_code;
          err_index_r[q] <= i_qerr_index;
          err_valid_r[q] <= 1'b1;
        end else if (disable_hit[q]) begin
          state_r[q] <= QS_DRAINING;
        end else if ((state_r[q] == QS_DRAINING) && !i_q_inflight[q]) begin
          state_r[q] <= QS_DISABLED;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      o_q_idle[q] = (state_r[q] == QS_DISABLED) && !i_q_inflight[q];
    end
  end

  assign o_q_state     = state_r;
  assign o_sq_head     = head_r;
  assign o_sq_tail     = tail_r;
  assign o_q_err_code  = err_code_r;
  assign o_q_err_index = err_index_r;
  assign o_q_err_valid = err_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_valid_r |-> (decide_thread_r == thread_id_t'(parity_r)));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_job_grant_valid));

  a_grant_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_ok |-> head_r[decide_q_r] != tail_r[decide_q_r]);

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_ok |-> i_room[decide_q_r]);

  a_request_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_grant_valid[0] |-> ##3 !i_job_req[0]);

  a_request_drops_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_grant_valid[1] |-> ##3 !i_job_req[1]);

  a_disabled_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_ok |-> state_r[decide_q_r] == QS_ACTIVE);

  a_tail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sq_tail_wr |-> {1'b0, i_sq_tail_val} < i_sq_size[i_sq_tail_q]);

  a_tag_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_wr |-> o_q_idle[i_tag_q]);
`endif

endmodule
