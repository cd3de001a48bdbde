// =============================================================================
// fv_mont_cells.sv : word additions of one recurrence row
// =============================================================================

module fv_mont_cells #(
    parameter  int unsigned WORD_W = 8,
    parameter  int unsigned WORDS  = 2,
    parameter  bit          MMX    = 1'b1,
    localparam int unsigned W      = WORD_W,
    localparam int unsigned REG    = WORDS + 3,
    localparam int unsigned CELLS  = WORDS + 4
) (
    input  logic [REG*W-1:0]            i_t,
    input  logic [CELLS-1:0][2*W-1:0]   i_ab,
    input  logic [CELLS-1:0][2*W-1:0]   i_qm,
    input  logic [    W-1:0]            i_quot,
    output logic [CELLS-1:0][  W-1:0]   o_word,
    output logic [CELLS-1:0][    2:0]   o_carry
);

  typedef logic [W+2:0] rtotal_t;

  function automatic logic [W-1:0] t_word(int index);
    return (index < int'(REG)) ? i_t[index*W+:W] : '0;
  endfunction

  // The high words of a cell's products are added in the next cell. MM has no
  // q·m in cells 0 and 1 and adds q at cell 2 instead.
  always_comb begin
    for (int column = 0; column < int'(CELLS); column++) begin
      rtotal_t total;
      total = rtotal_t'(t_word(column)) + rtotal_t'(i_ab[column][W-1:0])
            + rtotal_t'(i_qm[column][W-1:0]);
      if (column > 0) begin
        total = total + rtotal_t'(i_ab[column-1][2*W-1:W]) + rtotal_t'(i_qm[column-1][2*W-1:W])
              + rtotal_t'(o_carry[column-1]);
      end
      if (!MMX && column == 2) begin
        total = total + rtotal_t'(i_quot);
      end
      o_word[column]  = total[W-1:0];
      o_carry[column] = total[W+2:W];
    end
  end

endmodule
