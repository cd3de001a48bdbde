// =============================================================================
// fv_ram_echo.sv : key RAM stand-in that returns the address read
// =============================================================================

// Takes the place of the RAM wrapper in the key store proof. Every read returns
// its own address with good parity, so the proof can tell which slot and word
// reached a thread without holding 2048 words of state.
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

  logic [WIDTH-2:0] echo;
  logic [WIDTH-1:0] rdata_r;

  assign echo = (WIDTH - 1)'(i_addr);

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      rdata_r <= {^echo, echo};
    end
  end

  assign o_rdata = rdata_r;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_wdata;
  assign unused_wdata = ^i_wdata;
  // verilator lint_on UNUSEDSIGNAL

endmodule
