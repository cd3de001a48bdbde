// =============================================================================
// ipk_tb_entropy.sv : entropy source model with stalls
// =============================================================================

module ipk_tb_entropy (
    input  logic        i_clk,
    output logic        o_valid,
    input  logic        i_ready,
    output logic [63:0] o_data
);

  longint unsigned state;
  int unsigned     stall_cycles;
  longint unsigned words_taken;
  bit              fixed;
  longint unsigned fixed_word;

  initial begin
    state        = 64'h0123456789ABCDEF;
    stall_cycles = 0;
    words_taken  = 0;
    fixed        = 1'b0;
    fixed_word   = 0;
    o_valid      = 1'b1;
    o_data       = 64'h0123456789ABCDEF;
  end

  function automatic void seed(input longint unsigned value);
    state = value ^ 64'hD1B54A32D192ED03;
    if (state == 0) state = 1;
    fixed = 1'b0;
  endfunction

  function automatic void stall(input int unsigned cycles);
    stall_cycles = cycles;
  endfunction

  // Every word the given value, for the blinding corner cases
  function automatic void fix(input longint unsigned value);
    fixed      = 1'b1;
    fixed_word = value;
  endfunction

  function automatic void unfix();
    fixed = 1'b0;
  endfunction

  function automatic longint unsigned next_word();
    if (fixed) return fixed_word;
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // A word stays on the port until taken
  always @(posedge i_clk) begin
    if (o_valid && i_ready) begin
      words_taken++;
      o_data <= next_word();
    end else if (fixed) begin
      o_data <= fixed_word;
    end
    if (!o_valid || i_ready) begin
      if (stall_cycles > 0) begin
        stall_cycles--;
        o_valid <= 1'b0;
      end else begin
        o_valid <= 1'b1;
      end
    end
  end

endmodule
