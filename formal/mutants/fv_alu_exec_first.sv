// =============================================================================
// fv_alu_exec_first.sv : execute stage whose first beat opens a pass
// =============================================================================

module fv_alu_exec_first
  import ipk_pkg::*;
  import ipk_alu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                          i_beat_valid,
    input  word_t      [ALU_RD_PORTS-1:0] i_beat_data,
    input  beat_tag_t                     i_beat_tag,
    input  beat_prep_t                    i_beat_prep,
    output logic                          o_beat_pop,
    output logic                          o_retire,

    output logic    [ALU_WR_PORTS-1:0] o_mem_wr_valid,
    output opaddr_t [ALU_WR_PORTS-1:0] o_mem_wr_addr,
    output word_t   [ALU_WR_PORTS-1:0] o_mem_wr_data,
    input  logic    [ALU_WR_PORTS-1:0] i_mem_wr_grant,

    output logic    [ALU_WR_PORTS-1:0] o_wr_valid,
    output opaddr_t [ALU_WR_PORTS-1:0] o_wr_addr,
    output logic                       o_flag,
    output logic    [  ALU_XVAL_W-1:0] o_xval
);

  // The lane starts the beat counter of every operation and pass at 0, so the
  // first beat it hands over after reset opens a pass. Any other input is
  // passed through unchanged.
  logic      beat_pop;
  logic      beat_pop_r;
  logic      popped_r;
  beat_tag_t tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_r <= 1'b0;
    end else if (beat_pop) begin
      popped_r <= 1'b1;
    end
  end

  // The pop leaves through a register, so that the equivalence checker, which
  // cuts the design at its outputs, does not cut the pop from popped_r.
  always_ff @(posedge i_clk) begin
    beat_pop_r <= beat_pop;
  end

  assign o_beat_pop = beat_pop_r;

  always_comb begin
    tag = i_beat_tag;
    if (!popped_r) begin
      tag.first = 1'b1;
    end
  end

  ipk_alu_exec u_exec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .i_beat_data   (i_beat_data),
      .i_beat_tag    (tag),
      .i_beat_prep   (i_beat_prep),
      .o_beat_pop    (beat_pop),
      .o_retire      (o_retire),
      .o_mem_wr_valid(o_mem_wr_valid),
      .o_mem_wr_addr (o_mem_wr_addr),
      .o_mem_wr_data (o_mem_wr_data),
      .i_mem_wr_grant(i_mem_wr_grant),
      .o_wr_valid    (o_wr_valid),
      .o_wr_addr     (o_wr_addr),
      .o_flag        (o_flag),
      .o_xval        (o_xval)
  );

endmodule
