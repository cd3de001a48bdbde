// =============================================================================
// fv_mont_wq_room.sv : write queue under a model of the array streams
// =============================================================================

module fv_mont_wq_room
  import ipk_pkg::OPMEM_BANK_W;
#(
    parameter int unsigned FV_DEPTH    = 8,
    parameter int unsigned FV_CHECK    = 0,
    parameter int unsigned FV_ADDR_W   = 6,
    parameter int unsigned FV_BOUND    = 8,
    parameter int unsigned FV_SEG_MIN  = 5,
    parameter int unsigned FV_STAY_MAX = 6,
    parameter int unsigned FV_RUN_MIN  = 4
) (
    input logic                                   i_clk,
    // Free words and reads, with FV_CHECK = 0 and 2
    input logic                                   i_push_any,
    input logic [FV_ADDR_W-1:0]                   i_push_addr,
    input logic [          1:0]                   i_rd_any_valid,
    input logic [          1:0][FV_ADDR_W-1:0]    i_rd_any_addr,
    // Result word streams of the two lanes
    input logic [          1:0]                   i_push_lane,
    input logic [          1:0]                   i_push_jump,
    input logic [          1:0][OPMEM_BANK_W-1:0] i_push_bank,
    // Read streams, the B words and the digits of both lanes
    input logic [          1:0]                   i_rd_on,
    input logic                                   i_rd_stay,
    input logic                                   i_rd_jump,
    input logic [          1:0][OPMEM_BANK_W-1:0] i_rd_bank,
    // ALU lane, free in every cycle
    input logic [          5:0]                   i_lane_valid,
    input logic [          5:0][FV_ADDR_W-1:0]    i_lane_addr,
    // Followed address or register
    input logic [FV_ADDR_W-1:0]                   i_watch,
    input logic                                   i_mark
);

  localparam int unsigned BANKS = 1 << OPMEM_BANK_W;
  localparam int unsigned W = 4;
  localparam int unsigned CNT_W = 4;

  typedef logic [FV_ADDR_W-1:0] opaddr_t;
  typedef logic [OPMEM_BANK_W-1:0] bank_t;
  typedef logic [CNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Reset and slot phase
  // ---------------------------------------------------------------------------
  // Reset is held in the first two cycles of the trace, which also take the
  // watched address. Phase 0 is the thread's own cycle.
  logic    rst_n = 1'b0;
  logic    rst_hold_n = 1'b0;
  opaddr_t watch_r;
  logic    phase_r;

  always_ff @(posedge i_clk) begin
    rst_hold_n <= 1'b1;
    rst_n      <= rst_hold_n;
    if (!rst_n) begin
      watch_r <= i_watch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Read streams
  // ---------------------------------------------------------------------------
  // Pair 0 is the B words of both lanes, read in phase 0, and pair 1 the
  // digits, read in phase 1. Both lanes of a pair keep one distance in banks
  // within a segment. In its slot a pair steps one bank on, stays on B word 0
  // for the pre-cells, or starts a new segment in any banks. Each lane may
  // skip any read.
  bank_t  [1:0][1:0] rd_bank_r;
  logic   [1:0]      rd_moved_r;
  count_t [1:0]      rd_stay_r;
  count_t [1:0]      rd_age_r;
  logic   [1:0]      rd_off_r;
  logic   [2:0]      rd_since_r;
  logic              pair;
  bank_t  [1:0]      rd_now;
  logic   [1:0]      rd_valid;
  opaddr_t [1:0]     rd_addr;

  logic              rd_jump_legal;
  logic              rd_stay_legal;
  logic              rd_stay_needed;

  assign pair = phase_r;

  // A pair starts a segment once the last one has lasted FV_SEG_MIN slots
  // after its pre-cells. A B segment starts one or three cycles after the
  // digit segment and after a slot without B reads. A digit segment lasts
  // as long as its B segment, whose pre-cells have ended by then. B word 0
  // is read in 1, 2 or 7 slots, for the 0, 1 or 6 pre-cells of MUL, MM and
  // MMX.
  always_comb begin
    rd_jump_legal = (rd_age_r[pair] >= count_t'(FV_SEG_MIN) + rd_stay_r[pair]);
    if (pair) begin
      rd_jump_legal = rd_jump_legal && rd_moved_r[0]
                   && (rd_age_r[1] >= count_t'(FV_SEG_MIN) + rd_stay_r[0]);
    end else begin
      rd_jump_legal = rd_jump_legal && rd_off_r[0] && ((rd_since_r == 3'd1) || (rd_since_r == 3'd3));
    end
    rd_stay_legal  = !pair && !rd_moved_r[0] && (rd_stay_r[0] < count_t'(FV_STAY_MAX));
    rd_stay_needed = !pair && !rd_moved_r[0] && (rd_stay_r[0] != '0) && (rd_stay_r[0] != count_t'(1))
                  && (rd_stay_r[0] != count_t'(FV_STAY_MAX));
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      if (i_rd_jump) begin
        rd_now[l] = i_rd_bank[l];
      end else if (i_rd_stay) begin
        rd_now[l] = rd_bank_r[pair][l];
      end else begin
        rd_now[l] = rd_bank_r[pair][l] + bank_t'(1);
      end
    end
    // Lane 0 B word and lane 1 digit on port 0, the others on port 1
    for (int port = 0; port < 2; port++) begin
      rd_valid[port] = i_rd_on[port ^ int'(pair)];
      rd_addr[port]  = opaddr_t'(rd_now[port ^ int'(pair)]);
      if (FV_CHECK != 1 && FV_CHECK != 3) begin
        rd_valid[port] = i_rd_any_valid[port];
        rd_addr[port]  = i_rd_any_addr[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_moved_r <= '0;
      rd_stay_r  <= '0;
      rd_age_r   <= count_t'(FV_SEG_MIN + FV_STAY_MAX);
      rd_off_r   <= '1;
      rd_since_r <= 3'd4;
    end else begin
      if (i_rd_jump && pair) begin
        rd_since_r <= 3'd1;
      end else if (rd_since_r != 3'd4) begin
        rd_since_r <= rd_since_r + 3'd1;
      end
      rd_bank_r[pair] <= rd_now;
      rd_off_r[pair]  <= !(|i_rd_on);
      if (i_rd_jump) begin
        rd_moved_r[pair] <= 1'b0;
        rd_stay_r[pair]  <= '0;
        rd_age_r[pair]   <= count_t'(1);
      end else begin
        if (i_rd_stay) begin
          rd_stay_r[pair] <= rd_stay_r[pair] + count_t'(1);
        end else begin
          rd_moved_r[pair] <= 1'b1;
        end
        if (rd_age_r[pair] < count_t'(FV_SEG_MIN + FV_STAY_MAX)) begin
          rd_age_r[pair] <= rd_age_r[pair] + count_t'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result word streams
  // ---------------------------------------------------------------------------
  // Lane 0 gives at most one word per slot, in the next bank of its register,
  // and starts a new register in any bank after FV_RUN_MIN words. A register
  // of lane 1 starts with one of lane 0, and lane 1 gives its word in the
  // cycle after each word of lane 0, so at most one word arrives per cycle.
  bank_t  [1:0] push_bank_r;
  count_t       push_run_r;
  logic         push_last_r;
  logic         push_start_r;
  logic         push_two_r;
  count_t [1:0] push_index_r;
  logic   [1:0] push_watch_r;
  logic         watch_free;
  logic   [1:0] push_lane;
  logic   [1:0] lane_start;
  logic   [1:0] lane_watch;
  logic         push;
  opaddr_t      push_addr;
  logic [W-1:0] push_data;
  bank_t        push_bank;
  logic         push_sel;

  // Registers of the two lanes lie at other addresses even where their banks
  // meet, so the bits above the bank carry the lane and a count of its
  // registers. With too few address bits registers alias, which only adds
  // waits to the register order.
  // A register's words lie at consecutive addresses, so a bank that wraps
  // carries into the bit above it, as at a stride of 64, and the count sits
  // above that bit.
  localparam int unsigned TAG_W = (FV_ADDR_W > OPMEM_BANK_W + 1) ? FV_ADDR_W - OPMEM_BANK_W - 1 : 1;
  logic    [1:0][TAG_W-1:0] reg_tag_r;
  logic    [1:0][TAG_W-1:0] reg_tag;
  logic         [TAG_W-1:0] push_tag;
  opaddr_t [1:0]            push_addr_r;

  always_comb begin
    push_lane[1]  = push_last_r && push_two_r;
    push_lane[0]  = i_push_lane[0] && !push_last_r;
    lane_start[0] = i_push_jump[0];
    lane_start[1] = push_start_r;
    push_sel      = push_lane[1];
    push_bank     = lane_start[push_sel] ? i_push_bank[push_sel] : push_bank_r[push_sel] + bank_t'(1);
    push          = (FV_CHECK == 1 || FV_CHECK == 3) ? |push_lane : i_push_any;
    for (int l = 0; l < 2; l++) begin
      reg_tag[l] = lane_start[l] ? reg_tag_r[l] + TAG_W'(2) : reg_tag_r[l];
    end
    push_tag      = reg_tag[push_sel] | TAG_W'(push_sel);
    push_addr     = lane_start[push_sel] ? opaddr_t'({push_tag, 1'b0, push_bank})
                                         : push_addr_r[push_sel] + opaddr_t'(1);
    if (FV_CHECK != 1 && FV_CHECK != 3) begin
      push_addr = i_push_addr;
    end
    for (int l = 0; l < 2; l++) begin
      lane_watch[l] = lane_start[l] ? (i_mark && watch_free) : push_watch_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      push_run_r    <= count_t'(FV_RUN_MIN);
      push_last_r   <= 1'b0;
      push_start_r  <= 1'b0;
      push_two_r    <= 1'b0;
      push_index_r  <= '0;
      push_watch_r  <= '0;
      reg_tag_r     <= '0;
    end else begin
      push_last_r <= push_lane[0];
      if (push_lane[0] && lane_start[0]) begin
        push_watch_r[1] <= 1'b0;
      end
      if (push_lane[0]) begin
        push_start_r <= lane_start[0];
        if (lane_start[0]) begin
          push_two_r <= i_push_lane[1];
          push_run_r <= count_t'(1);
        end else if (push_run_r < count_t'(FV_RUN_MIN)) begin
          push_run_r <= push_run_r + count_t'(1);
        end
      end
      for (int l = 0; l < 2; l++) begin
        if (push_lane[l]) begin
          reg_tag_r[l]    <= reg_tag[l];
          push_addr_r[l]  <= push_addr;
          push_bank_r[l]  <= push_bank;
          push_watch_r[l] <= lane_watch[l];
          push_index_r[l] <= lane_start[l] ? count_t'(1) : push_index_r[l] + count_t'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue under proof
  // ---------------------------------------------------------------------------
  logic                wr_valid;
  opaddr_t             wr_addr;
  logic    [  W-1:0]   wr_data;
  logic                empty;
  logic                overflow;
  logic    [BANKS-1:0] rd_banks;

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

  logic [$clog2(FV_DEPTH+1)-1:0] occupancy;

  assign occupancy = $countones(u_wq.valid_r);

  // ---------------------------------------------------------------------------
  // Words of the watched address or register
  // ---------------------------------------------------------------------------
  // With FV_CHECK = 2 one word of the watched address is marked when it
  // arrives, and words of that address carry 0 before it, 1 for itself and 2
  // after it. With FV_CHECK = 3 the words of one register, chosen when its
  // lane starts it, carry a flag and their index in the register.
  localparam logic [W-1:0] BEFORE = 4'd0;
  localparam logic [W-1:0] MARKED = 4'd1;
  localparam logic [W-1:0] AFTER = 4'd2;

  logic   watch_push;
  logic   watch_write;
  logic   marked_in_r;
  logic   marked_out_r;
  logic   dest_push;
  logic   dest_write;
  count_t dest_in_r;
  count_t dest_out_r;

  assign watch_push  = push && (push_addr == watch_r);
  assign watch_write = wr_valid && (wr_addr == watch_r);
  assign dest_push   = push && lane_watch[push_sel];

  // A register is followed only once every word of the one before it has
  // been written and neither lane still adds to it
  assign watch_free  = !(|push_watch_r) && (dest_in_r == dest_out_r);
  assign dest_write  = wr_valid && wr_data[W-1];

  always_comb begin
    push_data = BEFORE;
    if (FV_CHECK == 3) begin
      push_data = {dest_push, (W - 1)'(lane_start[push_sel] ? '0 : push_index_r[push_sel])};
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
      dest_in_r    <= '0;
      dest_out_r   <= '0;
    end else begin
      if (watch_push && i_mark) begin
        marked_in_r <= 1'b1;
      end
      if (watch_write && (wr_data == MARKED)) begin
        marked_out_r <= 1'b1;
      end
      if (dest_push && lane_start[push_sel]) begin
        dest_in_r  <= count_t'(1);
        dest_out_r <= '0;
      end else begin
        if (dest_push) begin
          dest_in_r <= dest_in_r + count_t'(1);
        end
        if (dest_write) begin
          dest_out_r <= dest_out_r + count_t'(1);
        end
      end
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------------
  // With FV_CHECK = 0 every input is free. With FV_CHECK = 2 and 3 a word
  // that finds the queue full is not offered, since the overflow output flags
  // that case. With FV_CHECK = 1 and 3 the words and reads follow the streams.
  always_comb begin
    if (rst_n && (FV_CHECK == 2 || FV_CHECK == 3)) begin
      assume (!overflow);
    end
    if (rst_n && (FV_CHECK == 1 || FV_CHECK == 3)) begin
      // A register holds at least FV_RUN_MIN words
      assume (!(push_lane[0] && lane_start[0]) || (push_run_r >= count_t'(FV_RUN_MIN)));
      // Segment rules of the read pairs
      assume (!(i_rd_jump && i_rd_stay));
      assume (!i_rd_jump || rd_jump_legal);
      assume (!i_rd_stay || rd_stay_legal);
      assume (i_rd_jump || i_rd_stay || !rd_stay_needed);
      // The assembler keeps the registers of the two lanes in other banks
      assume (!(push_lane[1] && lane_start[1]) || (i_push_bank[1] != push_bank_r[0]));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && (FV_CHECK == 1)) begin
      a_no_overflow : assert (!overflow);
      a_bound : assert (occupancy <= FV_BOUND);
    end
    if (rst_n && (FV_CHECK == 2)) begin
      if (watch_write) begin
        a_before : assert (!((wr_data == BEFORE) && marked_out_r));
        a_marked : assert (!((wr_data == MARKED) && (marked_out_r || !marked_in_r)));
        a_after : assert (!((wr_data == AFTER) && !marked_out_r));
      end
      a_kept : assert (!(marked_in_r && !marked_out_r && empty));
    end
    if (rst_n && (FV_CHECK == 3)) begin
      // Words of the watched register leave low word first
      if (dest_write) begin
        a_dest_order : assert (wr_data[W-2:0] == dest_out_r[W-2:0]);
      end
    end
  end

`endif

`ifndef SYNTHESIS
  a_room_sva :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (FV_CHECK == 1) |-> (!overflow && (occupancy <= FV_BOUND)))
  else $error("write queue past its bound under the array streams");

  a_dest_order_sva :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ((FV_CHECK == 3) && dest_write) |-> (wr_data[W-2:0] == dest_out_r[W-2:0]))
  else $error("word of a register written before a lower word of it");
`endif

endmodule
