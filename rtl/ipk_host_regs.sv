// =============================================================================
// ipk_host_regs.sv : host AXI4-Lite register port
// =============================================================================

module ipk_host_regs
  import ipk_pkg::*;
  import ipk_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                 i_host_awvalid,
    output logic                 o_host_awready,
    input  logic [  HOST_AW-1:0] i_host_awaddr,
    input  logic [          2:0] i_host_awprot,
    input  logic                 i_host_wvalid,
    output logic                 o_host_wready,
    input  logic [  LITE_DW-1:0] i_host_wdata,
    input  logic [LITE_DW/8-1:0] i_host_wstrb,
    output logic                 o_host_bvalid,
    input  logic                 i_host_bready,
    output logic [          1:0] o_host_bresp,
    input  logic                 i_host_arvalid,
    output logic                 o_host_arready,
    input  logic [  HOST_AW-1:0] i_host_araddr,
    input  logic [          2:0] i_host_arprot,
    output logic                 o_host_rvalid,
    input  logic                 i_host_rready,
    output logic [  LITE_DW-1:0] o_host_rdata,
    output logic [          1:0] o_host_rresp,

    // Queue configuration
    output logic [           NUM_QUEUES-1:0][               AXI_AW-1:0] o_sq_base,
    output logic [           NUM_QUEUES-1:0][          RING_SIZE_W-1:0] o_sq_size,
    output logic [           NUM_QUEUES-1:0][   QUEUE_WEIGHT_WIDTH-1:0] o_weight,
    output logic [           NUM_QUEUES-1:0][               AXI_AW-1:0] o_cq_base,
    output logic [           NUM_QUEUES-1:0][          RING_SIZE_W-1:0] o_cq_size,
    output logic [           NUM_QUEUES-1:0][QUEUE_IRQ_COUNT_WIDTH-1:0] o_irq_count,
    output logic [           NUM_QUEUES-1:0][QUEUE_IRQ_TIMER_WIDTH-1:0] o_irq_timer,
    output logic [HOST_BUS_BUDGET_WIDTH-1:0]                            o_bus_budget,

    // Enable and doorbells
    output logic      o_enable_wr,
    output queue_id_t o_enable_q,
    output logic      o_enable_val,
    output logic      o_sq_tail_wr,
    output queue_id_t o_sq_tail_q,
    output ring_idx_t o_sq_tail_val,
    output logic      o_cq_head_wr,
    output queue_id_t o_cq_head_q,
    output ring_idx_t o_cq_head_val,

    // Queue manager status
    input queue_state_e [NUM_QUEUES-1:0] i_q_state,
    input ring_idx_t    [NUM_QUEUES-1:0] i_sq_head,
    input ring_idx_t    [NUM_QUEUES-1:0] i_sq_tail,
    input status_e      [NUM_QUEUES-1:0] i_q_err_code,
    input ring_idx_t    [NUM_QUEUES-1:0] i_q_err_index,
    input logic         [NUM_QUEUES-1:0] i_q_err_valid,

    // Completion unit status
    input ring_idx_t [NUM_QUEUES-1:0]                        i_cq_head,
    input ring_idx_t [NUM_QUEUES-1:0]                        i_cq_tail,
    input logic      [NUM_QUEUES-1:0]                        i_cq_phase,
    input logic      [NUM_QUEUES-1:0][QUEUE_COUNT_WIDTH-1:0] i_job_count,
    input logic      [NUM_QUEUES-1:0][QUEUE_COUNT_WIDTH-1:0] i_err_count,
    input logic      [NUM_QUEUES-1:0][QUEUE_COUNT_WIDTH-1:0] i_drop_count,
    input logic      [NUM_QUEUES-1:0]                        i_irq,

    // Owner tags and global status
    input owner_tag_t [ NUM_QUEUES-1:0] i_owner_tag,
    input logic                         i_sweep_busy,
    input logic       [NUM_THREADS-1:0] i_thread_busy,
    input cycles_t    [NUM_THREADS-1:0] i_overrun
);

  localparam int unsigned STRB_W = LITE_DW / 8;
  localparam int unsigned SQ_BASE_KEEP = AXI_AW - QUEUE_SQ_BASE_LO_LSB;
  localparam int unsigned CQ_BASE_KEEP = AXI_AW - QUEUE_CQ_BASE_LO_LSB;

  typedef logic [LITE_DW-1:0] data_t;

  // ---------------------------------------------------------------------------
  // Address decode helpers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               queue_page;
    logic               outside;
    queue_id_t          queue_index;
    logic [PAGE_AW-1:0] offset;
    logic [HOST_AW-1:0] global_offset;
  } host_addr_t;

  function automatic host_addr_t decode_addr(logic [HOST_AW-1:0] word_addr);
    host_addr_t decoded;
    decoded.queue_page    = word_addr[HOST_AW-1];
    decoded.outside       = word_addr[HOST_AW-1] && word_addr[HOST_AW-2];
    decoded.queue_index   = word_addr[PAGE_AW+QUEUE_W-1:PAGE_AW];
    decoded.offset        = word_addr[PAGE_AW-1:0];
    decoded.global_offset = word_addr;
    return decoded;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite channels
  // ---------------------------------------------------------------------------
  logic                write_go;
  logic  [HOST_AW-1:0] write_addr;
  data_t               write_data;
  logic  [ STRB_W-1:0] write_strb;
  data_t               wmask;
  logic  [        1:0] wresp;
  logic                settle_write;
  logic                settle_done;
  logic  [HOST_AW-1:0] read_addr;
  data_t               rdata_nxt;
  logic  [        1:0] rresp_nxt;

  ipk_lite_sub #(
      .ADDR_W(HOST_AW)
  ) u_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_awvalid   (i_host_awvalid),
      .o_awready   (o_host_awready),
      .i_awaddr    (i_host_awaddr),
      .i_awprot    (i_host_awprot),
      .i_wvalid    (i_host_wvalid),
      .o_wready    (o_host_wready),
      .i_wdata     (i_host_wdata),
      .i_wstrb     (i_host_wstrb),
      .o_bvalid    (o_host_bvalid),
      .i_bready    (i_host_bready),
      .o_bresp     (o_host_bresp),
      .i_arvalid   (i_host_arvalid),
      .o_arready   (o_host_arready),
      .i_araddr    (i_host_araddr),
      .i_arprot    (i_host_arprot),
      .o_rvalid    (o_host_rvalid),
      .i_rready    (i_host_rready),
      .o_rdata     (o_host_rdata),
      .o_rresp     (o_host_rresp),
      .o_wr_valid  (write_go),
      .o_wr_addr   (write_addr),
      .o_wr_data   (write_data),
      .o_wr_strb   (write_strb),
      .o_wr_mask   (wmask),
      .i_wr_resp   (wresp),
      .i_wr_hold   (settle_write),
      .i_wr_release(settle_done),
      .o_rd_addr   (read_addr),
      .i_rd_data   (rdata_nxt),
      .i_rd_resp   (rresp_nxt)
  );

  // ---------------------------------------------------------------------------
  // Register storage
  // ---------------------------------------------------------------------------
  logic [           NUM_QUEUES-1:0][         SQ_BASE_KEEP-1:0] sq_base_r;
  logic [           NUM_QUEUES-1:0][         CQ_BASE_KEEP-1:0] cq_base_r;
  logic [           NUM_QUEUES-1:0][          RING_SIZE_W-1:0] sq_size_r;
  logic [           NUM_QUEUES-1:0][          RING_SIZE_W-1:0] cq_size_r;
  logic [           NUM_QUEUES-1:0][   QUEUE_WEIGHT_WIDTH-1:0] weight_r;
  logic [           NUM_QUEUES-1:0]                            ctrl_enable_r;
  logic [           NUM_QUEUES-1:0][QUEUE_IRQ_COUNT_WIDTH-1:0] irq_count_r;
  logic [           NUM_QUEUES-1:0][QUEUE_IRQ_TIMER_WIDTH-1:0] irq_timer_r;
  logic [HOST_BUS_BUDGET_WIDTH-1:0]                            bus_budget_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_config_out
    assign o_sq_base[q] = {sq_base_r[q], {QUEUE_SQ_BASE_LO_LSB{1'b0}}};
    assign o_cq_base[q] = {cq_base_r[q], {QUEUE_CQ_BASE_LO_LSB{1'b0}}};
  end
  assign o_sq_size    = sq_size_r;
  assign o_cq_size    = cq_size_r;
  assign o_weight     = weight_r;
  assign o_irq_count  = irq_count_r;
  assign o_irq_timer  = irq_timer_r;
  assign o_bus_budget = bus_budget_r;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  host_addr_t       waddr;
  queue_id_t        wq;
  data_t            old_value;
  data_t            new_value;
  logic             full_strobe;
  logic             queue_disabled;
  logic       [1:0] decode_resp;

  typedef enum logic [4:0] {
    WR_NONE,
    WR_BUS_BUDGET,
    WR_SQ_BASE_LO,
    WR_SQ_BASE_HI,
    WR_CQ_BASE_LO,
    WR_CQ_BASE_HI,
    WR_SQ_SIZE,
    WR_CQ_SIZE,
    WR_WEIGHT,
    WR_CTRL,
    WR_SQ_TAIL,
    WR_CQ_HEAD,
    WR_IRQ_COUNT,
    WR_IRQ_TIMER
  } write_target_e;

  write_target_e wtarget;

  assign waddr          = decode_addr(write_addr);
  assign wq             = waddr.queue_index;
  assign new_value      = (old_value & ~wmask) | (write_data & wmask);
  assign full_strobe    = &write_strb;
  assign queue_disabled = (i_q_state[wq] == QS_DISABLED);

  function automatic logic size_ok(data_t value);
    return (value >= QUEUE_SIZE_MIN) && (value <= QUEUE_SIZE_MAX);
  endfunction

  always_comb begin
    wtarget     = WR_NONE;
    decode_resp = RESP_DECERR;
    old_value   = '0;
    if (!waddr.queue_page) begin
      case (waddr.global_offset)
        HOST_ID_OFFSET,
        HOST_VERSION_OFFSET,
        HOST_STATUS_OFFSET,
        HOST_IRQ_STATUS_OFFSET,
        HOST_OVERRUN0_OFFSET,
        HOST_OVERRUN1_OFFSET:
        decode_resp = RESP_SLVERR;
        HOST_BUS_BUDGET_OFFSET: begin
          old_value   = data_t'(bus_budget_r);
          wtarget     = WR_BUS_BUDGET;
          decode_resp = RESP_OKAY;
        end
        default: decode_resp = RESP_DECERR;
      endcase
    end else if (!waddr.outside) begin
      case (waddr.offset)
        QUEUE_SQ_BASE_LO_OFFSET: begin
          old_value = {sq_base_r[wq][31-QUEUE_SQ_BASE_LO_LSB:0], {QUEUE_SQ_BASE_LO_LSB{1'b0}}};
          wtarget   = WR_SQ_BASE_LO;
        end
        QUEUE_SQ_BASE_HI_OFFSET: begin
          old_value = sq_base_r[wq][SQ_BASE_KEEP-1-:LITE_DW];
          wtarget   = WR_SQ_BASE_HI;
        end
        QUEUE_CQ_BASE_LO_OFFSET: begin
          old_value = {cq_base_r[wq][31-QUEUE_CQ_BASE_LO_LSB:0], {QUEUE_CQ_BASE_LO_LSB{1'b0}}};
          wtarget   = WR_CQ_BASE_LO;
        end
        QUEUE_CQ_BASE_HI_OFFSET: begin
          old_value = cq_base_r[wq][CQ_BASE_KEEP-1-:LITE_DW];
          wtarget   = WR_CQ_BASE_HI;
        end
        QUEUE_SQ_SIZE_OFFSET: begin
          old_value = data_t'(sq_size_r[wq]);
          wtarget   = WR_SQ_SIZE;
        end
        QUEUE_CQ_SIZE_OFFSET: begin
          old_value = data_t'(cq_size_r[wq]);
          wtarget   = WR_CQ_SIZE;
        end
        QUEUE_WEIGHT_OFFSET: begin
          old_value = data_t'(weight_r[wq]);
          wtarget   = WR_WEIGHT;
        end
        QUEUE_CTRL_OFFSET: wtarget = WR_CTRL;
        QUEUE_SQ_TAIL_OFFSET: wtarget = WR_SQ_TAIL;
        QUEUE_CQ_HEAD_OFFSET: wtarget = WR_CQ_HEAD;
        QUEUE_IRQ_COUNT_OFFSET: begin
          old_value = data_t'(irq_count_r[wq]);
          wtarget   = WR_IRQ_COUNT;
        end
        QUEUE_IRQ_TIMER_OFFSET: begin
          old_value = data_t'(irq_timer_r[wq]);
          wtarget   = WR_IRQ_TIMER;
        end
        QUEUE_STATE_OFFSET,
        QUEUE_SQ_HEAD_OFFSET,
        QUEUE_CQ_TAIL_OFFSET,
        QUEUE_ERROR_OFFSET,
        QUEUE_JOB_COUNT_OFFSET,
        QUEUE_ERR_COUNT_OFFSET,
        QUEUE_DROP_COUNT_OFFSET,
        QUEUE_OWNER_TAG_OFFSET:
        decode_resp = RESP_SLVERR;
        default: decode_resp = RESP_DECERR;
      endcase
    end
  end

  // Refusals
  always_comb begin
    wresp = decode_resp;
    case (wtarget)
      WR_SQ_BASE_LO, WR_SQ_BASE_HI, WR_CQ_BASE_LO, WR_CQ_BASE_HI: begin
        wresp = queue_disabled ? RESP_OKAY : RESP_SLVERR;
      end
      WR_SQ_SIZE, WR_CQ_SIZE: begin
        wresp = (queue_disabled && size_ok(new_value)) ? RESP_OKAY : RESP_SLVERR;
      end
      WR_WEIGHT: begin
        wresp = (queue_disabled && (new_value >= QUEUE_WEIGHT_MIN) &&
                 (new_value <= QUEUE_WEIGHT_MAX)) ? RESP_OKAY : RESP_SLVERR;
      end
      WR_CTRL:                                   wresp = full_strobe ? RESP_OKAY : RESP_SLVERR;
      WR_SQ_TAIL: begin
        wresp = (full_strobe && (write_data < data_t'(sq_size_r[wq]))) ? RESP_OKAY : RESP_SLVERR;
      end
      WR_CQ_HEAD: begin
        wresp = (full_strobe && (write_data < data_t'(cq_size_r[wq]))) ? RESP_OKAY : RESP_SLVERR;
      end
      WR_BUS_BUDGET, WR_IRQ_COUNT, WR_IRQ_TIMER: wresp = RESP_OKAY;
      default:                                   ;
    endcase
  end

  logic write_apply;

  assign write_apply = write_go && (wresp == RESP_OKAY);

  // ---------------------------------------------------------------------------
  // Register updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_base_r     <= '0;
      cq_base_r     <= '0;
      sq_size_r     <= {NUM_QUEUES{RING_SIZE_W'(QUEUE_SQ_SIZE_RESET)}};
      cq_size_r     <= {NUM_QUEUES{RING_SIZE_W'(QUEUE_CQ_SIZE_RESET)}};
      weight_r      <= {NUM_QUEUES{QUEUE_WEIGHT_WIDTH'(QUEUE_WEIGHT_RESET)}};
      ctrl_enable_r <= '0;
      irq_count_r   <= '0;
      irq_timer_r   <= '0;
      bus_budget_r  <= HOST_BUS_BUDGET_WIDTH'(HOST_BUS_BUDGET_RESET);
    end else if (write_apply) begin
      case (wtarget)
        WR_BUS_BUDGET: bus_budget_r <= new_value[HOST_BUS_BUDGET_WIDTH-1:0];
        WR_SQ_BASE_LO:
        sq_base_r[wq][31-QUEUE_SQ_BASE_LO_LSB:0] <= new_value[31:QUEUE_SQ_BASE_LO_LSB];
        WR_SQ_BASE_HI: sq_base_r[wq][SQ_BASE_KEEP-1-:LITE_DW] <= new_value;
        WR_CQ_BASE_LO:
        cq_base_r[wq][31-QUEUE_CQ_BASE_LO_LSB:0] <= new_value[31:QUEUE_CQ_BASE_LO_LSB];
        WR_CQ_BASE_HI: cq_base_r[wq][CQ_BASE_KEEP-1-:LITE_DW] <= new_value;
        WR_SQ_SIZE: sq_size_r[wq] <= new_value[RING_SIZE_W-1:0];
        WR_CQ_SIZE: cq_size_r[wq] <= new_value[RING_SIZE_W-1:0];
        WR_WEIGHT: weight_r[wq] <= new_value[QUEUE_WEIGHT_WIDTH-1:0];
        WR_CTRL: ctrl_enable_r[wq] <= write_data[QUEUE_CTRL_ENABLE_BIT];
        WR_IRQ_COUNT: irq_count_r[wq] <= new_value[QUEUE_IRQ_COUNT_WIDTH-1:0];
        WR_IRQ_TIMER: irq_timer_r[wq] <= new_value[QUEUE_IRQ_TIMER_WIDTH-1:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pulses and write response
  // ---------------------------------------------------------------------------
  // Enable and doorbell writes act in the queue manager and completion unit a
  // few cycles after they are applied. Their write response waits that long, so
  // a read issued after the response sees every effect of the write.
  localparam int unsigned SETTLE_CYCLES = 6;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic      [SETTLE_W-1:0] settle_r;
  logic                     enable_wr_r;
  logic                     enable_val_r;
  logic                     sq_tail_wr_r;
  logic                     cq_head_wr_r;
  queue_id_t                pulse_q_r;
  ring_idx_t                pulse_val_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r     <= '0;
      enable_wr_r  <= 1'b0;
      enable_val_r <= 1'b0;
      sq_tail_wr_r <= 1'b0;
      cq_head_wr_r <= 1'b0;
      pulse_q_r    <= '0;
      pulse_val_r  <= '0;
    end else begin
      enable_wr_r  <= write_apply && (wtarget == WR_CTRL);
      sq_tail_wr_r <= write_apply && (wtarget == WR_SQ_TAIL);
      cq_head_wr_r <= write_apply && (wtarget == WR_CQ_HEAD);
      if (write_apply) begin
        pulse_q_r    <= wq;
        pulse_val_r  <= write_data[RING_IDX_W-1:0];
        enable_val_r <= write_data[QUEUE_CTRL_ENABLE_BIT];
      end
      if (write_go && settle_write) begin
        settle_r <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
    end
  end

  assign settle_done  = (settle_r == SETTLE_W'(1));
  assign settle_write = (wtarget == WR_CTRL) || (wtarget == WR_SQ_TAIL) || (wtarget == WR_CQ_HEAD);

  assign o_enable_wr   = i_rst_n && enable_wr_r;
  assign o_enable_q    = pulse_q_r;
  assign o_enable_val  = enable_val_r;
  assign o_sq_tail_wr  = i_rst_n && sq_tail_wr_r;
  assign o_sq_tail_q   = pulse_q_r;
  assign o_sq_tail_val = pulse_val_r;
  assign o_cq_head_wr  = i_rst_n && cq_head_wr_r;
  assign o_cq_head_q   = pulse_q_r;
  assign o_cq_head_val = pulse_val_r;

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  host_addr_t raddr;
  queue_id_t  rq;

  assign raddr = decode_addr(read_addr);
  assign rq    = raddr.queue_index;

  always_comb begin
    rdata_nxt = '0;
    rresp_nxt = RESP_OKAY;
    if (!raddr.queue_page) begin
      case (raddr.global_offset)
        HOST_ID_OFFSET:         rdata_nxt = HOST_ID_RESET;
        HOST_VERSION_OFFSET:    rdata_nxt = HOST_VERSION_RESET;
        HOST_STATUS_OFFSET: begin
          rdata_nxt[HOST_STATUS_SWEEP_BUSY_BIT]   = i_sweep_busy;
          rdata_nxt[HOST_STATUS_THREAD0_BUSY_BIT] = i_thread_busy[0];
          rdata_nxt[HOST_STATUS_THREAD1_BUSY_BIT] = i_thread_busy[1];
        end
        HOST_BUS_BUDGET_OFFSET: rdata_nxt = data_t'(bus_budget_r);
        HOST_IRQ_STATUS_OFFSET: rdata_nxt = data_t'(i_irq);
        HOST_OVERRUN0_OFFSET:   rdata_nxt = data_t'(i_overrun[0]);
        HOST_OVERRUN1_OFFSET:   rdata_nxt = data_t'(i_overrun[1]);
        default:                rresp_nxt = RESP_DECERR;
      endcase
    end else if (raddr.outside) begin
      rresp_nxt = RESP_DECERR;
    end else begin
      case (raddr.offset)
        QUEUE_SQ_BASE_LO_OFFSET: begin
          rdata_nxt = {sq_base_r[rq][31-QUEUE_SQ_BASE_LO_LSB:0], {QUEUE_SQ_BASE_LO_LSB{1'b0}}};
        end
        QUEUE_SQ_BASE_HI_OFFSET: rdata_nxt = sq_base_r[rq][SQ_BASE_KEEP-1-:LITE_DW];
        QUEUE_CQ_BASE_LO_OFFSET: begin
          rdata_nxt = {cq_base_r[rq][31-QUEUE_CQ_BASE_LO_LSB:0], {QUEUE_CQ_BASE_LO_LSB{1'b0}}};
        end
        QUEUE_CQ_BASE_HI_OFFSET: rdata_nxt = cq_base_r[rq][CQ_BASE_KEEP-1-:LITE_DW];
        QUEUE_SQ_SIZE_OFFSET:    rdata_nxt = data_t'(sq_size_r[rq]);
        QUEUE_CQ_SIZE_OFFSET:    rdata_nxt = data_t'(cq_size_r[rq]);
        QUEUE_WEIGHT_OFFSET:     rdata_nxt = data_t'(weight_r[rq]);
        QUEUE_CTRL_OFFSET:       rdata_nxt = data_t'(ctrl_enable_r[rq]);
        QUEUE_STATE_OFFSET:      rdata_nxt = data_t'(i_q_state[rq]);
        QUEUE_SQ_TAIL_OFFSET:    rdata_nxt = data_t'(i_sq_tail[rq]);
        QUEUE_SQ_HEAD_OFFSET:    rdata_nxt = data_t'(i_sq_head[rq]);
        QUEUE_CQ_HEAD_OFFSET:    rdata_nxt = data_t'(i_cq_head[rq]);
        QUEUE_CQ_TAIL_OFFSET: begin
          rdata_nxt = data_t'(i_cq_tail[rq]);
          rdata_nxt[QUEUE_CQ_TAIL_PHASE_BIT] = i_cq_phase[rq];
        end
        QUEUE_IRQ_COUNT_OFFSET:  rdata_nxt = data_t'(irq_count_r[rq]);
        QUEUE_IRQ_TIMER_OFFSET:  rdata_nxt = data_t'(irq_timer_r[rq]);
        QUEUE_ERROR_OFFSET: begin
          rdata_nxt[QUEUE_ERROR_CODE_LSB+:QUEUE_ERROR_CODE_WIDTH]   = i_q_err_code[rq];
          rdata_nxt[QUEUE_ERROR_INDEX_LSB+:QUEUE_ERROR_INDEX_WIDTH] = i_q_err_index[rq];
          rdata_nxt[QUEUE_ERROR_VALID_BIT]                          = i_q_err_valid[rq];
        end
        QUEUE_JOB_COUNT_OFFSET:  rdata_nxt = i_job_count[rq];
        QUEUE_ERR_COUNT_OFFSET:  rdata_nxt = i_err_count[rq];
        QUEUE_DROP_COUNT_OFFSET: rdata_nxt = i_drop_count[rq];
        QUEUE_OWNER_TAG_OFFSET:  rdata_nxt = data_t'(i_owner_tag[rq]);
        default:                 rresp_nxt = RESP_DECERR;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_enable_wr || o_sq_tail_wr || o_cq_head_wr));

  a_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_enable_wr, o_sq_tail_wr, o_cq_head_wr}
  ));

  a_pulse_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_enable_wr || o_sq_tail_wr || o_cq_head_wr) |=>
      !(o_enable_wr || o_sq_tail_wr || o_cq_head_wr));

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_config_checks
    a_config_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_sq_size[q] >= RING_SIZE_W'(RING_SIZE_MIN)) &&
        (o_sq_size[q] <= RING_SIZE_W'(RING_SIZE_MAX)) &&
        (o_cq_size[q] >= RING_SIZE_W'(RING_SIZE_MIN)) &&
        (o_cq_size[q] <= RING_SIZE_W'(RING_SIZE_MAX)) &&
        (o_weight[q] != '0));
  end
`endif

endmodule
