// =============================================================================
// fv_ram_cut.sv : RAM wrapper cut to its gated ports for proofs
// =============================================================================

module ipk_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 65,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // The array's contents and read data depend only on the enable, on the
  // address while enabled and on the data while written. Only these reach the
  // box, so two designs that drive them alike see the same read data.
  fv_ram_box #(
      .AW   (AW),
      .WIDTH(WIDTH)
  ) u_box (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_en && i_we),
      .i_addr (i_en ? i_addr : '0),
      .i_wdata((i_en && i_we) ? i_wdata : '0),
      .o_rdata(o_rdata)
  );

endmodule
