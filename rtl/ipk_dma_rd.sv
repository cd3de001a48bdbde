// =============================================================================
// ipk_dma_rd.sv : AXI4 read channels shared by both threads
// =============================================================================

module ipk_dma_rd
  import ipk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // -------------------------------------------------------------------------
    // Thread read channels
    // -------------------------------------------------------------------------
    output logic      [NUM_THREADS-1:0]      o_rd_cmd_ready,
    input  logic      [NUM_THREADS-1:0]      i_rd_cmd_valid,
    input  dma_cmd_t  [NUM_THREADS-1:0]      i_rd_cmd,
    output logic      [NUM_THREADS-1:0]      o_rd_word_valid,
    input  logic      [NUM_THREADS-1:0]      i_rd_word_ready,
    output dma_widx_t [NUM_THREADS-1:0]      o_rd_word_index,
    output word_t     [NUM_THREADS-1:0]      o_rd_word,
    output logic      [NUM_THREADS-1:0]      o_rd_done,
    output logic      [NUM_THREADS-1:0][1:0] o_rd_resp,

    // -------------------------------------------------------------------------
    // AXI4 read address and data
    // -------------------------------------------------------------------------
    output logic               o_axi_arvalid,
    input  logic               i_axi_arready,
    output logic [AXI_IDW-1:0] o_axi_arid,
    output logic [ AXI_AW-1:0] o_axi_araddr,
    output logic [        7:0] o_axi_arlen,
    output logic [        2:0] o_axi_arsize,
    output logic [        1:0] o_axi_arburst,
    output logic [        3:0] o_axi_arcache,
    output logic [        2:0] o_axi_arprot,
    input  logic               i_axi_rvalid,
    output logic               o_axi_rready,
    input  logic [AXI_IDW-1:0] i_axi_rid,
    input  logic [ AXI_DW-1:0] i_axi_rdata,
    input  logic [        1:0] i_axi_rresp,
    input  logic               i_axi_rlast
);

  localparam int unsigned REGION_W = $clog2(RD_IDS_PER_THREAD);

  // ---------------------------------------------------------------------------
  // Read address stage
  // ---------------------------------------------------------------------------
  // Thread 0 may load the stage on even cycles and thread 1 on odd cycles, so
  // neither thread's issue rate depends on the other's traffic.
  logic                                 slot_r;
  logic                                 arvalid_r;
  logic [    AXI_IDW-1:0]               arid_r;
  logic [     AXI_AW-1:0]               araddr_r;
  logic [            7:0]               arlen_r;
  logic [NUM_THREADS-1:0]               ar_req;
  logic [NUM_THREADS-1:0][REGION_W-1:0] ar_region;
  logic [NUM_THREADS-1:0][  AXI_AW-1:0] ar_addr;
  logic [NUM_THREADS-1:0][         7:0] ar_len;
  logic [NUM_THREADS-1:0]               ar_take;
  logic                                 ar_free;

  assign ar_free = !arvalid_r || i_axi_arready;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ar_take[t] = ar_free && ar_req[t] && (slot_r == 1'(t));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r    <= 1'b0;
      arvalid_r <= 1'b0;
    end else begin
      slot_r <= !slot_r;
      if (|ar_take) begin
        arvalid_r <= 1'b1;
      end else if (i_axi_arready) begin
        arvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (|ar_take) begin
      arid_r   <= AXI_IDW'({slot_r, ar_region[slot_r]});
      araddr_r <= ar_addr[slot_r];
      arlen_r  <= ar_len[slot_r];
    end
  end

  assign o_axi_arvalid = i_rst_n && arvalid_r;
  assign o_axi_arid    = arid_r;
  assign o_axi_araddr  = araddr_r;
  assign o_axi_arlen   = arlen_r;
  assign o_axi_arsize  = 3'($clog2(AXI_DW / 8));
  assign o_axi_arburst = 2'b01;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot  = 3'b000;

  // ---------------------------------------------------------------------------
  // Read data stage
  // ---------------------------------------------------------------------------
  logic               rready_r;
  logic               r_valid_r;
  logic [AXI_IDW-1:0] r_id_r;
  logic [ AXI_DW-1:0] r_data_r;
  logic [        1:0] r_resp_r;
  logic               r_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_axi_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid && rready_r) begin
      r_id_r   <= i_axi_rid;
      r_data_r <= i_axi_rdata;
      r_resp_r <= i_axi_rresp;
      r_last_r <= i_axi_rlast;
    end
  end

  assign o_axi_rready = i_rst_n && rready_r;

  // ---------------------------------------------------------------------------
  // Thread contexts
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic r_mine;

    assign r_mine = r_valid_r && (r_id_r[REGION_W] == 1'(t));

    ipk_dma_rd_ctx u_ctx (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd_valid (i_rd_cmd_valid[t]),
        .o_cmd_ready (o_rd_cmd_ready[t]),
        .i_cmd       (i_rd_cmd[t]),
        .o_word_valid(o_rd_word_valid[t]),
        .i_word_ready(i_rd_word_ready[t]),
        .o_word_index(o_rd_word_index[t]),
        .o_word      (o_rd_word[t]),
        .o_done      (o_rd_done[t]),
        .o_resp      (o_rd_resp[t]),
        .o_ar_req    (ar_req[t]),
        .o_ar_region (ar_region[t]),
        .o_ar_addr   (ar_addr[t]),
        .o_ar_len    (ar_len[t]),
        .i_ar_take   (ar_take[t]),
        .i_r_valid   (r_mine),
        .i_r_region  (r_id_r[REGION_W-1:0]),
        .i_r_data    (r_data_r),
        .i_r_resp    (r_resp_r),
        .i_r_last    (r_last_r)
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=>
      o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));

  a_ar_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |->
      ({1'b0, o_axi_araddr[11:4]} + {1'b0, o_axi_arlen} < 9'd256) &&
      (o_axi_arlen < 8'(AXI_MAX_BEATS)) && (o_axi_araddr[3:0] == 4'h0));

  a_ar_thread_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> (o_axi_arid < AXI_IDW'(NUM_THREADS * RD_IDS_PER_THREAD)));

  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> (i_axi_rid < AXI_IDW'(NUM_THREADS * RD_IDS_PER_THREAD)));

  a_single_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ar_take));
`endif

endmodule
