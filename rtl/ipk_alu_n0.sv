// =============================================================================
// ipk_alu_n0.sv : fixed-time -A^-1 mod 2^128 for the ALU lane
// =============================================================================

module ipk_alu_n0
  import ipk_alu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_start,
    input  logic [N0_BITS-1:0] i_value,
    input  logic               i_take,
    output logic               o_busy,
    output logic               o_done,
    output logic [N0_BITS-1:0] o_result
);

  localparam int unsigned COUNT_W = $clog2(N0_STEPS);

  typedef enum logic [1:0] {
    N0_IDLE = 2'd0,
    N0_RUN  = 2'd1,
    N0_DONE = 2'd2
  } n0_state_e;

  n0_state_e               state_r;
  logic      [COUNT_W-1:0] count_r;
  logic      [N0_BITS-1:0] odd_r;
  logic      [N0_BITS-1:0] sum_r;
  logic      [N0_BITS-1:0] carry_r;
  logic      [N0_BITS-1:0] root_r;

  // ---------------------------------------------------------------------------
  // Bit steps
  // ---------------------------------------------------------------------------
  // The running value (A*y + 1) / 2^i is kept in carry-save form, so a step is
  // one full-adder level. Its low bit decides the next bit of y. The sum and
  // carry words hold the value exactly because it never exceeds 2^128.
  logic      [N0_BITS-1:0] sum_nxt;
  logic      [N0_BITS-1:0] carry_nxt;
  logic      [N0_BITS-1:0] root_nxt;

  always_comb begin
    logic [N0_BITS-1:0] addend;
    logic [N0_BITS-1:0] majority;
    logic               take_bit;

    sum_nxt   = sum_r;
    carry_nxt = carry_r;
    root_nxt  = root_r;
    for (int step = 0; step < N0_STEP_BITS; step++) begin
      take_bit  = sum_nxt[0] ^ carry_nxt[0];
      addend    = take_bit ? odd_r : '0;
      majority  = (sum_nxt & carry_nxt) | (sum_nxt & addend) | (carry_nxt & addend);
      sum_nxt   = (sum_nxt ^ carry_nxt ^ addend) >> 1;
      carry_nxt = majority;
      root_nxt  = {take_bit, root_nxt[N0_BITS-1:1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= N0_IDLE;
      count_r <= '0;
    end else begin
      case (state_r)
        N0_IDLE: begin
          if (i_start) begin
            state_r <= N0_RUN;
            count_r <= '0;
          end
        end
        N0_RUN: begin
          count_r <= count_r + 1'b1;
          if (&count_r) begin
            state_r <= N0_DONE;
          end
        end
        N0_DONE: begin
          if (i_take) begin
            state_r <= N0_IDLE;
          end
        end
        default: state_r <= N0_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == N0_IDLE && i_start) begin
      odd_r   <= i_value;
      sum_r   <= N0_BITS'(1);
      carry_r <= '0;
      root_r  <= '0;
    end else if (state_r == N0_RUN) begin
      sum_r   <= sum_nxt;
      carry_r <= carry_nxt;
      root_r  <= root_nxt;
    end
  end

  assign o_busy   = state_r != N0_IDLE;
  assign o_done   = state_r == N0_DONE;
  assign o_result = root_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == N0_IDLE);

  take_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> state_r == N0_DONE);

  fixed_run_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == N0_IDLE && i_start |=> state_r == N0_RUN [* N0_STEPS] ##1 state_r == N0_DONE);
`endif

endmodule
