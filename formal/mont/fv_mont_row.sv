// =============================================================================
// fv_mont_row.sv : one row of the word-level recurrence
// =============================================================================

module fv_mont_row #(
    parameter  int unsigned WORD_W = 8,
    parameter  int unsigned WORDS  = 2,
    parameter  bit          MMX    = 1'b1,
    localparam int unsigned W      = WORD_W,
    localparam int unsigned REG    = WORDS + 3,
    localparam int unsigned MW     = WORDS + 2,
    localparam int unsigned CELLS  = WORDS + 4
) (
    input  logic [REG*W-1:0]            i_t,
    input  logic [    W-1:0]            i_digit,
    input  logic [REG*W-1:0]            i_b,
    input  logic [ MW*W-1:0]            i_m,
    input  logic [    W-1:0]            i_n0,
    output logic [CELLS-1:0][W-1:0]     o_word,
    output logic [CELLS-1:0][    2:0]   o_carry,
    output logic [CELLS-1:0][2*W-1:0]   o_ab,
    output logic [CELLS-1:0][2*W-1:0]   o_qm,
    output logic [    W-1:0]            o_guess,
    output logic [  2*W-1:0]            o_guess_n0,
    output logic [    W-1:0]            o_quot
);

  typedef logic [W-1:0] rword_t;
  typedef logic [2*W-1:0] rprod_t;

  function automatic rword_t t_word(int index);
    return (index < int'(REG)) ? i_t[index*W+:W] : '0;
  endfunction

  function automatic rword_t b_word(int index);
    return (index < int'(REG)) ? i_b[index*W+:W] : '0;
  endfunction

  function automatic rword_t m_word(int index);
    return (index < int'(MW)) ? i_m[index*W+:W] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Word products and quotient
  // ---------------------------------------------------------------------------
  rprod_t ab[CELLS];
  rprod_t qm[CELLS];
  rword_t guess;
  rprod_t guess_n0;
  rword_t quot;

  always_comb begin
    for (int column = 0; column < int'(CELLS); column++) begin
      ab[column] = rprod_t'(i_digit) * rprod_t'(b_word(column));
    end
  end

  // MM takes T_0 + a·b_0 as it is, MMX multiplies it by n0
  assign guess    = t_word(0) + ab[0][W-1:0];
  assign guess_n0 = MMX ? rprod_t'(guess) * rprod_t'(i_n0) : '0;
  assign quot     = MMX ? guess_n0[W-1:0] : guess;

  assign o_guess    = guess;
  assign o_guess_n0 = guess_n0;
  assign o_quot     = quot;

  // ---------------------------------------------------------------------------
  // Products and cells
  // ---------------------------------------------------------------------------
  // MM replaces q·m of cells 0 and 1 (both modulus words all ones) by +q at
  // cell 2, the low word of cell 0 being dropped.
  always_comb begin
    for (int column = 0; column < int'(CELLS); column++) begin
      qm[column] = (!MMX && column < 2) ? '0 : rprod_t'(quot) * rprod_t'(m_word(column));
    end
  end

  fv_mont_cells #(
      .WORD_W(W),
      .WORDS (WORDS),
      .MMX   (MMX)
  ) u_cells (
      .i_t    (i_t),
      .i_ab   (o_ab),
      .i_qm   (o_qm),
      .i_quot (quot),
      .o_word (o_word),
      .o_carry(o_carry)
  );

  always_comb begin
    for (int column = 0; column < int'(CELLS); column++) begin
      o_ab[column] = ab[column];
      o_qm[column] = qm[column];
    end
  end

endmodule
