// =============================================================================
// fv_mont.sv : Montgomery array result property at small size
// =============================================================================

module fv_mont
  import ipk_pkg::*;
#(
    parameter  int unsigned FV_WORD_W = 8,
    parameter  int unsigned FV_NUM_PE = 2,
    parameter  int unsigned FV_WORDS  = 2,
    parameter  int unsigned FV_ROWS   = 2,
    parameter  bit          FV_MMX    = 1'b1,
    parameter  int unsigned FV_BOUND  = 220,
    parameter  bit          FV_EXACT  = 1'b0,
    localparam int unsigned W         = FV_WORD_W,
    localparam int unsigned REG       = FV_WORDS + 3,
    localparam int unsigned MW        = FV_WORDS + 2
) (
    input logic                  i_clk,
    input logic                  i_restart,
    input logic [FV_WORDS*W-1:0] i_n,
    input logic [       2*W-1:0] i_n0,
    input logic [     REG*W-1:0] i_a,
    input logic [     REG*W-1:0] i_b
);

  localparam int unsigned X_BITS = W * (FV_WORDS + 2) + W / 4;
  localparam int unsigned R_BITS = FV_MMX ? W * FV_ROWS : W * (FV_WORDS + 3);
  localparam int unsigned OUT_BITS = W * (FV_WORDS + 2) + 1;
  localparam opaddr_t MOD_BASE = 12'h000;
  localparam opaddr_t N0_BASE = 12'h010;
  localparam opaddr_t A_BASE = 12'h020;
  localparam opaddr_t B_BASE = 12'h040;
  localparam opaddr_t D_BASE = 12'h060;

  typedef logic [W-1:0] fword_t;

  // ---------------------------------------------------------------------------
  // Operands, held from the first cycle
  // ---------------------------------------------------------------------------
  logic [           7:0] cycle_r = '0;
  logic [FV_WORDS*W-1:0] n_r;
  logic [       2*W-1:0] n0_r;
  logic [     REG*W-1:0] a_r;
  logic [     REG*W-1:0] b_r;
  logic [      MW*W-1:0] nhat;
  logic                  rst_n;

  // A restart lets the simulation run several operand sets on one instance
  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      cycle_r <= '0;
    end else if (cycle_r != 8'hff) begin
      cycle_r <= cycle_r + 8'd1;
    end
    if (cycle_r == '0) begin
      n_r  <= i_n;
      n0_r <= i_n0;
      a_r  <= i_a;
      b_r  <= i_b;
    end
  end

  assign rst_n = (cycle_r > 8'd1);
  assign nhat  = (MW * W)'(n0_r) * (MW * W)'(n_r);

  // ---------------------------------------------------------------------------
  // Array, thread 0 only
  // ---------------------------------------------------------------------------
  logic        [NUM_THREADS-1:0]               issue_valid;
  logic        [NUM_THREADS-1:0]               issue_ready;
  mont_issue_t [NUM_THREADS-1:0]               issue;
  logic        [NUM_THREADS-1:0]               idle;
  logic        [NUM_THREADS-1:0][  1:0]        rd_valid;
  opaddr_t     [NUM_THREADS-1:0][  1:0]        rd_addr;
  logic        [NUM_THREADS-1:0][  1:0][W-1:0] rd_data;
  logic        [NUM_THREADS-1:0]               wr_valid;
  opaddr_t     [NUM_THREADS-1:0]               wr_addr;
  logic        [NUM_THREADS-1:0][W-1:0]        wr_data;
  logic        [NUM_THREADS-1:0]               clear_busy;

  ipk_mont_array #(
      .WORD_W    (W),
      .NUM_PE    (FV_NUM_PE),
      .MAX_WORDS (FV_WORDS),
      .LINK_DEPTH(16)
  ) u_array (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_issue_valid(issue_valid),
      .o_issue_ready(issue_ready),
      .i_issue      (issue),
      .o_idle       (idle),
      .o_rd_valid   (rd_valid),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .o_wr_valid   (wr_valid),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .i_clear      ('0),
      .o_clear_busy (clear_busy)
  );

  // ---------------------------------------------------------------------------
  // Operand memory of thread 0
  // ---------------------------------------------------------------------------
  function automatic fword_t mem_word(opaddr_t addr);
    int offset;
    offset = int'(addr);
    if (offset < int'(MW)) begin
      if (FV_MMX) begin
        return (offset < int'(FV_WORDS)) ? n_r[offset*W+:W] : '0;
      end
      return nhat[offset*W+:W];
    end
    if (addr == N0_BASE) begin
      return n0_r[W-1:0];
    end
    offset = int'(addr) - int'(A_BASE);
    if (offset >= 0 && offset < int'(REG)) begin
      return a_r[offset*W+:W];
    end
    offset = int'(addr) - int'(B_BASE);
    if (offset >= 0 && offset < int'(REG)) begin
      return b_r[offset*W+:W];
    end
    return '0;
  endfunction

  fword_t rd_stage_r[  2];
  fword_t result_r  [REG];

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < 2; port++) begin
      rd_stage_r[port] <= mem_word(rd_addr[0][port]);
      rd_data[0][port] <= rd_stage_r[port];
      rd_data[1][port] <= '0;
    end
    if (wr_valid[0] && int'(wr_addr[0]) >= int'(D_BASE) && int'(wr_addr[0]) < int'(D_BASE) + int'(REG)) begin
      result_r[int'(wr_addr[0])-int'(D_BASE)] <= wr_data[0];
    end
    if (i_restart) begin
      for (int i = 0; i < REG; i++) begin
        result_r[i] <= 'x;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: load the modulus entry, then one operation
  // ---------------------------------------------------------------------------
  logic [1:0] step_r;
  logic       done_r;

  always_comb begin
    issue_valid = '0;
    issue       = '0;
    if (step_r == 2'd0) begin
      issue_valid[0]     = 1'b1;
      issue[0].op        = MONT_MLOAD;
      issue[0].words     = wcount_t'(FV_MMX ? FV_WORDS : MW);
      issue[0].a_base[0] = MOD_BASE;
      issue[0].b_base[0] = N0_BASE;
    end else if (step_r == 2'd1) begin
      issue_valid[0]     = 1'b1;
      issue[0].op        = FV_MMX ? MONT_MMX : MONT_MM;
      issue[0].words     = wcount_t'(FV_WORDS);
      issue[0].rows      = wcount_t'(FV_ROWS);
      issue[0].a_base[0] = A_BASE;
      issue[0].b_base[0] = B_BASE;
      issue[0].d_base[0] = D_BASE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_restart) begin
      step_r <= '0;
      done_r <= 1'b0;
    end else begin
      if (issue_valid[0] && issue_ready[0]) begin
        step_r <= step_r + 2'd1;
      end
      if (step_r == 2'd2 && idle[0]) begin
        done_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  localparam int unsigned NB = W * FV_WORDS;

  logic [REG*W-1:0] product;
  logic [   NB-1:0] a_mod;
  logic [   NB-1:0] b_mod;
  logic [   NB-1:0] p_mod;
  logic [   NB-1:0] r_mod;
  logic [ 2*NB-1:0] left;
  logic [ 2*NB-1:0] right;
  logic             input_ok;
  logic             result_ok;

  always_comb begin
    for (int i = 0; i < REG; i++) begin
      product[i*W+:W] = result_r[i];
    end
  end

  // P * R and A * B, both reduced modulo N
  assign a_mod = NB'(a_r % (REG * W)'(n_r));
  assign b_mod = NB'(b_r % (REG * W)'(n_r));
  assign p_mod = NB'(product % (REG * W)'(n_r));
  assign r_mod = NB'(((R_BITS + 1)'(1) << R_BITS) % (R_BITS + 1)'(n_r));
  assign left  = ((2 * NB)'(p_mod) * (2 * NB)'(r_mod)) % (2 * NB)'(n_r);
  assign right = ((2 * NB)'(a_mod) * (2 * NB)'(b_mod)) % (2 * NB)'(n_r);

  // Odd modulus, n0 = -N^-1 mod 2^(2W), and the input bounds of the operation
  always_comb begin
    input_ok = n_r[0] && (((2 * W)'(n0_r) * (2 * W)'(n_r)) == {(2 * W) {1'b1}});
    if (FV_MMX) begin
      input_ok = input_ok && ((REG * W)'(b_r) < (REG * W)'(n_r));
      if (FV_ROWS == FV_WORDS) begin
        input_ok = input_ok && ((REG * W)'(a_r) < (REG * W)'(n_r));
      end else begin
        input_ok = input_ok && ((REG * W)'(a_r) < ((REG * W)'(1) << X_BITS));
      end
    end else begin
      input_ok = input_ok && ((REG * W)'(a_r) < ((REG * W)'(1) << X_BITS))
              && ((REG * W)'(b_r) < ((REG * W)'(1) << X_BITS));
    end
  end

  // With rows = 2 the Montgomery quotient is A*B*n0 mod 2^(2W), and the
  // congruence becomes an identity without a division.
  localparam int unsigned EXACT_W = 4 * NB + 2;
  logic [    2*W-1:0] exact_q;
  logic [EXACT_W-1:0] exact_left;
  logic [EXACT_W-1:0] exact_right;
  logic               exact_ok;

  assign exact_q = (2 * W)'((EXACT_W)'(a_r) * (EXACT_W)'(b_r) * (EXACT_W)'(n0_r));
  assign exact_right = (EXACT_W)'(a_r) * (EXACT_W)'(b_r) + (EXACT_W)'(exact_q) * (EXACT_W)'(n_r);
  assign exact_left = (EXACT_W)'(product) << R_BITS;
  assign exact_ok    = (exact_left == exact_right)
                    || (exact_left + ((EXACT_W)'(n_r) << R_BITS) == exact_right);

  always_comb begin
    if (FV_MMX && FV_EXACT) begin
      result_ok = (product < (REG * W)'(n_r)) && exact_ok;
    end else if (FV_MMX) begin
      result_ok = (product < (REG * W)'(n_r)) && (left == right);
    end else begin
      result_ok = (product < ((REG * W)'(1) << OUT_BITS)) && (left == right);
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    assume (!i_restart);
    if (cycle_r != '0) begin
      assume (input_ok);
    end
    if (rst_n && done_r) begin
      assert (result_ok);
    end
    if (cycle_r >= 8'(FV_BOUND)) begin
      assert (done_r);
    end
  end
`else
  a_result :
  assert property (@(posedge i_clk) done_r |-> result_ok)
  else $error("array result wrong at small size");

  a_finished :
  assert property (@(posedge i_clk) (cycle_r >= 8'(FV_BOUND)) |-> done_r)
  else $error("array did not finish within %0d cycles", FV_BOUND);
`endif

endmodule
