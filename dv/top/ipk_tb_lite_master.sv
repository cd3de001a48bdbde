// =============================================================================
// ipk_tb_lite_master.sv : AXI4-Lite register master for the testbench
// =============================================================================

module ipk_tb_lite_master #(
    parameter int unsigned ADDR_W  = 13,
    parameter int unsigned TIMEOUT = 2000
) (
    input  logic              i_clk,
    output logic              o_awvalid,
    input  logic              i_awready,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [       2:0] o_awprot,
    output logic              o_wvalid,
    input  logic              i_wready,
    output logic [      31:0] o_wdata,
    output logic [       3:0] o_wstrb,
    input  logic              i_bvalid,
    output logic              o_bready,
    input  logic [       1:0] i_bresp,
    output logic              o_arvalid,
    input  logic              i_arready,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [       2:0] o_arprot,
    input  logic              i_rvalid,
    output logic              o_rready,
    input  logic [      31:0] i_rdata,
    input  logic [       1:0] i_rresp
);

  // Write orders: address and data together, address first, data first
  localparam int unsigned ORDER_BOTH = 0;
  localparam int unsigned ORDER_AW_FIRST = 1;
  localparam int unsigned ORDER_W_FIRST = 2;

  // Handshakes seen at each rising edge, read by the tasks after it
  logic        aw_taken;
  logic        w_taken;
  logic        b_taken;
  logic        b_seen;
  logic [ 1:0] b_resp;
  logic        ar_taken;
  logic        r_taken;
  logic [31:0] r_data;
  logic [ 1:0] r_resp;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_awprot  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_arprot  = '0;
    o_rready  = 1'b0;
  end

  always @(posedge i_clk) begin
    aw_taken <= o_awvalid && i_awready;
    w_taken  <= o_wvalid && i_wready;
    b_taken  <= o_bready && i_bvalid;
    b_seen   <= i_bvalid;
    b_resp   <= i_bresp;
    ar_taken <= o_arvalid && i_arready;
    r_taken  <= o_rready && i_rvalid;
    r_data   <= i_rdata;
    r_resp   <= i_rresp;
  end

  // ---------------------------------------------------------------------------
  // Drop every request
  // ---------------------------------------------------------------------------
  // The tasks drive on the falling edge, so nothing races the rising edge.
  task automatic idle();
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  // Runs until the response is taken, or for stop_after cycles when that is
  // nonzero, leaving the transfer open for a reset.
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input int unsigned order, input int unsigned stop_after, output logic [1:0] resp,
                       output bit ok);
    bit          aw_done;
    bit          w_done;
    int unsigned cycles;
    aw_done   = 1'b0;
    w_done    = 1'b0;
    cycles    = 0;
    ok        = 1'b0;
    resp      = 2'b00;
    o_awaddr  = addr;
    o_awprot  = 3'b000;
    o_wdata   = data;
    o_wstrb   = strb;
    o_awvalid = (order != ORDER_W_FIRST);
    o_wvalid  = (order != ORDER_AW_FIRST);
    o_bready  = 1'b0;
    forever begin
      @(negedge i_clk);
      cycles++;
      if (b_seen && !(aw_done && w_done)) begin
        $display("[%0t] lite: write response before address and data were taken", $time);
        return;
      end
      if (aw_taken) begin
        aw_done   = 1'b1;
        o_awvalid = 1'b0;
      end
      if (w_taken) begin
        w_done   = 1'b1;
        o_wvalid = 1'b0;
      end
      if (b_taken) begin
        resp     = b_resp;
        o_bready = 1'b0;
        ok       = 1'b1;
        return;
      end

      // The held channel follows a few cycles later
      if (cycles == 3 && !aw_done && order == ORDER_W_FIRST) o_awvalid = 1'b1;
      if (cycles == 3 && !w_done && order == ORDER_AW_FIRST) o_wvalid = 1'b1;
      if (aw_done && w_done) o_bready = 1'b1;
      if (stop_after != 0 && cycles >= stop_after) begin
        ok = 1'b1;
        return;
      end
      if (cycles > TIMEOUT) return;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task automatic read(input logic [ADDR_W-1:0] addr, input int unsigned stop_after, output logic [31:0] data,
                      output logic [1:0] resp, output bit ok);
    bit          ar_done;
    int unsigned cycles;
    ar_done   = 1'b0;
    cycles    = 0;
    ok        = 1'b0;
    data      = '0;
    resp      = 2'b00;
    o_araddr  = addr;
    o_arprot  = 3'b000;
    o_arvalid = 1'b1;
    o_rready  = (stop_after == 0);
    forever begin
      @(negedge i_clk);
      cycles++;
      if (r_taken && !ar_done) begin
        $display("[%0t] lite: read data before the address was taken", $time);
        return;
      end
      if (ar_taken) begin
        ar_done   = 1'b1;
        o_arvalid = 1'b0;
      end
      if (r_taken) begin
        data     = r_data;
        resp     = r_resp;
        o_rready = 1'b0;
        ok       = 1'b1;
        return;
      end
      if (stop_after != 0 && cycles >= stop_after) begin
        ok = 1'b1;
        return;
      end
      if (cycles > TIMEOUT) return;
    end
  endtask

endmodule
