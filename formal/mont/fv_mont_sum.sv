// =============================================================================
// fv_mont_sum.sv : row sum bound, one column per cycle
// =============================================================================

module fv_mont_sum #(
    parameter  int unsigned FV_WORD_W = 8,
    parameter  bit          FV_SMALL  = 1'b0,
    localparam int unsigned W         = FV_WORD_W
) (
    input logic           i_clk,
    input logic           i_start,
    input logic           i_end,
    input logic [  W-1:0] i_t,
    input logic [  W-1:0] i_b,
    input logic [  W-1:0] i_m,
    input logic [  W-1:0] i_x,
    input logic [2*W-1:0] i_ab,
    input logic [2*W-1:0] i_qm
);

  // Each signed carry holds the part of a difference above the columns taken
  // so far. Its sign at the end is the sign of the difference, so no wide value
  // is ever compared.
  localparam int unsigned CARRY_W = W + 8;
  localparam int unsigned COLUMN_W = 2 * W + 12;
  localparam int unsigned SMALL_A = (1 << (W / 4)) - 1;

  typedef logic signed [CARRY_W-1:0] carry_t;
  typedef logic signed [COLUMN_W-1:0] column_t;

  function automatic column_t widen(logic [2*W-1:0] value);
    return column_t'({1'b0, value});
  endfunction

  function automatic carry_t upper(column_t value);
    return carry_t'(value >>> W);
  endfunction

  // ---------------------------------------------------------------------------
  // Column inputs
  // ---------------------------------------------------------------------------
  // Word products are bounded by their B or M word as the words task proves:
  // 2^W - 1 times, or SMALL_A times after a last MM digit below 2^(W/4). All
  // words are zero from the end marker on. A start marks column 0 of a new
  // row, which sees the initial carries.
  logic    ended_r = 1'b0;
  logic    ended;
  logic    column_ok;
  column_t b_word;
  column_t m_word;
  column_t t_word;
  column_t x_word;
  column_t ab_word;
  column_t qm_word;

  assign b_word  = widen((2 * W)'(i_b));
  assign m_word  = widen((2 * W)'(i_m));
  assign t_word  = widen((2 * W)'(i_t));
  assign x_word  = widen((2 * W)'(i_x));
  assign ab_word = widen(i_ab);
  assign qm_word = widen(i_qm);

  always_comb begin
    column_ok = (qm_word <= (m_word <<< W) - m_word);
    if (FV_SMALL) begin
      column_ok = column_ok && (ab_word <= column_t'(SMALL_A) * b_word);
    end else begin
      column_ok = column_ok && (ab_word <= (b_word <<< W) - b_word);
    end
    if (ended || i_end) begin
      column_ok = column_ok && (i_t == '0) && (i_b == '0) && (i_m == '0) && (i_x == '0)
               && (i_ab == '0) && (i_qm == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Differences, carried column by column
  // ---------------------------------------------------------------------------
  // limit  L = 2^W·(B + M), or 4X + 2^W·M after a small digit
  // sum    D = L - S - 1 with S = T + sum(ab_j·2^(Wj)) + sum(qm_j·2^(Wj))
  // lower  E = B + M - T - 1
  // upper  F = X - B - 1, used after a small digit only
  // The 2^W factor puts the B and M words of column j into column j + 1,
  // which pending_r holds.
  carry_t  sum_carry_r = -carry_t'(1);
  carry_t  lower_carry_r = -carry_t'(1);
  carry_t  upper_carry_r = -carry_t'(1);
  column_t pending_r = '0;
  carry_t  sum_carry;
  carry_t  lower_carry;
  carry_t  upper_carry;
  column_t pending;
  column_t limit_word;
  column_t sum_column;
  column_t lower_column;
  column_t upper_column;

  assign ended        = ended_r && !i_start;
  assign sum_carry    = i_start ? -carry_t'(1) : sum_carry_r;
  assign lower_carry  = i_start ? -carry_t'(1) : lower_carry_r;
  assign upper_carry  = i_start ? -carry_t'(1) : upper_carry_r;
  assign pending      = i_start ? '0 : pending_r;

  assign limit_word   = pending + (FV_SMALL ? (x_word <<< 2) : '0);
  assign sum_column   = column_t'(sum_carry) + limit_word - t_word - ab_word - qm_word;
  assign lower_column = column_t'(lower_carry) + b_word + m_word - t_word;
  assign upper_column = column_t'(upper_carry) + x_word - b_word;

  always_ff @(posedge i_clk) begin
    sum_carry_r   <= upper(sum_column);
    lower_carry_r <= upper(lower_column);
    upper_carry_r <= upper(upper_column);
    pending_r     <= FV_SMALL ? m_word : b_word + m_word;
    ended_r       <= ended || i_end;
  end

  // ---------------------------------------------------------------------------
  // Invariant and bound
  // ---------------------------------------------------------------------------
  // The invariant compares the carries alone. The bound is read once the
  // last pending word has been taken, where each carry has the sign of its
  // difference: E >= 0 and F >= 0 give D >= 0, that is S < L.
  logic carry_range;
  logic carry_order;
  logic closed;
  logic bound_ok;

  assign carry_range = (sum_carry_r >= -carry_t'(1024)) && (sum_carry_r <= carry_t'(8))
                    && (lower_carry_r >= -carry_t'(1)) && (lower_carry_r <= carry_t'(1))
                    && (upper_carry_r >= -carry_t'(1)) && (upper_carry_r <= carry_t'(0));
  assign carry_order = FV_SMALL
                     ? (column_t'(sum_carry_r) + pending_r
                        >= column_t'(lower_carry_r) + (column_t'(upper_carry_r) <<< 2))
                     : (column_t'(sum_carry_r) + pending_r >= column_t'(lower_carry_r));
  assign closed      = ended_r && (pending_r == '0);
  assign bound_ok    = !closed || (lower_carry_r < 0) || (FV_SMALL && (upper_carry_r < 0))
                    || (sum_carry_r >= 0);

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    assume (column_ok);
    assert (carry_range);
    assert (carry_order);
    assert (bound_ok);
  end
`else
  a_sum_range :
  assert property (@(posedge i_clk) carry_range)
  else $error("row sum carry out of range");

  a_sum_carry :
  assert property (@(posedge i_clk) carry_order)
  else $error("row sum carry below the operand carries");

  a_sum_bound :
  assert property (@(posedge i_clk) bound_ok)
  else $error("row sum reaches its bound");
`endif

endmodule
