// =============================================================================
// ipk_top.sv : public-key engine top level
// =============================================================================

module ipk_top
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
#(
    parameter int unsigned NUM_PE = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,

    // -------------------------------------------------------------------------
    // Host register port
    // -------------------------------------------------------------------------
    input  logic                  i_host_awvalid,
    output logic                  o_host_awready,
    input  logic [   HOST_AW-1:0] i_host_awaddr,
    input  logic [           2:0] i_host_awprot,
    input  logic                  i_host_wvalid,
    output logic                  o_host_wready,
    input  logic [   LITE_DW-1:0] i_host_wdata,
    input  logic [ LITE_DW/8-1:0] i_host_wstrb,
    output logic                  o_host_bvalid,
    input  logic                  i_host_bready,
    output logic [           1:0] o_host_bresp,
    input  logic                  i_host_arvalid,
    output logic                  o_host_arready,
    input  logic [   HOST_AW-1:0] i_host_araddr,
    input  logic [           2:0] i_host_arprot,
    output logic                  o_host_rvalid,
    input  logic                  i_host_rready,
    output logic [   LITE_DW-1:0] o_host_rdata,
    output logic [           1:0] o_host_rresp,

    // -------------------------------------------------------------------------
    // Root-of-trust register port
    // -------------------------------------------------------------------------
    input  logic                  i_rot_awvalid,
    output logic                  o_rot_awready,
    input  logic [    ROT_AW-1:0] i_rot_awaddr,
    input  logic [           2:0] i_rot_awprot,
    input  logic                  i_rot_wvalid,
    output logic                  o_rot_wready,
    input  logic [   LITE_DW-1:0] i_rot_wdata,
    input  logic [ LITE_DW/8-1:0] i_rot_wstrb,
    output logic                  o_rot_bvalid,
    input  logic                  i_rot_bready,
    output logic [           1:0] o_rot_bresp,
    input  logic                  i_rot_arvalid,
    output logic                  o_rot_arready,
    input  logic [    ROT_AW-1:0] i_rot_araddr,
    input  logic [           2:0] i_rot_arprot,
    output logic                  o_rot_rvalid,
    input  logic                  i_rot_rready,
    output logic [   LITE_DW-1:0] o_rot_rdata,
    output logic [           1:0] o_rot_rresp,

    // -------------------------------------------------------------------------
    // AXI4 manager port
    // -------------------------------------------------------------------------
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [   AXI_IDW-1:0] o_axi_awid,
    output logic [    AXI_AW-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [    AXI_DW-1:0] o_axi_wdata,
    output logic [ AXI_STRBW-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [   AXI_IDW-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [   AXI_IDW-1:0] o_axi_arid,
    output logic [    AXI_AW-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [   AXI_IDW-1:0] i_axi_rid,
    input  logic [    AXI_DW-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // -------------------------------------------------------------------------
    // Entropy and interrupts
    // -------------------------------------------------------------------------
    input  logic                  i_ent_valid,
    output logic                  o_ent_ready,
    input  logic [    WORD_W-1:0] i_ent_data,
    output logic [NUM_QUEUES-1:0] o_irq
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // Queue configuration and status
  logic         [NUM_QUEUES-1:0][     AXI_AW-1:0] sq_base;
  logic         [NUM_QUEUES-1:0][RING_SIZE_W-1:0] sq_size;
  logic         [NUM_QUEUES-1:0][            7:0] weight;
  logic         [NUM_QUEUES-1:0][     AXI_AW-1:0] cq_base;
  logic         [NUM_QUEUES-1:0][RING_SIZE_W-1:0] cq_size;
  logic         [NUM_QUEUES-1:0][RING_SIZE_W-1:0] irq_count;
  logic         [NUM_QUEUES-1:0][           23:0] irq_timer;
  logic         [           15:0]                 bus_budget;
  logic                                           enable_wr;
  queue_id_t                                      enable_q;
  logic                                           enable_val;
  logic                                           sq_tail_wr;
  queue_id_t                                      sq_tail_q;
  ring_idx_t                                      sq_tail_val;
  logic                                           cq_head_wr;
  queue_id_t                                      cq_head_q;
  ring_idx_t                                      cq_head_val;
  queue_state_e [NUM_QUEUES-1:0]                  q_state;
  ring_idx_t    [NUM_QUEUES-1:0]                  sq_head;
  ring_idx_t    [NUM_QUEUES-1:0]                  sq_tail;
  status_e      [NUM_QUEUES-1:0]                  q_err_code;
  ring_idx_t    [NUM_QUEUES-1:0]                  q_err_index;
  logic         [NUM_QUEUES-1:0]                  q_err_valid;
  logic         [NUM_QUEUES-1:0]                  q_idle;
  ring_idx_t    [NUM_QUEUES-1:0]                  cq_head;
  ring_idx_t    [NUM_QUEUES-1:0]                  cq_tail;
  logic         [NUM_QUEUES-1:0]                  cq_phase;
  cycles_t      [NUM_QUEUES-1:0]                  job_count;
  cycles_t      [NUM_QUEUES-1:0]                  err_count;
  cycles_t      [NUM_QUEUES-1:0]                  drop_count;
  owner_tag_t   [NUM_QUEUES-1:0]                  owner_tag;
  logic                                           tag_wr;
  queue_id_t                                      tag_q;

  // Queue manager and completion unit
  logic                                           reserve_valid;
  queue_id_t                                      reserve_q;
  logic         [NUM_QUEUES-1:0]                  ring_reset;
  logic         [NUM_QUEUES-1:0]                  room;
  logic         [NUM_QUEUES-1:0]                  next_entry;
  logic         [NUM_QUEUES-1:0]                  q_inflight;
  logic                                           qerr_valid;
  queue_id_t                                      qerr_q;
  status_e                                        qerr_code;
  ring_idx_t                                      qerr_index;
  logic                                           rec_valid;
  logic                                           rec_ready;
  dma_rec_cmd_t                                   rec;
  logic                                           rec_done;
  logic         [            1:0]                 rec_resp;

  // Key store
  logic                                           ks_cmd_valid;
  slot_id_t                                       ks_cmd_slot;
  key_cmd_e                                       ks_cmd;
  logic                                           ks_wr_valid;
  logic                                           ks_wr_ready;
  slot_id_t                                       ks_wr_slot;
  logic         [        SLOT_AW-1:0]             ks_wr_addr;
  word_t                                          ks_wr_data;
  slot_meta_t   [      NUM_SLOTS-1:0]             slot_meta;
  slot_state_e  [      NUM_SLOTS-1:0]             slot_state;
  logic         [      NUM_SLOTS-1:0][GEN_W-1:0]  slot_gen;
  logic         [      NUM_SLOTS-1:0]             slot_zeroized;
  logic                                           keystore_sweep_busy;
  logic                                           prep_pending;
  logic         [    NUM_THREADS-1:0]             prep_grant_valid;
  prep_grant_t                                    prep_grant;
  logic         [    NUM_THREADS-1:0]             prep_abort;
  logic         [    NUM_THREADS-1:0]             prep_end;
  logic         [    NUM_THREADS-1:0]             prep_ok;
  logic         [    NUM_THREADS-1:0]             kput_valid;
  logic         [    NUM_THREADS-1:0]             kput_ready;
  word_t        [    NUM_THREADS-1:0]             kput_word;

  // Per-thread channels
  logic         [NUM_THREADS-1:0]                 job_req;
  logic         [NUM_THREADS-1:0]                 job_grant_valid;
  job_grant_t   [NUM_THREADS-1:0]                 job_grant;
  logic         [NUM_THREADS-1:0]                 rd_cmd_valid;
  logic         [NUM_THREADS-1:0]                 rd_cmd_ready;
  dma_cmd_t     [NUM_THREADS-1:0]                 rd_cmd;
  logic         [NUM_THREADS-1:0]                 rd_word_valid;
  logic         [NUM_THREADS-1:0]                 rd_word_ready;
  dma_widx_t    [NUM_THREADS-1:0]                 rd_word_index;
  word_t        [NUM_THREADS-1:0]                 rd_word;
  logic         [NUM_THREADS-1:0]                 rd_done;
  logic         [NUM_THREADS-1:0][           1:0] rd_resp;
  logic         [NUM_THREADS-1:0]                 wr_cmd_valid;
  logic         [NUM_THREADS-1:0]                 wr_cmd_ready;
  dma_cmd_t     [NUM_THREADS-1:0]                 wr_cmd;
  logic         [NUM_THREADS-1:0]                 wr_word_ready;
  logic         [NUM_THREADS-1:0]                 wr_word_valid;
  word_t        [NUM_THREADS-1:0]                 wr_word;
  logic         [NUM_THREADS-1:0]                 wr_done;
  logic         [NUM_THREADS-1:0][           1:0] wr_resp;
  logic         [NUM_THREADS-1:0]                 key_req_valid;
  logic         [NUM_THREADS-1:0]                 key_req_ready;
  key_req_t     [NUM_THREADS-1:0]                 key_req;
  logic         [NUM_THREADS-1:0]                 key_word_valid;
  word_t        [NUM_THREADS-1:0]                 key_word;
  logic         [NUM_THREADS-1:0]                 key_done;
  logic         [NUM_THREADS-1:0]                 key_ok;
  logic         [NUM_THREADS-1:0]                 key_fault;
  key_info_t    [NUM_THREADS-1:0]                 key_info;
  logic         [NUM_THREADS-1:0]                 pool_full;
  logic         [NUM_THREADS-1:0]                 pool_pop;
  word_t        [NUM_THREADS-1:0]                 pool_word;
  logic         [NUM_THREADS-1:0]                 thread_idle;
  logic         [NUM_THREADS-1:0]                 done_valid;
  logic         [NUM_THREADS-1:0]                 done_ready;
  job_done_t    [NUM_THREADS-1:0]                 done;
  logic         [NUM_THREADS-1:0]                 thread_busy;
  cycles_t      [NUM_THREADS-1:0]                 overrun;

  // Thread to sequencer and operand memory
  logic         [NUM_THREADS-1:0]                 seq_start;
  job_params_t  [NUM_THREADS-1:0]                 seq_params;
  logic         [NUM_THREADS-1:0]                 seq_abort;
  logic         [NUM_THREADS-1:0]                 seq_idle_ack;
  logic         [NUM_THREADS-1:0]                 sys_valid;
  logic         [NUM_THREADS-1:0]                 sys_ready;
  sys_req_t     [NUM_THREADS-1:0]                 sys;
  logic         [NUM_THREADS-1:0]                 sys_done;
  logic         [NUM_THREADS-1:0]                 tp_valid;
  logic         [NUM_THREADS-1:0]                 tp_ready;
  logic         [NUM_THREADS-1:0]                 tp_we;
  opaddr_t      [NUM_THREADS-1:0]                 tp_addr;
  word_t        [NUM_THREADS-1:0]                 tp_wdata;
  logic         [NUM_THREADS-1:0]                 tp_rvalid;
  word_t        [NUM_THREADS-1:0]                 tp_rdata;
  logic         [NUM_THREADS-1:0]                 perr;
  logic         [NUM_THREADS-1:0]                 fault;
  logic         [NUM_THREADS-1:0]                 wq_overflow;
  // Which port saw a parity error is kept for debug only
  // verilator lint_off UNUSEDSIGNAL
  opmem_perr_t  [NUM_THREADS-1:0]                 perr_port;
  // verilator lint_on UNUSEDSIGNAL
  logic         [NUM_THREADS-1:0]                 opmem_clear;
  logic         [NUM_THREADS-1:0]                 opmem_clear_busy;
  logic         [NUM_THREADS-1:0]                 array_clear;
  logic         [NUM_THREADS-1:0]                 array_clear_busy;

  // Sequencer to array, ALU lane and ROM
  logic         [NUM_THREADS-1:0]                 mont_valid;
  logic         [NUM_THREADS-1:0]                 mont_ready;
  mont_issue_t  [NUM_THREADS-1:0]                 mont;
  logic         [NUM_THREADS-1:0]                 mont_idle;
  logic         [NUM_THREADS-1:0]                 mont_src_done;
  logic         [NUM_THREADS-1:0][ARR_RD_PORTS-1:0] arr_rd_valid;
  opaddr_t      [NUM_THREADS-1:0][ARR_RD_PORTS-1:0] arr_rd_addr;
  word_t        [NUM_THREADS-1:0][ARR_RD_PORTS-1:0] arr_rd_data;
  logic         [NUM_THREADS-1:0]                 arr_wr_valid;
  opaddr_t      [NUM_THREADS-1:0]                 arr_wr_addr;
  word_t        [NUM_THREADS-1:0]                 arr_wr_data;
  logic         [NUM_THREADS-1:0]                 alu_valid;
  logic         [NUM_THREADS-1:0]                 alu_ready;
  alu_issue_t   [NUM_THREADS-1:0]                 alu;
  logic         [NUM_THREADS-1:0]                 alu_idle;
  logic         [NUM_THREADS-1:0]                 alu_flag;
  logic         [NUM_THREADS-1:0][ALU_XVAL_W-1:0] alu_xval;
  logic         [NUM_THREADS-1:0][ALU_WR_PORTS-1:0] alu_wr_valid;
  opaddr_t      [NUM_THREADS-1:0][ALU_WR_PORTS-1:0] alu_wr_addr;
  logic         [NUM_THREADS-1:0][ALU_RD_PORTS-1:0] alu_mem_rd_valid;
  opaddr_t      [NUM_THREADS-1:0][ALU_RD_PORTS-1:0] alu_mem_rd_addr;
  logic         [NUM_THREADS-1:0][ALU_RD_PORTS-1:0] alu_mem_rd_grant;
  word_t        [NUM_THREADS-1:0][ALU_RD_PORTS-1:0] alu_mem_rd_data;
  logic         [NUM_THREADS-1:0][ALU_WR_PORTS-1:0] alu_mem_wr_valid;
  opaddr_t      [NUM_THREADS-1:0][ALU_WR_PORTS-1:0] alu_mem_wr_addr;
  word_t        [NUM_THREADS-1:0][ALU_WR_PORTS-1:0] alu_mem_wr_data;
  logic         [NUM_THREADS-1:0][ALU_WR_PORTS-1:0] alu_mem_wr_grant;
  localparam int unsigned ALU_PORTS = ALU_RD_PORTS + ALU_WR_PORTS;
  logic         [NUM_THREADS-1:0][ALU_PORTS-1:0]  lane_valid;
  opaddr_t      [NUM_THREADS-1:0][ALU_PORTS-1:0]  lane_addr;
  logic         [NUM_THREADS-1:0][    UC_AW-1:0]  rom_addr;
  uc_instr_t    [NUM_THREADS-1:0]                 rom_data;

  // ---------------------------------------------------------------------------
  // Post-reset sweep
  // ---------------------------------------------------------------------------
  // Jobs wait until the key store, both partitions and the modulus buffers are
  // clear. The clears at the end of every job use the same busy signals, so the
  // register ports see the sweep end the first time all are quiet after reset.
  // Otherwise a slot command would be refused while a thread clears after a job.
  logic sweep_busy;
  logic reset_sweep_busy;
  logic sweep_done_r;

  assign sweep_busy = keystore_sweep_busy | (|opmem_clear_busy) | (|array_clear_busy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
    end else if (!sweep_busy) begin
      sweep_done_r <= 1'b1;
    end
  end

  assign reset_sweep_busy = !sweep_done_r;

  // The queue manager makes no new decision while a slot preparation waits, so
  // the next free thread takes the preparation ahead of host jobs.
  logic arb_hold;

  assign arb_hold = sweep_busy || prep_pending;

  // ---------------------------------------------------------------------------
  // Register ports
  // ---------------------------------------------------------------------------
  ipk_host_regs u_host_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_host_awvalid(i_host_awvalid),
      .o_host_awready(o_host_awready),
      .i_host_awaddr (i_host_awaddr),
      .i_host_awprot (i_host_awprot),
      .i_host_wvalid (i_host_wvalid),
      .o_host_wready (o_host_wready),
      .i_host_wdata  (i_host_wdata),
      .i_host_wstrb  (i_host_wstrb),
      .o_host_bvalid (o_host_bvalid),
      .i_host_bready (i_host_bready),
      .o_host_bresp  (o_host_bresp),
      .i_host_arvalid(i_host_arvalid),
      .o_host_arready(o_host_arready),
      .i_host_araddr (i_host_araddr),
      .i_host_arprot (i_host_arprot),
      .o_host_rvalid (o_host_rvalid),
      .i_host_rready (i_host_rready),
      .o_host_rdata  (o_host_rdata),
      .o_host_rresp  (o_host_rresp),
      .o_sq_base     (sq_base),
      .o_sq_size     (sq_size),
      .o_weight      (weight),
      .o_cq_base     (cq_base),
      .o_cq_size     (cq_size),
      .o_irq_count   (irq_count),
      .o_irq_timer   (irq_timer),
      .o_bus_budget  (bus_budget),
      .o_enable_wr   (enable_wr),
      .o_enable_q    (enable_q),
      .o_enable_val  (enable_val),
      .o_sq_tail_wr  (sq_tail_wr),
      .o_sq_tail_q   (sq_tail_q),
      .o_sq_tail_val (sq_tail_val),
      .o_cq_head_wr  (cq_head_wr),
      .o_cq_head_q   (cq_head_q),
      .o_cq_head_val (cq_head_val),
      .i_q_state     (q_state),
      .i_sq_head     (sq_head),
      .i_sq_tail     (sq_tail),
      .i_q_err_code  (q_err_code),
      .i_q_err_index (q_err_index),
      .i_q_err_valid (q_err_valid),
      .i_cq_head     (cq_head),
      .i_cq_tail     (cq_tail),
      .i_cq_phase    (cq_phase),
      .i_job_count   (job_count),
      .i_err_count   (err_count),
      .i_drop_count  (drop_count),
      .i_irq         (o_irq),
      .i_owner_tag   (owner_tag),
      .i_sweep_busy  (reset_sweep_busy),
      .i_thread_busy (thread_busy),
      .i_overrun     (overrun)
  );

  ipk_rot_regs u_rot_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rot_awvalid(i_rot_awvalid),
      .o_rot_awready(o_rot_awready),
      .i_rot_awaddr (i_rot_awaddr),
      .i_rot_awprot (i_rot_awprot),
      .i_rot_wvalid (i_rot_wvalid),
      .o_rot_wready (o_rot_wready),
      .i_rot_wdata  (i_rot_wdata),
      .i_rot_wstrb  (i_rot_wstrb),
      .o_rot_bvalid (o_rot_bvalid),
      .i_rot_bready (i_rot_bready),
      .o_rot_bresp  (o_rot_bresp),
      .i_rot_arvalid(i_rot_arvalid),
      .o_rot_arready(o_rot_arready),
      .i_rot_araddr (i_rot_araddr),
      .i_rot_arprot (i_rot_arprot),
      .o_rot_rvalid (o_rot_rvalid),
      .i_rot_rready (i_rot_rready),
      .o_rot_rdata  (o_rot_rdata),
      .o_rot_rresp  (o_rot_rresp),
      .o_ks_cmd_valid(ks_cmd_valid),
      .o_ks_cmd_slot(ks_cmd_slot),
      .o_ks_cmd     (ks_cmd),
      .o_ks_wr_valid(ks_wr_valid),
      .i_ks_wr_ready(ks_wr_ready),
      .o_ks_wr_slot (ks_wr_slot),
      .o_ks_wr_addr (ks_wr_addr),
      .o_ks_wr_data (ks_wr_data),
      .i_slot_state (slot_state),
      .i_slot_gen   (slot_gen),
      .i_slot_zeroized(slot_zeroized),
      .i_sweep_busy (reset_sweep_busy),
      .o_slot_meta  (slot_meta),
      .o_owner_tag  (owner_tag),
      .o_tag_wr     (tag_wr),
      .o_tag_q      (tag_q),
      .i_q_idle     (q_idle)
  );

  // ---------------------------------------------------------------------------
  // Queue manager and completion unit
  // ---------------------------------------------------------------------------
  ipk_qmgr u_qmgr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hold_decisions (arb_hold),
      .i_job_req        (job_req),
      .o_job_grant_valid(job_grant_valid),
      .o_job_grant      (job_grant),
      .i_sq_base        (sq_base),
      .i_sq_size        (sq_size),
      .i_weight         (weight),
      .i_owner_tag      (owner_tag),
      .i_enable_wr      (enable_wr),
      .i_enable_q       (enable_q),
      .i_enable_val     (enable_val),
      .i_sq_tail_wr     (sq_tail_wr),
      .i_sq_tail_q      (sq_tail_q),
      .i_sq_tail_val    (sq_tail_val),
      .i_tag_wr         (tag_wr),
      .i_tag_q          (tag_q),
      .o_q_state        (q_state),
      .o_sq_head        (sq_head),
      .o_sq_tail        (sq_tail),
      .o_q_err_code     (q_err_code),
      .o_q_err_index    (q_err_index),
      .o_q_err_valid    (q_err_valid),
      .o_q_idle         (q_idle),
      .o_reserve_valid  (reserve_valid),
      .o_reserve_q      (reserve_q),
      .o_ring_reset     (ring_reset),
      .i_room           (room),
      .i_next_entry     (next_entry),
      .i_q_inflight     (q_inflight),
      .i_qerr_valid     (qerr_valid),
      .i_qerr_q         (qerr_q),
      .i_qerr_code      (qerr_code),
      .i_qerr_index     (qerr_index)
  );

  ipk_cmpl u_cmpl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reserve_valid(reserve_valid),
      .i_reserve_q    (reserve_q),
      .i_ring_reset   (ring_reset),
      .o_room         (room),
      .o_next_entry   (next_entry),
      .o_q_inflight   (q_inflight),
      .o_qerr_valid   (qerr_valid),
      .o_qerr_q       (qerr_q),
      .o_qerr_code    (qerr_code),
      .o_qerr_index   (qerr_index),
      .i_done_valid   (done_valid),
      .o_done_ready   (done_ready),
      .i_done         (done),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .i_rec_done     (rec_done),
      .i_rec_resp     (rec_resp),
      .i_cq_base      (cq_base),
      .i_cq_size      (cq_size),
      .i_irq_count    (irq_count),
      .i_irq_timer    (irq_timer),
      .i_cq_head_wr   (cq_head_wr),
      .i_cq_head_q    (cq_head_q),
      .i_cq_head_val  (cq_head_val),
      .o_cq_head      (cq_head),
      .o_cq_tail      (cq_tail),
      .o_cq_phase     (cq_phase),
      .o_job_count    (job_count),
      .o_err_count    (err_count),
      .o_drop_count   (drop_count),
      .o_irq          (o_irq)
  );

  // ---------------------------------------------------------------------------
  // DMA
  // ---------------------------------------------------------------------------
  ipk_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_rd_cmd_ready (rd_cmd_ready),
      .i_rd_cmd_valid (rd_cmd_valid),
      .i_rd_cmd       (rd_cmd),
      .o_rd_word_valid(rd_word_valid),
      .i_rd_word_ready(rd_word_ready),
      .o_rd_word_index(rd_word_index),
      .o_rd_word      (rd_word),
      .o_rd_done      (rd_done),
      .o_rd_resp      (rd_resp),
      .i_wr_cmd_valid (wr_cmd_valid),
      .o_wr_cmd_ready (wr_cmd_ready),
      .i_wr_cmd       (wr_cmd),
      .o_wr_word_ready(wr_word_ready),
      .i_wr_word_valid(wr_word_valid),
      .i_wr_word      (wr_word),
      .o_wr_done      (wr_done),
      .o_wr_resp      (wr_resp),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_rec_done     (rec_done),
      .o_rec_resp     (rec_resp),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // Key store and entropy
  // ---------------------------------------------------------------------------
  ipk_keystore u_keystore (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ks_cmd_valid  (ks_cmd_valid),
      .i_ks_cmd_slot   (ks_cmd_slot),
      .i_ks_cmd        (ks_cmd),
      .i_ks_wr_valid   (ks_wr_valid),
      .o_ks_wr_ready   (ks_wr_ready),
      .i_ks_wr_slot    (ks_wr_slot),
      .i_ks_wr_addr    (ks_wr_addr),
      .i_ks_wr_data    (ks_wr_data),
      .i_slot_meta     (slot_meta),
      .o_slot_state    (slot_state),
      .o_slot_gen      (slot_gen),
      .o_sweep_busy    (keystore_sweep_busy),
      .o_slot_zeroized (slot_zeroized),
      .i_job_free      (job_req),
      .i_host_grant    (job_grant_valid),
      .o_prep_pending  (prep_pending),
      .o_prep_grant_valid(prep_grant_valid),
      .o_prep_grant    (prep_grant),
      .o_prep_abort    (prep_abort),
      .i_prep_end      (prep_end),
      .i_prep_ok       (prep_ok),
      .i_key_req_valid (key_req_valid),
      .o_key_req_ready (key_req_ready),
      .i_key_req       (key_req),
      .o_key_word_valid(key_word_valid),
      .o_key_word      (key_word),
      .o_key_done      (key_done),
      .o_key_ok        (key_ok),
      .o_key_fault     (key_fault),
      .o_key_info      (key_info),
      .i_kput_valid    (kput_valid),
      .o_kput_ready    (kput_ready),
      .i_kput_word     (kput_word)
  );

  ipk_entropy u_entropy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ent_valid  (i_ent_valid),
      .o_ent_ready  (o_ent_ready),
      .i_ent_data   (i_ent_data),
      .i_thread_idle(thread_idle),
      .o_pool_full  (pool_full),
      .i_pool_pop   (pool_pop),
      .o_pool_word  (pool_word)
  );

  // ---------------------------------------------------------------------------
  // Montgomery array and microcode ROM
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_lane
    assign lane_valid[t] = {alu_mem_wr_valid[t], alu_mem_rd_valid[t]};
    assign lane_addr[t]  = {alu_mem_wr_addr[t], alu_mem_rd_addr[t]};
  end

  ipk_mont_array #(
      .NUM_PE(NUM_PE),
      .LANE_W(ALU_PORTS)
  ) u_mont_array (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue_valid(mont_valid),
      .o_issue_ready(mont_ready),
      .i_issue      (mont),
      .o_idle       (mont_idle),
      .o_src_done   (mont_src_done),
      .o_rd_valid   (arr_rd_valid),
      .o_rd_addr    (arr_rd_addr),
      .i_rd_data    (arr_rd_data),
      .o_wr_valid   (arr_wr_valid),
      .o_wr_addr    (arr_wr_addr),
      .o_wr_data    (arr_wr_data),
      .i_lane_valid (lane_valid),
      .i_lane_addr  (lane_addr),
      .i_clear      (array_clear),
      .o_clear_busy (array_clear_busy),
      .o_wq_overflow(wq_overflow)
  );

  ipk_ucode_rom u_ucode_rom (
      .i_clk (i_clk),
      .i_addr(rom_addr),
      .o_data(rom_data)
  );

  // ---------------------------------------------------------------------------
  // Hardware threads
  // ---------------------------------------------------------------------------
  // A parity error in a key word, or a result word that the array's write
  // queue dropped, ends the job like a parity error in the operand memory
  assign fault = perr | key_fault | wq_overflow;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    ipk_thread #(
        .THREAD_ID(t)
    ) u_thread (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .o_job_req         (job_req[t]),
        .i_job_grant_valid (job_grant_valid[t]),
        .i_job_grant       (job_grant[t]),
        .i_prep_grant_valid(prep_grant_valid[t]),
        .i_prep_grant      (prep_grant),
        .i_prep_abort      (prep_abort[t]),
        .o_prep_end        (prep_end[t]),
        .o_prep_ok         (prep_ok[t]),
        .o_rd_cmd_valid    (rd_cmd_valid[t]),
        .i_rd_cmd_ready    (rd_cmd_ready[t]),
        .o_rd_cmd          (rd_cmd[t]),
        .i_rd_word_valid   (rd_word_valid[t]),
        .o_rd_word_ready   (rd_word_ready[t]),
        .i_rd_word_index   (rd_word_index[t][5:0]),
        .i_rd_word         (rd_word[t]),
        .i_rd_done         (rd_done[t]),
        .i_rd_resp         (rd_resp[t]),
        .o_wr_cmd_valid    (wr_cmd_valid[t]),
        .i_wr_cmd_ready    (wr_cmd_ready[t]),
        .o_wr_cmd          (wr_cmd[t]),
        .i_wr_word_ready   (wr_word_ready[t]),
        .o_wr_word_valid   (wr_word_valid[t]),
        .o_wr_word         (wr_word[t]),
        .i_wr_done         (wr_done[t]),
        .i_wr_resp         (wr_resp[t]),
        .o_key_req_valid   (key_req_valid[t]),
        .i_key_req_ready   (key_req_ready[t]),
        .o_key_req         (key_req[t]),
        .i_key_word_valid  (key_word_valid[t]),
        .i_key_word        (key_word[t]),
        .i_key_done        (key_done[t]),
        .i_key_ok          (key_ok[t]),
        .i_key_info        (key_info[t]),
        .o_kput_valid      (kput_valid[t]),
        .i_kput_ready      (kput_ready[t]),
        .o_kput_word       (kput_word[t]),
        .i_pool_full       (pool_full[t]),
        .o_pool_pop        (pool_pop[t]),
        .i_pool_word       (pool_word[t]),
        .o_done_valid      (done_valid[t]),
        .i_done_ready      (done_ready[t]),
        .o_done            (done[t]),
        .o_start           (seq_start[t]),
        .o_params          (seq_params[t]),
        .o_abort           (seq_abort[t]),
        .i_idle_ack        (seq_idle_ack[t]),
        .i_sys_valid       (sys_valid[t]),
        .o_sys_ready       (sys_ready[t]),
        .i_sys             (sys[t]),
        .o_sys_done        (sys_done[t]),
        .o_tp_valid        (tp_valid[t]),
        .i_tp_ready        (tp_ready[t]),
        .o_tp_we           (tp_we[t]),
        .o_tp_addr         (tp_addr[t]),
        .o_tp_wdata        (tp_wdata[t]),
        .i_tp_rvalid       (tp_rvalid[t]),
        .i_tp_rdata        (tp_rdata[t]),
        .i_perr            (fault[t]),
        .o_opmem_clear     (opmem_clear[t]),
        .i_opmem_clear_busy(opmem_clear_busy[t]),
        .o_array_clear     (array_clear[t]),
        .i_array_clear_busy(array_clear_busy[t]),
        .i_sweep_busy      (sweep_busy),
        .i_bus_budget      (bus_budget),
        .o_busy            (thread_busy[t]),
        .o_overrun         (overrun[t]),
        .o_thread_idle     (thread_idle[t])
    );

    ipk_seq #(
        .THREAD_ID(t)
    ) u_seq (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .o_rom_addr     (rom_addr[t]),
        .i_rom_data     (rom_data[t]),
        .i_start        (seq_start[t]),
        .i_params       (seq_params[t]),
        .i_abort        (seq_abort[t]),
        .o_idle_ack     (seq_idle_ack[t]),
        .o_sys_valid    (sys_valid[t]),
        .i_sys_ready    (sys_ready[t]),
        .o_sys          (sys[t]),
        .i_sys_done     (sys_done[t]),
        .o_mont_valid   (mont_valid[t]),
        .i_mont_ready   (mont_ready[t]),
        .o_mont         (mont[t]),
        .i_mont_idle    (mont_idle[t]),
        .i_mont_src_done(mont_src_done[t]),
        .i_arr_wr_valid (arr_wr_valid[t]),
        .i_arr_wr_addr  (arr_wr_addr[t]),
        .o_alu_valid    (alu_valid[t]),
        .i_alu_ready    (alu_ready[t]),
        .o_alu          (alu[t]),
        .i_alu_idle     (alu_idle[t]),
        .i_alu_flag     (alu_flag[t]),
        .i_alu_xval     (alu_xval[t]),
        .i_alu_wr_valid (alu_wr_valid[t]),
        .i_alu_wr_addr  (alu_wr_addr[t])
    );

    ipk_alu u_alu (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_issue_valid (alu_valid[t]),
        .o_issue_ready (alu_ready[t]),
        .i_issue       (alu[t]),
        .o_idle        (alu_idle[t]),
        .o_flag        (alu_flag[t]),
        .o_xval        (alu_xval[t]),
        .o_wr_valid    (alu_wr_valid[t]),
        .o_wr_addr     (alu_wr_addr[t]),
        .o_mem_rd_valid(alu_mem_rd_valid[t]),
        .o_mem_rd_addr (alu_mem_rd_addr[t]),
        .i_mem_rd_grant(alu_mem_rd_grant[t]),
        .i_mem_rd_data (alu_mem_rd_data[t]),
        .o_mem_wr_valid(alu_mem_wr_valid[t]),
        .o_mem_wr_addr (alu_mem_wr_addr[t]),
        .o_mem_wr_data (alu_mem_wr_data[t]),
        .i_mem_wr_grant(alu_mem_wr_grant[t])
    );

    ipk_opmem u_opmem (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_clear       (opmem_clear[t]),
        .o_clear_busy  (opmem_clear_busy[t]),
        .i_arr_rd_valid(arr_rd_valid[t]),
        .i_arr_rd_addr (arr_rd_addr[t]),
        .o_arr_rd_data (arr_rd_data[t]),
        .i_arr_wr_valid(arr_wr_valid[t]),
        .i_arr_wr_addr (arr_wr_addr[t]),
        .i_arr_wr_data (arr_wr_data[t]),
        .i_alu_rd_valid(alu_mem_rd_valid[t]),
        .i_alu_rd_addr (alu_mem_rd_addr[t]),
        .o_alu_rd_grant(alu_mem_rd_grant[t]),
        .o_alu_rd_data (alu_mem_rd_data[t]),
        .i_alu_wr_valid(alu_mem_wr_valid[t]),
        .i_alu_wr_addr (alu_mem_wr_addr[t]),
        .i_alu_wr_data (alu_mem_wr_data[t]),
        .o_alu_wr_grant(alu_mem_wr_grant[t]),
        .i_tp_valid    (tp_valid[t]),
        .o_tp_ready    (tp_ready[t]),
        .i_tp_we       (tp_we[t]),
        .i_tp_addr     (tp_addr[t]),
        .i_tp_wdata    (tp_wdata[t]),
        .o_tp_rvalid   (tp_rvalid[t]),
        .o_tp_rdata    (tp_rdata[t]),
        .o_perr        (perr[t]),
        .o_perr_port   (perr_port[t])
    );
  end

endmodule
