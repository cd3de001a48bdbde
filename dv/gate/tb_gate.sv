// =============================================================================
// tb_gate.sv : reset and register test of the engine netlist
// =============================================================================

module tb_gate;
  import ipk_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SWEEP_LIMIT = 40000;

  // Responses
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Host global page
  localparam logic [HOST_AW-1:0] HOST_ID = 'h000;
  localparam logic [HOST_AW-1:0] HOST_VERSION = 'h004;
  localparam logic [HOST_AW-1:0] HOST_STATUS = 'h008;
  localparam logic [HOST_AW-1:0] HOST_BUS_BUDGET = 'h00C;
  localparam logic [HOST_AW-1:0] HOST_IRQ_STATUS = 'h010;
  localparam logic [HOST_AW-1:0] HOST_Q3_SQ_BASE_LO = 'h1000 + 'h80 * 3;

  // Root-of-trust port
  localparam logic [ROT_AW-1:0] ROT_SLOT_SEL = 'h000;
  localparam logic [ROT_AW-1:0] ROT_SLOT_STATUS = 'h024;
  localparam logic [ROT_AW-1:0] ROT_STATUS = 'h028;

  // Expected values of the register maps
  localparam logic [31:0] ID_VALUE = 32'h4950_4B41;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUS_BUDGET_RESET = 32'h0000_0060;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.389 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Ports of the engine
  // ---------------------------------------------------------------------------
  logic                  host_awvalid;
  logic                  host_awready;
  logic [   HOST_AW-1:0] host_awaddr;
  logic [           2:0] host_awprot;
  logic                  host_wvalid;
  logic                  host_wready;
  logic [   LITE_DW-1:0] host_wdata;
  logic [ LITE_DW/8-1:0] host_wstrb;
  logic                  host_bvalid;
  logic                  host_bready;
  logic [           1:0] host_bresp;
  logic                  host_arvalid;
  logic                  host_arready;
  logic [   HOST_AW-1:0] host_araddr;
  logic [           2:0] host_arprot;
  logic                  host_rvalid;
  logic                  host_rready;
  logic [   LITE_DW-1:0] host_rdata;
  logic [           1:0] host_rresp;

  logic                  rot_awvalid;
  logic                  rot_awready;
  logic [    ROT_AW-1:0] rot_awaddr;
  logic [           2:0] rot_awprot;
  logic                  rot_wvalid;
  logic                  rot_wready;
  logic [   LITE_DW-1:0] rot_wdata;
  logic [ LITE_DW/8-1:0] rot_wstrb;
  logic                  rot_bvalid;
  logic                  rot_bready;
  logic [           1:0] rot_bresp;
  logic                  rot_arvalid;
  logic                  rot_arready;
  logic [    ROT_AW-1:0] rot_araddr;
  logic [           2:0] rot_arprot;
  logic                  rot_rvalid;
  logic                  rot_rready;
  logic [   LITE_DW-1:0] rot_rdata;
  logic [           1:0] rot_rresp;

  logic                  axi_awvalid;
  logic [   AXI_IDW-1:0] axi_awid;
  logic [    AXI_AW-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_wvalid;
  logic [    AXI_DW-1:0] axi_wdata;
  logic [ AXI_STRBW-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bready;
  logic                  axi_arvalid;
  logic [   AXI_IDW-1:0] axi_arid;
  logic [    AXI_AW-1:0] axi_araddr;
  logic [           7:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic [           3:0] axi_arcache;
  logic [           2:0] axi_arprot;
  logic                  axi_rready;

  logic                  ent_ready;
  logic [NUM_QUEUES-1:0] irq;

  ipk_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_host_awvalid(host_awvalid),
      .o_host_awready(host_awready),
      .i_host_awaddr (host_awaddr),
      .i_host_awprot (host_awprot),
      .i_host_wvalid (host_wvalid),
      .o_host_wready (host_wready),
      .i_host_wdata  (host_wdata),
      .i_host_wstrb  (host_wstrb),
      .o_host_bvalid (host_bvalid),
      .i_host_bready (host_bready),
      .o_host_bresp  (host_bresp),
      .i_host_arvalid(host_arvalid),
      .o_host_arready(host_arready),
      .i_host_araddr (host_araddr),
      .i_host_arprot (host_arprot),
      .o_host_rvalid (host_rvalid),
      .i_host_rready (host_rready),
      .o_host_rdata  (host_rdata),
      .o_host_rresp  (host_rresp),
      .i_rot_awvalid (rot_awvalid),
      .o_rot_awready (rot_awready),
      .i_rot_awaddr  (rot_awaddr),
      .i_rot_awprot  (rot_awprot),
      .i_rot_wvalid  (rot_wvalid),
      .o_rot_wready  (rot_wready),
      .i_rot_wdata   (rot_wdata),
      .i_rot_wstrb   (rot_wstrb),
      .o_rot_bvalid  (rot_bvalid),
      .i_rot_bready  (rot_bready),
      .o_rot_bresp   (rot_bresp),
      .i_rot_arvalid (rot_arvalid),
      .o_rot_arready (rot_arready),
      .i_rot_araddr  (rot_araddr),
      .i_rot_arprot  (rot_arprot),
      .o_rot_rvalid  (rot_rvalid),
      .i_rot_rready  (rot_rready),
      .o_rot_rdata   (rot_rdata),
      .o_rot_rresp   (rot_rresp),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (1'b0),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (1'b0),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   ('0),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (1'b0),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .i_ent_valid   (1'b0),
      .o_ent_ready   (ent_ready),
      .i_ent_data    ('0),
      .o_irq         (irq)
  );

  ipk_tb_lite_master #(
      .ADDR_W (HOST_AW),
      .TIMEOUT(200)
  ) u_host (
      .i_clk    (clk),
      .o_awvalid(host_awvalid),
      .i_awready(host_awready),
      .o_awaddr (host_awaddr),
      .o_awprot (host_awprot),
      .o_wvalid (host_wvalid),
      .i_wready (host_wready),
      .o_wdata  (host_wdata),
      .o_wstrb  (host_wstrb),
      .i_bvalid (host_bvalid),
      .o_bready (host_bready),
      .i_bresp  (host_bresp),
      .o_arvalid(host_arvalid),
      .i_arready(host_arready),
      .o_araddr (host_araddr),
      .o_arprot (host_arprot),
      .i_rvalid (host_rvalid),
      .o_rready (host_rready),
      .i_rdata  (host_rdata),
      .i_rresp  (host_rresp)
  );

  ipk_tb_lite_master #(
      .ADDR_W (ROT_AW),
      .TIMEOUT(200)
  ) u_rot (
      .i_clk    (clk),
      .o_awvalid(rot_awvalid),
      .i_awready(rot_awready),
      .o_awaddr (rot_awaddr),
      .o_awprot (rot_awprot),
      .o_wvalid (rot_wvalid),
      .i_wready (rot_wready),
      .o_wdata  (rot_wdata),
      .o_wstrb  (rot_wstrb),
      .i_bvalid (rot_bvalid),
      .o_bready (rot_bready),
      .i_bresp  (rot_bresp),
      .o_arvalid(rot_arvalid),
      .i_arready(rot_arready),
      .o_araddr (rot_araddr),
      .o_arprot (rot_arprot),
      .i_rvalid (rot_rvalid),
      .o_rready (rot_rready),
      .i_rdata  (rot_rdata),
      .i_rresp  (rot_rresp)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  // Valid, ready, interrupt and response outputs of the register ports, the
  // AXI4 manager port and the entropy port
  logic [47:0] control;

  assign control = {
    host_awready,
    host_wready,
    host_bvalid,
    host_bresp,
    host_arready,
    host_rvalid,
    host_rresp,
    rot_awready,
    rot_wready,
    rot_bvalid,
    rot_bresp,
    rot_arready,
    rot_rvalid,
    rot_rresp,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    ent_ready,
    irq
  };

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned unknown_cycles = 0;
  int unsigned reset_value_cycles = 0;
  bit          watch_known = 1'b0;
  bit          watch_reset = 1'b0;

  task automatic result(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // The simulator samples just before each rising edge.
  always @(negedge clk) begin
    if (watch_reset && control !== '0) begin
      reset_value_cycles++;
      if (reset_value_cycles <= 4) $display("[%0t] control outputs in reset: %b", $time, control);
    end
    if (watch_known && $isunknown(control)) begin
      unknown_cycles++;
      if (unknown_cycles <= 4) $display("[%0t] unknown control outputs: %b", $time, control);
    end
  end

  // ---------------------------------------------------------------------------
  // Register access checks
  // ---------------------------------------------------------------------------
  task automatic host_read_check(input string name, input logic [HOST_AW-1:0] addr,
                                 input logic [31:0] mask, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          ok;
    u_host.read(addr, 0, data, resp, ok);
    if (!ok || resp !== RESP_OKAY || (data & mask) !== expected) begin
      $display("[%0t] %s: read %h resp %b ok %0d, expected %h under mask %h", $time, name, data,
               resp, ok, expected, mask);
      result(name, 1'b0);
    end else begin
      result(name, 1'b1);
    end
  endtask

  task automatic rot_read_check(input string name, input logic [ROT_AW-1:0] addr,
                                input logic [31:0] mask, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          ok;
    u_rot.read(addr, 0, data, resp, ok);
    if (!ok || resp !== RESP_OKAY || (data & mask) !== expected) begin
      $display("[%0t] %s: read %h resp %b ok %0d, expected %h under mask %h", $time, name, data,
               resp, ok, expected, mask);
      result(name, 1'b0);
    end else begin
      result(name, 1'b1);
    end
  endtask

  task automatic host_write_check(input string name, input logic [HOST_AW-1:0] addr,
                                  input logic [31:0] data);
    logic [1:0] resp;
    bit         ok;
    u_host.write(addr, data, 4'hF, 0, 0, resp, ok);
    result(name, ok && resp === RESP_OKAY);
  endtask

  task automatic rot_write_check(input string name, input logic [ROT_AW-1:0] addr,
                                 input logic [31:0] data);
    logic [1:0] resp;
    bit         ok;
    u_rot.write(addr, data, 4'hF, 0, 0, resp, ok);
    result(name, ok && resp === RESP_OKAY);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic        [31:0] status;
    logic        [ 1:0] resp;
    bit                 ok;
    int unsigned        sweep_cycles;

    u_host.idle();
    u_rot.idle();

    // Reset from unknown state
    repeat (2) @(negedge clk);
    watch_reset = 1'b1;
    repeat (RESET_CYCLES - 2) @(negedge clk);
    watch_reset = 1'b0;
    result("reset_values", reset_value_cycles == 0);

    rst_n = 1'b1;
    watch_known = 1'b1;
    #0.1;
    result("ready_after_reset",
           host_awready === 1'b1 && host_wready === 1'b1 &&
           host_arready === 1'b1 && rot_awready === 1'b1 && rot_wready === 1'b1 &&
           rot_arready === 1'b1);

    // Registers during the sweep
    host_read_check("host_id", HOST_ID, '1, ID_VALUE);
    host_read_check("host_version", HOST_VERSION, '1, VERSION_VALUE);
    host_read_check("host_sweep_busy", HOST_STATUS, 32'h1, 32'h1);
    rot_read_check("rot_sweep_busy", ROT_STATUS, 32'h1, 32'h1);
    host_read_check("bus_budget_reset", HOST_BUS_BUDGET, '1, BUS_BUDGET_RESET);
    host_write_check("bus_budget_write", HOST_BUS_BUDGET, 32'h0000_1234);
    host_read_check("bus_budget_read", HOST_BUS_BUDGET, '1, 32'h0000_1234);
    rot_write_check("slot_sel_write", ROT_SLOT_SEL, 32'h5);
    rot_read_check("slot_sel_read", ROT_SLOT_SEL, '1, 32'h5);
    rot_read_check("slot_status_empty", ROT_SLOT_STATUS, '1, 32'h0);

    // End of the reset sweep
    sweep_cycles = 0;
    status = 32'h1;
    while (status[0] !== 1'b0 && sweep_cycles < SWEEP_LIMIT) begin
      u_host.read(HOST_STATUS, 0, status, resp, ok);
      sweep_cycles += 4;
      if (!ok) break;
    end
    $display("[%0t] sweep ended after about %0d cycles", $time, sweep_cycles);
    result("sweep_end", status === 32'h0);
    rot_read_check("rot_sweep_end", ROT_STATUS, '1, 32'h0);

    // Registers after the sweep
    host_read_check("irq_status", HOST_IRQ_STATUS, '1, 32'h0);
    host_read_check("queue_base_reset", HOST_Q3_SQ_BASE_LO, '1, 32'h0);
    host_write_check("queue_base_write", HOST_Q3_SQ_BASE_LO, 32'h0001_2340);
    host_read_check("queue_base_read", HOST_Q3_SQ_BASE_LO, '1, 32'h0001_2340);

    repeat (16) @(negedge clk);
    result("control_known", unknown_cycles == 0);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
