// =============================================================================
// fv_mont_step.sv : row step and final subtraction of the recurrence
// =============================================================================

module fv_mont_step #(
    parameter  int unsigned FV_WORD_W = 8,
    parameter  int unsigned FV_WORDS  = 2,
    parameter  bit          FV_MMX    = 1'b1,
    parameter  int unsigned FV_CHECK  = 0,
    localparam int unsigned W         = FV_WORD_W,
    localparam int unsigned REG       = FV_WORDS + 3,
    localparam int unsigned MW        = FV_WORDS + 2,
    localparam int unsigned CELLS     = FV_WORDS + 4
) (
    input logic             i_clk,
    input logic [REG*W-1:0] i_t,
    input logic [    W-1:0] i_digit,
    input logic [REG*W-1:0] i_b,
    input logic [ MW*W-1:0] i_m,
    input logic [    W-1:0] i_n0,
    input logic [    W-1:0] i_quot,
    input logic [CELLS-1:0][2*W-1:0] i_ab,
    input logic [CELLS-1:0][2*W-1:0] i_qm
);

  localparam int unsigned X_BITS = W * (FV_WORDS + 2) + W / 4;
  localparam int unsigned MM_BITS = W * (FV_WORDS + 1) + W / 2;
  localparam int unsigned SUM_W = W * CELLS + 4;
  localparam int unsigned WIDE_W = W * REG + 2;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // ---------------------------------------------------------------------------
  // One row from a free partial result
  // ---------------------------------------------------------------------------
  logic [CELLS-1:0][    W-1:0] word;
  logic [CELLS-1:0][      2:0] carry;
  logic [CELLS-1:0][  2*W-1:0] ab;
  logic [CELLS-1:0][  2*W-1:0] qm;
  logic [    W-1:0]            guess;
  logic [  2*W-1:0]            guess_n0;
  logic [    W-1:0]            quot;
  logic [REG*W-1:0]            next;
  logic [REG*W-1:0]            result;

  fv_mont_ref #(
      .WORD_W(W),
      .WORDS (FV_WORDS),
      .ROWS  (1),
      .MMX   (FV_MMX)
  ) u_ref (
      .i_t       (i_t),
      .i_a       ((REG * W)'(i_digit)),
      .i_b       (i_b),
      .i_m       (i_m),
      .i_n0      (i_n0),
      .o_word    (word),
      .o_carry   (carry),
      .o_ab      (ab),
      .o_qm      (qm),
      .o_guess   (guess),
      .o_guess_n0(guess_n0),
      .o_quot    (quot),
      .o_sum     (next),
      .o_result  (result)
  );

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  // MMX: M = N odd, n0·N = -1 mod 2^W, B below N. MM: M = N^, whose two low
  // words are all ones, and B below X. Either way T is below B + M.
  wide_t limit;
  logic  modulus_ok;
  logic  operand_ok;

  assign limit = wide_t'(i_b) + wide_t'(i_m);

  always_comb begin
    if (FV_MMX) begin
      modulus_ok = i_m[0] && (i_m[MW*W-1:FV_WORDS*W] == '0)
                && (W'(i_n0 * i_m[W-1:0]) == {W{1'b1}});
      operand_ok = wide_t'(i_b) < wide_t'(i_m);
    end else begin
      modulus_ok = (i_m[2*W-1:0] == {(2 * W) {1'b1}});
      operand_ok = wide_t'(i_b) < (wide_t'(1) << X_BITS);
    end
    operand_ok = operand_ok && (wide_t'(i_t) < limit);
  end

  // ---------------------------------------------------------------------------
  // Cell sums
  // ---------------------------------------------------------------------------
  // For any word products, every cell's word and carry hold its whole sum, so
  // the row's words and last carry add up to T plus the shifted products (and
  // q·2^(2W) for MM).
  typedef logic [2*W-1:0] csum_t;

  logic [CELLS-1:0][W-1:0] cell_word;
  logic [CELLS-1:0][  2:0] cell_carry;
  logic [CELLS-1:0]        cell_ok;
  logic                    exact_ok;

  fv_mont_cells #(
      .WORD_W(W),
      .WORDS (FV_WORDS),
      .MMX   (FV_MMX)
  ) u_cells (
      .i_t    (i_t),
      .i_ab   (i_ab),
      .i_qm   (i_qm),
      .i_quot (i_quot),
      .o_word (cell_word),
      .o_carry(cell_carry)
  );

  always_comb begin
    for (int column = 0; column < int'(CELLS); column++) begin
      csum_t terms;
      terms = csum_t'(i_ab[column][W-1:0]) + csum_t'(i_qm[column][W-1:0]);
      if (column < int'(REG)) begin
        terms = terms + csum_t'(i_t[column*W+:W]);
      end
      if (column > 0) begin
        terms = terms + csum_t'(i_ab[column-1][2*W-1:W]) + csum_t'(i_qm[column-1][2*W-1:W])
              + csum_t'(cell_carry[column-1]);
      end
      if (!FV_MMX && column == 2) begin
        terms = terms + csum_t'(i_quot);
      end
      cell_ok[column] = ({cell_carry[column], cell_word[column]} == (W + 3)'(terms))
                     && (terms < csum_t'(1 << (W + 3)));
    end
  end

  assign exact_ok = &cell_ok;

  // The low word of a row is zero for MMX, and q for MM, which applies the -q
  // of q·(2^(2W) - 1) when it is dropped
  logic low_ok;

  assign low_ok = (word[0] == (FV_MMX ? '0 : quot));

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  // Every word product is at most (2^W - 1) times its B or M word, or
  // (2^(W/4) - 1) times for a last MM digit below 2^(W/4), both written as
  // (x << bits) - x. With word products so bounded, S = T + a·B + q·M stays
  // below 2^W·(B + M), and below 2^W·(2^(W(s+1)+W/2) + M) after a small last
  // digit. An MMX sum T' below 2N leaves the subtraction below N and
  // congruent.
  localparam int unsigned SMALL = 1 << (W / 4);

  typedef logic [2*W-1:0] wprod_t;

  logic small_digit;
  logic word_ok;
  logic product_ok;
  sum_t row_value;
  logic bound_ok;
  logic last_ok;
  logic result_ok;

  assign small_digit = i_digit < W'(SMALL);

  always_comb begin
    word_ok    = 1'b1;
    product_ok = 1'b1;
    row_value  = sum_t'(i_t);
    for (int column = 0; column < int'(CELLS); column++) begin
      wprod_t b_part;
      wprod_t m_part;
      wprod_t ab_real;
      wprod_t qm_real;
      b_part  = (column < int'(REG)) ? wprod_t'(i_b[column*W+:W]) : '0;
      m_part  = (column < int'(MW)) ? wprod_t'(i_m[column*W+:W]) : '0;
      ab_real = wprod_t'(i_digit) * b_part;
      qm_real = wprod_t'(i_quot) * m_part;
      word_ok = word_ok && (ab_real <= (b_part << W) - b_part)
             && (qm_real <= (m_part << W) - m_part)
             && (!small_digit || (ab_real <= (b_part << (W / 4)) - b_part));
      product_ok = product_ok && (i_ab[column] <= (b_part << W) - b_part)
                && (i_qm[column] <= (m_part << W) - m_part)
                && (!small_digit || (i_ab[column] <= (b_part << (W / 4)) - b_part));
      row_value = row_value + (sum_t'(i_ab[column]) << (W * column))
                + (sum_t'(i_qm[column]) << (W * column));
    end
  end

  assign bound_ok = row_value < (sum_t'(limit) << W);
  assign last_ok = FV_MMX || !small_digit
                || (row_value < (((sum_t'(1) << MM_BITS) + sum_t'(i_m)) << W));
  assign result_ok = !FV_MMX || !(wide_t'(next) < 2 * wide_t'(i_m))
                  || ((wide_t'(result) < wide_t'(i_m))
                      && ((result == next) || (wide_t'(result) + wide_t'(i_m) == wide_t'(next))));

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    assume (modulus_ok);
    assume (operand_ok);
    case (FV_CHECK)
      0: assert (exact_ok);
      1: assert (low_ok);
      default: begin
        assert (word_ok);
        assert (result_ok);
      end
    endcase
  end
`else
  a_row_exact :
  assert property (@(posedge i_clk) exact_ok)
  else $error("a row cell overflows its word and carry");

  a_row_low :
  assert property (@(posedge i_clk) (modulus_ok && operand_ok) |-> low_ok)
  else $error("low word of the row is not cleared");

  a_row_words :
  assert property (@(posedge i_clk) word_ok)
  else $error("word product above its bound");

  a_row_bound :
  assert property (@(posedge i_clk) (modulus_ok && operand_ok && product_ok) |-> (bound_ok && last_ok && result_ok))
  else $error("row of the recurrence leaves its bound");
`endif

endmodule
