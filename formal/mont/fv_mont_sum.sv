// =============================================================================
// fv_mont_sum.sv : bound of a row sum, column by column
// =============================================================================

module fv_mont_sum #(
    parameter  int unsigned FV_WORD_W = 8,
    parameter  int unsigned FV_WORDS  = 2,
    parameter  bit          FV_SMALL  = 1'b0,
    localparam int unsigned W         = FV_WORD_W,
    localparam int unsigned REG       = FV_WORDS + 3,
    localparam int unsigned MW        = FV_WORDS + 2,
    localparam int unsigned CELLS     = FV_WORDS + 4
) (
    input logic                        i_clk,
    input logic [REG*W-1:0]            i_t,
    input logic [REG*W-1:0]            i_b,
    input logic [ MW*W-1:0]            i_m,
    input logic [CELLS-1:0][2*W-1:0]   i_ab,
    input logic [CELLS-1:0][2*W-1:0]   i_qm
);

  // A small last MM digit is below 2^(W/4), so its products are at most
  // (2^(W/4) - 1) times their B word. Every bound is written as
  // (x << bits) - x, which the solver adds up far more easily than a product.
  localparam int unsigned A_BITS = FV_SMALL ? W / 4 : W;
  localparam int unsigned X_BITS = W * (FV_WORDS + 2) + W / 4;
  localparam int unsigned MM_BITS = W * (FV_WORDS + 1) + W / 2;
  localparam int unsigned SUM_W = W * (CELLS + 1) + 4;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [2*W-1:0] wprod_t;

  function automatic sum_t scaled(sum_t value, int bits);
    return (value << bits) - value;
  endfunction

  // ---------------------------------------------------------------------------
  // Operands, taken in the first cycle
  // ---------------------------------------------------------------------------
  logic [REG*W-1:0]          t_r;
  logic [REG*W-1:0]          b_r;
  logic [ MW*W-1:0]          m_r;
  logic [CELLS-1:0][2*W-1:0] ab_r;
  logic [CELLS-1:0][2*W-1:0] qm_r;
  logic [      3:0]          column_r = '0;

  always_ff @(posedge i_clk) begin
    if (column_r == '0) begin
      t_r  <= i_t;
      b_r  <= i_b;
      m_r  <= i_m;
      ab_r <= i_ab;
      qm_r <= i_qm;
    end
    if (column_r != 4'(CELLS + 4)) begin
      column_r <= column_r + 4'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums over the low columns
  // ---------------------------------------------------------------------------
  sum_t ab_sum [CELLS+1];
  sum_t qm_sum [CELLS+1];
  sum_t b_low  [CELLS+1];
  sum_t m_low  [CELLS+1];
  logic product_ok;

  always_comb begin
    ab_sum[0]  = '0;
    qm_sum[0]  = '0;
    b_low[0]   = '0;
    m_low[0]   = '0;
    product_ok = 1'b1;
    for (int column = 0; column < int'(CELLS); column++) begin
      wprod_t b_part;
      wprod_t m_part;
      b_part = (column < int'(REG)) ? wprod_t'(b_r[column*W+:W]) : '0;
      m_part = (column < int'(MW)) ? wprod_t'(m_r[column*W+:W]) : '0;
      product_ok = product_ok && (sum_t'(ab_r[column]) <= scaled(sum_t'(b_part), A_BITS))
                && (sum_t'(qm_r[column]) <= scaled(sum_t'(m_part), W));
      ab_sum[column+1] = ab_sum[column] + (sum_t'(ab_r[column]) << (W * column));
      qm_sum[column+1] = qm_sum[column] + (sum_t'(qm_r[column]) << (W * column));
      b_low[column+1] = b_low[column] | (sum_t'(b_part) << (W * column));
      m_low[column+1] = m_low[column] | (sum_t'(m_part) << (W * column));
    end
  end

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  // Step k + 1 checks the sums over the k low columns, so every step adds one
  // column to a bound proved at the step before. The last three steps add the
  // two sums, then T, and then compare with the bound.
  logic column_ok;
  logic total_ok;
  logic t_below;
  sum_t limit;
  sum_t products;
  sum_t products_max;
  sum_t total;

  always_comb begin
    column_ok = 1'b1;
    for (int column = 0; column <= int'(CELLS); column++) begin
      if (int'(column_r) == column + 1) begin
        column_ok = (ab_sum[column] <= scaled(b_low[column], A_BITS))
                 && (qm_sum[column] <= scaled(m_low[column], W));
      end
    end
  end

  assign products     = ab_sum[CELLS] + qm_sum[CELLS];
  assign products_max = scaled(sum_t'(b_r), A_BITS) + scaled(sum_t'(m_r), W);
  assign total        = sum_t'(t_r) + products;
  assign limit        = sum_t'(b_r) + sum_t'(m_r);
  assign t_below      = sum_t'(t_r) < limit;

  // The bounds are sums of shifted operands, so that the solver sees them as
  // products_max + limit with the subtracted terms cancelled
  always_comb begin
    if (FV_SMALL) begin
      total_ok = (total < (sum_t'(1) << (MM_BITS + W)) + (sum_t'(m_r) << W))
              || !(sum_t'(b_r) < (sum_t'(1) << X_BITS));
    end else begin
      total_ok = total < (sum_t'(b_r) << W) + (sum_t'(m_r) << W);
    end
    total_ok = total_ok || !t_below;
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (column_r != '0) begin
      assume (product_ok);
      assert (column_ok);
    end
    if (column_r == 4'(CELLS + 2)) begin
      assert (products <= products_max);
    end
    if (column_r == 4'(CELLS + 3)) begin
      assert (!t_below || (total < products_max + limit));
    end
    if (column_r == 4'(CELLS + 4)) begin
      assert (total_ok);
    end
  end
`endif

endmodule
