// =============================================================================
// ipk_wrr_arb.sv : weighted round-robin queue arbiter
// =============================================================================

module ipk_wrr_arb
  import ipk_pkg::*;
#(
    parameter int unsigned QUEUES   = NUM_QUEUES,
    parameter int unsigned WEIGHT_W = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_req,
    input  logic      [QUEUES-1:0]               i_elig,
    input  logic      [QUEUES-1:0]               i_hold,
    input  logic      [QUEUES-1:0][WEIGHT_W-1:0] i_weight,
    output logic                                 o_grant_valid,
    output queue_id_t                            o_grant_q
);

  // ---------------------------------------------------------------------------
  // Turn state
  // ---------------------------------------------------------------------------
  queue_id_t                current_r;
  queue_id_t                current_nxt;
  logic      [WEIGHT_W-1:0] credit_r;
  logic      [WEIGHT_W-1:0] credit_nxt;

  logic                     keep;
  logic                     wait_turn;
  logic      [  QUEUES-1:0] above_current;
  logic      [  QUEUES-1:0] elig_above;
  logic                     found_above;
  queue_id_t                pick_above;
  logic                     found_any;
  queue_id_t                pick_any;
  logic                     found;
  queue_id_t                pick;
  logic      [WEIGHT_W-1:0] pick_weight;

  // The current queue keeps its turn while it has credit. A queue that was
  // granted in the last two decisions may still show a stale eligibility, so
  // the turn waits for it instead of passing to the next queue.
  assign keep      = (credit_r != '0) && i_elig[current_r];
  assign wait_turn = (credit_r != '0) && !i_elig[current_r] && i_hold[current_r];

  // ---------------------------------------------------------------------------
  // Round-robin search after the current queue
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      above_current[q] = (q > int'(current_r));
    end
  end

  assign elig_above = i_elig & above_current;

  always_comb begin
    found_above = 1'b0;
    pick_above  = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (!found_above && elig_above[q]) begin
        found_above = 1'b1;
        pick_above  = queue_id_t'(q);
      end
    end
  end

  always_comb begin
    found_any = 1'b0;
    pick_any  = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (!found_any && i_elig[q]) begin
        found_any = 1'b1;
        pick_any  = queue_id_t'(q);
      end
    end
  end

  assign found       = found_above || found_any;
  assign pick        = found_above ? pick_above : pick_any;
  assign pick_weight = i_weight[pick];

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  always_comb begin
    o_grant_valid = 1'b0;
    o_grant_q     = current_r;
    current_nxt   = current_r;
    credit_nxt    = credit_r;

    if (i_req && keep) begin
      o_grant_valid = 1'b1;
      credit_nxt    = credit_r - 1'b1;
    end else if (i_req && !wait_turn && found) begin
      o_grant_valid = 1'b1;
      o_grant_q     = pick;
      current_nxt   = pick;
      credit_nxt    = (pick_weight == '0) ? '0 : pick_weight - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= queue_id_t'(QUEUES - 1);
      credit_r  <= '0;
    end else begin
      current_r <= current_nxt;
      credit_r  <= credit_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> i_elig[o_grant_q]);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> i_req);

  a_no_idle_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req && (i_elig != '0) && !wait_turn |-> o_grant_valid);

  a_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(current_r) < QUEUES);
`endif

endmodule
