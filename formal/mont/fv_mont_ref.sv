// =============================================================================
// fv_mont_ref.sv : word-level rows of one array operation
// =============================================================================

module fv_mont_ref #(
    parameter  int unsigned WORD_W = 8,
    parameter  int unsigned WORDS  = 2,
    parameter  int unsigned ROWS   = 2,
    parameter  bit          MMX    = 1'b1,
    localparam int unsigned W      = WORD_W,
    localparam int unsigned REG    = WORDS + 3,
    localparam int unsigned MW     = WORDS + 2,
    localparam int unsigned CELLS  = WORDS + 4
) (
    input  logic [REG*W-1:0]                       i_t,
    input  logic [REG*W-1:0]                       i_a,
    input  logic [REG*W-1:0]                       i_b,
    input  logic [ MW*W-1:0]                       i_m,
    input  logic [    W-1:0]                       i_n0,
    output logic [ ROWS-1:0][CELLS-1:0][    W-1:0] o_word,
    output logic [ ROWS-1:0][CELLS-1:0][      2:0] o_carry,
    output logic [ ROWS-1:0][CELLS-1:0][  2*W-1:0] o_ab,
    output logic [ ROWS-1:0][CELLS-1:0][  2*W-1:0] o_qm,
    output logic [ ROWS-1:0][      W-1:0]          o_guess,
    output logic [ ROWS-1:0][    2*W-1:0]          o_guess_n0,
    output logic [ ROWS-1:0][      W-1:0]          o_quot,
    output logic [REG*W-1:0]                       o_sum,
    output logic [REG*W-1:0]                       o_result
);

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  // Row i + 1 takes words 1 to s + 3 of row i as its partial result.
  logic [ROWS:0][REG*W-1:0] partial;

  assign partial[0] = i_t;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    fv_mont_row #(
        .WORD_W(W),
        .WORDS (WORDS),
        .MMX   (MMX)
    ) u_row (
        .i_t       (partial[row]),
        .i_digit   (i_a[row*W+:W]),
        .i_b       (i_b),
        .i_m       (i_m),
        .i_n0      (i_n0),
        .o_word    (o_word[row]),
        .o_carry   (o_carry[row]),
        .o_ab      (o_ab[row]),
        .o_qm      (o_qm[row]),
        .o_guess   (o_guess[row]),
        .o_guess_n0(o_guess_n0[row]),
        .o_quot    (o_quot[row])
    );

    for (genvar index = 0; index < REG; index++) begin : g_shift
      assign partial[row+1][index*W+:W] = o_word[row][index+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Result and final subtraction
  // ---------------------------------------------------------------------------
  logic [REG*W:0] difference;

  assign o_sum = partial[ROWS];
  assign difference = {1'b0, o_sum} - (REG * W + 1)'(i_m);
  assign o_result = (MMX && !difference[REG*W]) ? difference[REG*W-1:0] : o_sum;

endmodule
