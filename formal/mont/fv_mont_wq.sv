// =============================================================================
// fv_mont_wq.sv : write queue proof harness, free reads and lane
// =============================================================================

module fv_mont_wq
  import ipk_pkg::OPMEM_BANK_W;
#(
    parameter int unsigned FV_DEPTH  = 8,
    parameter int unsigned FV_CHECK  = 0,
    parameter int unsigned FV_ADDR_W = 6,
    parameter int unsigned FV_RUN    = 5,
    parameter int unsigned FV_REPEAT = 6
) (
    input logic                                i_clk,
    // Result words of the two lanes, or any word with FV_CHECK = 0
    input logic                                i_push_any,
    input logic [FV_ADDR_W-1:0]                i_push_addr,
    input logic                                i_push_bit,
    input logic                                i_reg_word,
    input logic [          1:0]                i_push_lane,
    input logic [          1:0]                i_restart,
    input logic [          1:0][FV_ADDR_W-1:0] i_restart_addr,
    input logic                                i_mark,
    // Read streams, ports 0 and 1 in each cycle of the slot
    input logic [          3:0]                i_rd_on,
    input logic [          1:0]                i_rd_stay,
    input logic [          1:0]                i_rd_jump,
    input logic [          3:0][FV_ADDR_W-1:0] i_rd_jump_addr,
    input logic [          1:0]                i_rd_any_valid,
    input logic [          1:0][FV_ADDR_W-1:0] i_rd_any_addr,
    // ALU lane, free in every cycle
    input logic [          5:0]                i_lane_valid,
    input logic [          5:0][FV_ADDR_W-1:0] i_lane_addr,
    // Address whose words are followed, or base of the followed register
    input logic [FV_ADDR_W-1:0]                i_watch
);

  localparam int unsigned W = 2;
  localparam int unsigned RUN_W = 3;

  typedef logic [FV_ADDR_W-1:0] opaddr_t;

  typedef logic [OPMEM_BANK_W-1:0] bank_t;

  // Reset is held in the first two cycles of the trace, which also take the
  // watched address. In simulation the second cycle keeps the queue's
  // assertions off until its registers have left their unknown state.
  logic    rst_hold_n = 1'b0;
  logic    rst_n = 1'b0;
  opaddr_t watch_r;

  always_ff @(posedge i_clk) begin
    rst_hold_n <= 1'b1;
    rst_n      <= rst_hold_n;
    if (!rst_n) begin
      watch_r <= i_watch;
    end
  end

  logic phase_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Result word streams
  // ---------------------------------------------------------------------------
  // Each lane gives at most one word per slot, at the next address of its
  // operation, and may start a new operation at a free address once the
  // current one has given FV_RUN words. Either lane may give the word of a
  // cycle, and at most one word arrives per cycle.
  opaddr_t [  1:0]            lane_next_r;
  logic    [  1:0][RUN_W-1:0] lane_run_r;
  logic    [  1:0]            lane_recent_r;
  logic    [  1:0][RUN_W-1:0] lane_idle_r;
  logic    [  1:0]            push_lane;
  logic                       push;
  opaddr_t                    push_addr;
  logic    [W-1:0]            push_data;
  logic                       overflow;

  // Next word of the followed register
  opaddr_t                    reg_in_r;
  logic                       reg_push;

  always_comb begin
    push_lane = i_push_lane & ~lane_recent_r;
    push_addr = push_lane[1] ? lane_next_r[1] : lane_next_r[0];
    if (FV_CHECK != 1) begin
      push_addr = i_push_addr;
    end
    if (push_lane[0] && i_restart[0]) begin
      push_addr = i_restart_addr[0];
    end
    if (push_lane[1] && i_restart[1]) begin
      push_addr = i_restart_addr[1];
    end
    if (reg_push) begin
      push_addr = watch_r + reg_in_r;
    end
  end

  assign push = (FV_CHECK != 1) ? i_push_any : |push_lane;

  // A word that finds the queue full is never the register's, because the
  // overflow output already flags that loss.
  assign reg_push = (FV_CHECK == 0) && push && i_reg_word && !overflow && (reg_in_r != '1);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      lane_next_r   <= '0;
      lane_run_r    <= '0;
      lane_recent_r <= '0;
      lane_idle_r   <= '0;
    end else begin
      lane_recent_r <= push_lane;
      for (int l = 0; l < 2; l++) begin
        if (push_lane[l]) begin
          lane_idle_r[l] <= '0;
        end else if (lane_idle_r[l] != '1) begin
          lane_idle_r[l] <= lane_idle_r[l] + RUN_W'(1);
        end
        if (push_lane[l]) begin
          lane_next_r[l] <= push_addr + opaddr_t'(1);
          if (i_restart[l]) begin
            lane_run_r[l] <= RUN_W'(1);
          end else if (lane_run_r[l] != '1) begin
            lane_run_r[l] <= lane_run_r[l] + RUN_W'(1);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read streams
  // ---------------------------------------------------------------------------
  // Stream k reads in the cycles of parity k / 2 on port k % 2, one address
  // per slot. Streams 0 and 1 are the B words of the two lanes and streams 2
  // and 3 their digits. Both lanes of a train read at the same word offset,
  // so the two streams of a pair step, stay or jump together. A pair steps to
  // the next address, stays on B word 0 for at most FV_REPEAT slots (the
  // pre-cells), or jumps to free addresses after FV_RUN steps or three idle
  // slots (a new operation or train). Either stream of a pair may be off.
  opaddr_t [3:0]            rd_next_r;
  logic    [1:0][RUN_W-1:0] rd_run_r;
  logic    [1:0][RUN_W-1:0] rd_stay_r;
  logic    [1:0][RUN_W-1:0] rd_idle_r;
  logic    [1:0]            pair_turn;
  logic    [1:0]            rd_valid;
  opaddr_t [1:0]            rd_addr;
  opaddr_t [3:0]            rd_now;
  logic    [3:0]            rd_turn;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      rd_turn[k] = (phase_r == k[1]) && i_rd_on[k];
      rd_now[k] = i_rd_jump[k/2] ? i_rd_jump_addr[k]
                : (i_rd_stay[k/2] ? rd_next_r[k] - opaddr_t'(1) : rd_next_r[k]);
    end
    for (int p = 0; p < 2; p++) begin
      pair_turn[p] = rd_turn[2*p] || rd_turn[2*p+1];
    end
    for (int port = 0; port < 2; port++) begin
      rd_valid[port] = phase_r ? rd_turn[2+port] : rd_turn[port];
      rd_addr[port]  = phase_r ? rd_now[2+port] : rd_now[port];
      if (FV_CHECK != 1) begin
        rd_valid[port] = i_rd_any_valid[port];
        rd_addr[port]  = i_rd_any_addr[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_next_r <= '0;
      rd_run_r  <= '0;
      rd_stay_r <= '0;
      rd_idle_r <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (pair_turn[p]) begin
          rd_idle_r[p] <= '0;
          rd_next_r[2*p] <= rd_now[2*p] + opaddr_t'(1);
          rd_next_r[2*p+1] <= rd_now[2*p+1] + opaddr_t'(1);
          if (i_rd_jump[p]) begin
            rd_run_r[p]  <= '0;
            rd_stay_r[p] <= '0;
          end else if (i_rd_stay[p]) begin
            rd_stay_r[p] <= rd_stay_r[p] + RUN_W'(1);
          end else begin
            rd_stay_r[p] <= '0;
            if (rd_run_r[p] != '1) begin
              rd_run_r[p] <= rd_run_r[p] + RUN_W'(1);
            end
          end
        end else if ((phase_r == p[0]) && (rd_idle_r[p] != '1)) begin
          rd_idle_r[p] <= rd_idle_r[p] + RUN_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue under proof
  // ---------------------------------------------------------------------------
  logic                              wr_valid;
  opaddr_t                           wr_addr;
  logic    [                  W-1:0] wr_data;
  logic                              empty;

  logic    [(1 << OPMEM_BANK_W)-1:0] rd_banks;

  always_comb begin
    rd_banks = '0;
    for (int port = 0; port < 2; port++) begin
      if (rd_valid[port]) begin
        rd_banks[rd_addr[port][OPMEM_BANK_W-1:0]] = 1'b1;
      end
    end
  end

  ipk_mont_wq #(
      .WORD_W(W),
      .ADDR_W(FV_ADDR_W),
      .DEPTH (FV_DEPTH),
      .LANE_W(6)
  ) u_wq (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push      (push),
      .i_push_addr (push_addr),
      .i_push_data (push_data),
      .i_rd_banks  (rd_banks),
      .i_lane_valid(i_lane_valid),
      .i_lane_addr (i_lane_addr),
      .o_wr_valid  (wr_valid),
      .o_wr_addr   (wr_addr),
      .o_wr_data   (wr_data),
      .o_empty     (empty),
      .o_overflow  (overflow)
  );

  // ---------------------------------------------------------------------------
  // Words of the watched address
  // ---------------------------------------------------------------------------
  // One word of the watched address is marked when it arrives. Words of that
  // address carry 0 before it, 1 for itself and 2 after it, and every other
  // word carries 0.
  localparam logic [W-1:0] BEFORE = 2'd0;
  localparam logic [W-1:0] MARKED = 2'd1;
  localparam logic [W-1:0] AFTER = 2'd2;

  logic watch_push;
  logic watch_write;
  logic marked_in_r;
  logic marked_out_r;

  assign watch_push  = push && (push_addr == watch_r);
  assign watch_write = wr_valid && (wr_addr == watch_r);

  // With FV_CHECK = 0 the upper bit tags the words of the followed register
  // and the lower bit is free
  always_comb begin
    push_data = BEFORE;
    if (FV_CHECK == 0) begin
      push_data = {reg_push, i_push_bit};
    end else if (watch_push && marked_in_r) begin
      push_data = AFTER;
    end else if (watch_push && i_mark) begin
      push_data = MARKED;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      marked_in_r  <= 1'b0;
      marked_out_r <= 1'b0;
    end else begin
      if (watch_push && i_mark) begin
        marked_in_r <= 1'b1;
      end
      if (watch_write && (wr_data == MARKED)) begin
        marked_out_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Words of the followed register
  // ---------------------------------------------------------------------------
  // The register starts at the watched address. Its words arrive in order,
  // word k at the watched address plus k, mixed with any other words, and
  // up to 2^FV_ADDR_W - 1 of them are followed so that their addresses
  // differ.
  opaddr_t reg_out_r;
  logic    reg_write;

  assign reg_write = (FV_CHECK == 0) && wr_valid && wr_data[1];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reg_in_r  <= '0;
      reg_out_r <= '0;
    end else begin
      if (reg_push) begin
        reg_in_r <= reg_in_r + opaddr_t'(1);
      end
      if (reg_write) begin
        reg_out_r <= reg_out_r + opaddr_t'(1);
      end
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------------
  // With FV_CHECK = 0 every input is free and the queue's own properties are
  // proved. With FV_CHECK = 2 every input is free as well, and a word that
  // finds the queue full is not offered, since the overflow output flags
  // that case. With FV_CHECK = 1 the words and reads follow the streams above.
  always_comb begin
    if (rst_n && (FV_CHECK == 2)) begin
      assume (!overflow);
    end
    if (rst_n && (FV_CHECK == 1)) begin
      // A lane starts a new operation after FV_RUN words and an idle slot
      for (int l = 0; l < 2; l++) begin
        assume (!(push_lane[l] && i_restart[l])
                || ((lane_run_r[l] >= RUN_W'(FV_RUN)) && (lane_idle_r[l] >= RUN_W'(3))));
      end
      assume ($countones(push_lane) <= 1);
      // A pair jumps after FV_RUN steps or three idle slots, and only the B
      // pair stays, for at most FV_REPEAT slots
      for (int p = 0; p < 2; p++) begin
        assume (!(i_rd_jump[p] && i_rd_stay[p]));
        assume (!(pair_turn[p] && i_rd_jump[p])
                || (rd_run_r[p] >= RUN_W'(FV_RUN)) || (rd_idle_r[p] >= RUN_W'(3)));
        assume (!(pair_turn[p] && i_rd_stay[p]) || ((p == 0) && (rd_stay_r[p] < RUN_W'(FV_REPEAT))));
      end
      // The two reads of a cycle use different banks
      assume (!(rd_valid[0] && rd_valid[1]) || (rd_addr[0][OPMEM_BANK_W-1:0] != rd_addr[1][OPMEM_BANK_W-1:0]));
    end
  end

  // ---------------------------------------------------------------------------
  // Register invariant
  // ---------------------------------------------------------------------------
  // The queued words of the followed register are the ones not yet written,
  // in address order from the oldest entry. The k-th of them from entry 0
  // holds the watched address plus the written count plus k.
  logic    reg_in_place;
  opaddr_t reg_count;

  always_comb begin
    reg_in_place = 1'b1;
    reg_count    = '0;
    for (int i = 0; i < FV_DEPTH; i++) begin
      if (u_wq.valid_r[i] && u_wq.data_r[i][1]) begin
        if (u_wq.addr_r[i] != watch_r + reg_out_r + reg_count) begin
          reg_in_place = 1'b0;
        end
        reg_count = reg_count + opaddr_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && (FV_CHECK == 0)) begin
      // Words of the followed register leave low word first
      if (reg_write) begin
        a_register_prefix : assert (wr_addr == watch_r + reg_out_r);
      end
      f_register_count : assert (reg_count == reg_in_r - reg_out_r);
      f_register_rank : assert (reg_in_place);
    end
    if (rst_n && (FV_CHECK == 1)) begin
      // No word is dropped
      a_no_overflow : assert (!overflow);
    end
    if (rst_n && (FV_CHECK == 2)) begin
      // Words of one address leave in arrival order, each once
      if (watch_write) begin
        a_before : assert (!((wr_data == BEFORE) && marked_out_r));
        a_marked : assert (!((wr_data == MARKED) && (marked_out_r || !marked_in_r)));
        a_after : assert (!((wr_data == AFTER) && !marked_out_r));
      end
      // The marked word stays queued until it is written
      a_kept : assert (!(marked_in_r && !marked_out_r && empty));
    end
  end
`endif

`ifndef SYNTHESIS
  a_register_prefix_sva :
  assert property (@(posedge i_clk) disable iff (!rst_n) reg_write |-> (wr_addr == watch_r + reg_out_r))
  else $error("word of the followed register written ahead of a lower word");
`endif

endmodule
