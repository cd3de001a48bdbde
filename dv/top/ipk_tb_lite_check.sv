// =============================================================================
// ipk_tb_lite_check.sv : response assertions on an AXI4-Lite subordinate
// =============================================================================

module ipk_tb_lite_check (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_bvalid,
    input logic        i_bready,
    input logic [ 1:0] i_bresp,
    input logic        i_rvalid,
    input logic        i_rready,
    input logic [31:0] i_rdata,
    input logic [ 1:0] i_rresp
);

  int unsigned failures;
  initial failures = 0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bvalid && !i_bready |=> i_bvalid && $stable(i_bresp))
  else begin
    failures++;
    $display("[%0t] lite: %m b_hold failed", $time);
  end

  r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rvalid && !i_rready |=> i_rvalid && $stable({i_rdata, i_rresp}))
  else begin
    failures++;
    $display("[%0t] lite: %m r_hold failed", $time);
  end

  b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_bvalid) && !$isunknown(i_rvalid))
  else begin
    failures++;
    $display("[%0t] lite: %m b_known failed", $time);
  end
`endif

endmodule
