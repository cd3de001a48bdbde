// =============================================================================
// ipk_ram_sp.sv : single-port RAM wrapper with behavioral model
// =============================================================================

module ipk_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 65,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Read data holds its value between reads, like the macro's output latch.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
