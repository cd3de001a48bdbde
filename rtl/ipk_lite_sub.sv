// =============================================================================
// ipk_lite_sub.sv : AXI4-Lite subordinate channel handling
// =============================================================================

module ipk_lite_sub
  import ipk_pkg::*;
#(
    parameter int unsigned ADDR_W = HOST_AW
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                 i_awvalid,
    output logic                 o_awready,
    input  logic [   ADDR_W-1:0] i_awaddr,
    input  logic [          2:0] i_awprot,
    input  logic                 i_wvalid,
    output logic                 o_wready,
    input  logic [  LITE_DW-1:0] i_wdata,
    input  logic [LITE_DW/8-1:0] i_wstrb,
    output logic                 o_bvalid,
    input  logic                 i_bready,
    output logic [          1:0] o_bresp,
    input  logic                 i_arvalid,
    output logic                 o_arready,
    input  logic [   ADDR_W-1:0] i_araddr,
    input  logic [          2:0] i_arprot,
    output logic                 o_rvalid,
    input  logic                 i_rready,
    output logic [  LITE_DW-1:0] o_rdata,
    output logic [          1:0] o_rresp,

    // Register write
    output logic                 o_wr_valid,
    output logic [   ADDR_W-1:0] o_wr_addr,
    output logic [  LITE_DW-1:0] o_wr_data,
    output logic [LITE_DW/8-1:0] o_wr_strb,
    output logic [  LITE_DW-1:0] o_wr_mask,
    input  logic [          1:0] i_wr_resp,
    input  logic                 i_wr_hold,
    input  logic                 i_wr_release,

    // Register read
    output logic [ ADDR_W-1:0] o_rd_addr,
    input  logic [LITE_DW-1:0] i_rd_data,
    input  logic [        1:0] i_rd_resp
);

  localparam int unsigned STRB_W = LITE_DW / 8;

  // ---------------------------------------------------------------------------
  // Write address and data
  // ---------------------------------------------------------------------------
  logic               aw_held_r;
  logic [ ADDR_W-1:0] aw_addr_r;
  logic               w_held_r;
  logic [LITE_DW-1:0] w_data_r;
  logic [ STRB_W-1:0] w_strb_r;
  logic               bvalid_r;
  logic [        1:0] bresp_r;
  logic               hold_r;
  logic [        1:0] hold_resp_r;
  logic               aw_fire;
  logic               w_fire;
  logic               write_go;

  assign o_awready = i_rst_n && !aw_held_r && !bvalid_r && !hold_r;
  assign o_wready  = i_rst_n && !w_held_r && !bvalid_r && !hold_r;
  assign aw_fire   = i_awvalid && o_awready;
  assign w_fire    = i_wvalid && o_wready;
  assign write_go  = aw_held_r && w_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_held_r  <= 1'b0;
      w_data_r  <= '0;
      w_strb_r  <= '0;
    end else begin
      if (aw_fire) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= i_awaddr;
      end else if (write_go) begin
        aw_held_r <= 1'b0;
      end
      if (w_fire) begin
        w_held_r <= 1'b1;
        w_data_r <= i_wdata;
        w_strb_r <= i_wstrb;
      end else if (write_go) begin
        w_held_r <= 1'b0;
      end
    end
  end

  // The two low address bits select a byte and are ignored
  assign o_wr_valid = write_go;
  assign o_wr_addr  = {aw_addr_r[ADDR_W-1:2], 2'b00};
  assign o_wr_data  = w_data_r;
  assign o_wr_strb  = w_strb_r;

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      o_wr_mask[8*b+:8] = {8{w_strb_r[b]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Write response
  // ---------------------------------------------------------------------------
  // A held response keeps both write channels closed until the register side
  // releases it, so the next write cannot overtake the effect of this one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r    <= 1'b0;
      bresp_r     <= RESP_OKAY;
      hold_r      <= 1'b0;
      hold_resp_r <= RESP_OKAY;
    end else begin
      if (write_go && i_wr_hold) begin
        hold_r      <= 1'b1;
        hold_resp_r <= i_wr_resp;
      end else if (hold_r && i_wr_release) begin
        hold_r <= 1'b0;
      end

      if (write_go && !i_wr_hold) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_resp;
      end else if (hold_r && i_wr_release) begin
        bvalid_r <= 1'b1;
        bresp_r  <= hold_resp_r;
      end else if (i_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  assign o_bvalid = i_rst_n && bvalid_r;
  assign o_bresp  = bresp_r;

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  logic               ar_held_r;
  logic [ ADDR_W-1:0] ar_addr_r;
  logic               rvalid_r;
  logic [LITE_DW-1:0] rdata_r;
  logic [        1:0] rresp_r;
  logic               ar_fire;

  assign o_arready = i_rst_n && !ar_held_r && !rvalid_r;
  assign ar_fire   = i_arvalid && o_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      ar_addr_r <= '0;
      rvalid_r  <= 1'b0;
      rdata_r   <= '0;
      rresp_r   <= RESP_OKAY;
    end else begin
      if (ar_fire) begin
        ar_held_r <= 1'b1;
        ar_addr_r <= i_araddr;
      end else if (ar_held_r) begin
        ar_held_r <= 1'b0;
      end
      if (ar_held_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= i_rd_data;
        rresp_r  <= i_rd_resp;
      end else if (i_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_rd_addr = {ar_addr_r[ADDR_W-1:2], 2'b00};
  assign o_rvalid  = i_rst_n && rvalid_r;
  assign o_rdata   = rdata_r;
  assign o_rresp   = rresp_r;

  // Protection and byte-select bits carry no meaning for these ports
  logic unused_bits;
  assign unused_bits = ^{i_awprot, i_arprot, aw_addr_r[1:0], ar_addr_r[1:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |->
      !(o_awready || o_wready || o_arready || o_bvalid || o_rvalid));

  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ));

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bvalid || hold_r) |-> !o_awready && !o_wready);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> !o_arready);

  a_no_b_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !o_bvalid);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_release |-> hold_r);
`endif

endmodule
