// =============================================================================
// ipk_tb_axi_check.sv : protocol assertions on the AXI4 manager port
// =============================================================================

module ipk_tb_axi_check (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_awvalid,
    input logic         i_awready,
    input logic [  3:0] i_awid,
    input logic [ 63:0] i_awaddr,
    input logic [  7:0] i_awlen,
    input logic [  2:0] i_awsize,
    input logic [  1:0] i_awburst,
    input logic [  3:0] i_awcache,
    input logic [  2:0] i_awprot,
    input logic         i_wvalid,
    input logic         i_wready,
    input logic [127:0] i_wdata,
    input logic [ 15:0] i_wstrb,
    input logic         i_wlast,
    input logic         i_bvalid,
    input logic         i_bready,
    input logic         i_arvalid,
    input logic         i_arready,
    input logic [  3:0] i_arid,
    input logic [ 63:0] i_araddr,
    input logic [  7:0] i_arlen,
    input logic [  2:0] i_arsize,
    input logic [  1:0] i_arburst,
    input logic [  3:0] i_arcache,
    input logic [  2:0] i_arprot,
    input logic         i_rvalid,
    input logic         i_rready
);

  localparam logic [2:0] SIZE_16 = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned WRITE_IDS = 3;
  localparam int unsigned READ_IDS = 8;

  int unsigned failures;
  initial failures = 0;

  // Beats of the write burst in progress, the oldest accepted address first
  logic [7:0] write_lens[$];
  int unsigned write_beat;
  initial write_beat = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_lens.delete();
      write_beat = 0;
    end else begin
      if (i_awvalid && i_awready) write_lens.push_back(i_awlen);
      if (i_wvalid && i_wready) begin
        if (write_beat == 32'(write_lens.size() > 0 ? write_lens[0] : 8'd0)) begin
          write_beat = 0;
          if (write_lens.size() > 0) void'(write_lens.pop_front());
        end else begin
          write_beat++;
        end
      end
    end
  end

  // wlast is judged against the burst length once its address has been seen
  logic expect_last;
  logic length_known;
  assign length_known = write_lens.size() > 0 || (i_awvalid && i_awready);
  assign expect_last  = write_beat == 32'(write_lens.size() > 0 ? write_lens[0] : i_awlen);

  // Last byte of a burst of 16-byte beats
  function automatic logic [63:0] burst_end(input logic [63:0] addr, input logic [7:0] len);
    return {addr[63:4], 4'h0} + 64'(len) * 64'd16 + 64'd15;
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid && !i_arready |=> i_arvalid && $stable({i_arid, i_araddr, i_arlen, i_arsize,
                                                        i_arburst, i_arcache, i_arprot}))
  else begin
    failures++;
    $display("[%0t] axi: ar_hold failed", $time);
  end

  aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid && !i_awready |=> i_awvalid && $stable({i_awid, i_awaddr, i_awlen, i_awsize,
                                                        i_awburst, i_awcache, i_awprot}))
  else begin
    failures++;
    $display("[%0t] axi: aw_hold failed", $time);
  end

  w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && !i_wready |=> i_wvalid && $stable({i_wdata, i_wstrb, i_wlast}))
  else begin
    failures++;
    $display("[%0t] axi: w_hold failed", $time);
  end

  ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid |-> i_arsize == SIZE_16 && i_arburst == BURST_INCR && i_arlen < MAX_BEATS &&
      i_arcache == CACHE_MODIFIABLE && i_arprot == 3'b000 && i_arid < READ_IDS)
  else begin
    failures++;
    $display("[%0t] axi: ar_shape failed", $time);
  end

  aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid |-> i_awsize == SIZE_16 && i_awburst == BURST_INCR && i_awlen < MAX_BEATS &&
      i_awcache == CACHE_MODIFIABLE && i_awprot == 3'b000 && i_awid < WRITE_IDS)
  else begin
    failures++;
    $display("[%0t] axi: aw_shape failed", $time);
  end

  ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid |-> i_araddr[63:12] == burst_end(i_araddr, i_arlen) >> 12)
  else begin
    failures++;
    $display("[%0t] axi: ar_page failed", $time);
  end

  aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid |-> i_awaddr[63:12] == burst_end(i_awaddr, i_awlen) >> 12)
  else begin
    failures++;
    $display("[%0t] axi: aw_page failed", $time);
  end

  w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && length_known |-> i_wlast == expect_last)
  else begin
    failures++;
    $display("[%0t] axi: w_last failed", $time);
  end

  // Outputs are low from the first edge of a reset on
  reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |->
      !i_awvalid && !i_wvalid && !i_bready && !i_arvalid && !i_rready)
  else begin
    failures++;
    $display("[%0t] axi: reset_quiet failed", $time);
  end
`endif

endmodule
