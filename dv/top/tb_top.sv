// =============================================================================
// tb_top.sv : top-level testbench running reference-model scripts
// =============================================================================

// Hierarchical path of one operand-memory bank array (thread, bank)
`ifndef IPK_TB_OPMEM_MEM
`define IPK_TB_OPMEM_MEM(thread, bank) dut.g_thread[thread].u_opmem.g_bank[bank].u_ram.mem
`endif

// Key-store RAM and result staging RAM of one thread
`ifndef IPK_TB_KEYSTORE_MEM
`define IPK_TB_KEYSTORE_MEM dut.u_keystore.u_ram.mem
`endif
`ifndef IPK_TB_STAGE_MEM
`define IPK_TB_STAGE_MEM(thread) dut.g_thread[thread].u_thread.u_stage.u_ram.mem
`endif

// Holding registers of the held ALU writes of one thread, reached only where
// IPK_TB_HELD_FLIP is defined, because a netlist has no such hierarchy
`ifndef IPK_TB_OPMEM_HELD
`define IPK_TB_OPMEM_HELD(thread) dut.g_thread[thread].u_opmem
`endif

module tb_top;
  import ipk_pkg::*;
  import ipk_tb_ecc_pkg::*;

  typedef longint unsigned u64_t;
  typedef string token_list_t[$];

  localparam int unsigned ROWS_PER_BANK = OPMEM_WORDS / OPMEM_BANKS;
  localparam int unsigned MAX_REPORTS = 20;
  localparam u64_t DEFAULT_WATCHDOG = 64'd400_000_000;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                 clk;
  logic                                 rst_n;

  logic                                 host_awvalid;
  logic                                 host_awready;
  logic             [      HOST_AW-1:0] host_awaddr;
  logic             [              2:0] host_awprot;
  logic                                 host_wvalid;
  logic                                 host_wready;
  logic             [      LITE_DW-1:0] host_wdata;
  logic             [    LITE_DW/8-1:0] host_wstrb;
  logic                                 host_bvalid;
  logic                                 host_bready;
  logic             [              1:0] host_bresp;
  logic                                 host_arvalid;
  logic                                 host_arready;
  logic             [      HOST_AW-1:0] host_araddr;
  logic             [              2:0] host_arprot;
  logic                                 host_rvalid;
  logic                                 host_rready;
  logic             [      LITE_DW-1:0] host_rdata;
  logic             [              1:0] host_rresp;

  logic                                 rot_awvalid;
  logic                                 rot_awready;
  logic             [       ROT_AW-1:0] rot_awaddr;
  logic             [              2:0] rot_awprot;
  logic                                 rot_wvalid;
  logic                                 rot_wready;
  logic             [      LITE_DW-1:0] rot_wdata;
  logic             [    LITE_DW/8-1:0] rot_wstrb;
  logic                                 rot_bvalid;
  logic                                 rot_bready;
  logic             [              1:0] rot_bresp;
  logic                                 rot_arvalid;
  logic                                 rot_arready;
  logic             [       ROT_AW-1:0] rot_araddr;
  logic             [              2:0] rot_arprot;
  logic                                 rot_rvalid;
  logic                                 rot_rready;
  logic             [      LITE_DW-1:0] rot_rdata;
  logic             [              1:0] rot_rresp;

  logic                                 axi_awvalid;
  logic                                 axi_awready;
  logic             [      AXI_IDW-1:0] axi_awid;
  logic             [       AXI_AW-1:0] axi_awaddr;
  logic             [              7:0] axi_awlen;
  logic             [              2:0] axi_awsize;
  logic             [              1:0] axi_awburst;
  logic             [              3:0] axi_awcache;
  logic             [              2:0] axi_awprot;
  logic                                 axi_wvalid;
  logic                                 axi_wready;
  logic             [       AXI_DW-1:0] axi_wdata;
  logic             [    AXI_STRBW-1:0] axi_wstrb;
  logic                                 axi_wlast;
  logic                                 axi_bvalid;
  logic                                 axi_bready;
  logic             [      AXI_IDW-1:0] axi_bid;
  logic             [              1:0] axi_bresp;
  logic                                 axi_arvalid;
  logic                                 axi_arready;
  logic             [      AXI_IDW-1:0] axi_arid;
  logic             [       AXI_AW-1:0] axi_araddr;
  logic             [              7:0] axi_arlen;
  logic             [              2:0] axi_arsize;
  logic             [              1:0] axi_arburst;
  logic             [              3:0] axi_arcache;
  logic             [              2:0] axi_arprot;
  logic                                 axi_rvalid;
  logic                                 axi_rready;
  logic             [      AXI_IDW-1:0] axi_rid;
  logic             [       AXI_DW-1:0] axi_rdata;
  logic             [              1:0] axi_rresp;
  logic                                 axi_rlast;

  logic                                 ent_valid;
  logic                                 ent_ready;
  logic             [       WORD_W-1:0] ent_data;

  logic             [   NUM_QUEUES-1:0] irq;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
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
      .i_axi_awready (axi_awready),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (axi_wready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .i_ent_valid   (ent_valid),
      .o_ent_ready   (ent_ready),
      .i_ent_data    (ent_data),
      .o_irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  ipk_tb_lite_master #(
      .ADDR_W(HOST_AW)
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
      .ADDR_W(ROT_AW)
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

  ipk_tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast)
  );

  ipk_tb_axi_check u_check (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(axi_awvalid),
      .i_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awcache(axi_awcache),
      .i_awprot (axi_awprot),
      .i_wvalid (axi_wvalid),
      .i_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .i_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .i_arvalid(axi_arvalid),
      .i_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .i_arcache(axi_arcache),
      .i_arprot (axi_arprot),
      .i_rvalid (axi_rvalid),
      .i_rready (axi_rready)
  );

  ipk_tb_lite_check u_host_check (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_bvalid(host_bvalid),
      .i_bready(host_bready),
      .i_bresp (host_bresp),
      .i_rvalid(host_rvalid),
      .i_rready(host_rready),
      .i_rdata (host_rdata),
      .i_rresp (host_rresp)
  );

  ipk_tb_lite_check u_rot_check (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_bvalid(rot_bvalid),
      .i_bready(rot_bready),
      .i_bresp (rot_bresp),
      .i_rvalid(rot_rvalid),
      .i_rready(rot_rready),
      .i_rdata (rot_rdata),
      .i_rresp (rot_rresp)
  );

  ipk_tb_entropy u_entropy (
      .i_clk  (clk),
      .o_valid(ent_valid),
      .i_ready(ent_ready),
      .o_data (ent_data)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  u64_t cycle;
  u64_t watchdog_limit;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("watchdog: %0d cycles without the scripts ending", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Port checks outside the manager port
  // ---------------------------------------------------------------------------
  int unsigned port_errors;
  initial port_errors = 0;

  // Every ready and valid output is low from the first edge of a reset on,
  // and both register ports take an access in the first cycle after it.
  always @(posedge clk) begin
    if (!rst_n && $past(!rst_n) && cycle > 1) begin
      if (host_awready || host_wready || host_bvalid || host_arready || host_rvalid || rot_awready ||
          rot_wready || rot_bvalid || rot_arready || rot_rvalid || ent_ready || irq != '0) begin
        port_errors++;
        $display("[%0t] port: ready, valid or interrupt high during reset", $time);
      end
    end
    if (rst_n && $past(!rst_n) && cycle > 1) begin
      if (!(host_awready && host_wready && host_arready && rot_awready && rot_wready && rot_arready)) begin
        port_errors++;
        $display("[%0t] port: a register port is not ready in the first cycle after reset", $time);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand-memory bit flip
  // ---------------------------------------------------------------------------
  event        flip_event;
  int unsigned flip_thread;
  int unsigned flip_bit;
  int unsigned flip_words;

  initial begin
    flip_thread  = 0;
    flip_bit     = 0;
    flip_words   = 0;
  end

  // ---------------------------------------------------------------------------
  // Held ALU write flip
  // ---------------------------------------------------------------------------
  // FLIP_HELD BIT inverts a data bit of the first word that the busy thread's
  // operand memory holds for its bank, within HELD_FLIP_WAIT cycles.
  localparam int unsigned HELD_FLIP_WAIT = 20000;

  event        held_flip_event;
  event        held_flip_done;
  int unsigned held_flips;

`ifdef IPK_TB_HELD_FLIP
  // The changed word is forced until it leaves its holding register, so the
  // register keeps it however a release is treated.
  int unsigned held_force_port;
  word_t       held_force_value;
  event        held_force_go;

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_held_flip
    always @(held_flip_event) begin
      if (flip_thread == thread) begin
        for (int wait_cycles = 0; wait_cycles < HELD_FLIP_WAIT && held_flips == 0; wait_cycles++) begin
          @(negedge clk);
          for (int port = 0; port < ALU_WR_PORTS; port++) begin
            if (held_flips == 0 && `IPK_TB_OPMEM_HELD(thread).held_valid_r[port]) begin
              held_force_port  = port;
              held_force_value = `IPK_TB_OPMEM_HELD(thread).held_data_r[port] ^ (word_t'(1) << flip_bit);
              held_flips++;
              ->held_force_go;
            end
          end
        end
        ->held_flip_done;
      end
    end

    for (genvar port = 0; port < ALU_WR_PORTS; port++) begin : g_port
      always @(held_force_go) begin
        if (flip_thread == thread && held_force_port == port) begin
          force `IPK_TB_OPMEM_HELD(thread).held_data_r[port] = held_force_value;
          @(negedge clk);
          while (`IPK_TB_OPMEM_HELD(thread).held_valid_r[port]) @(negedge clk);
          release `IPK_TB_OPMEM_HELD(thread).held_data_r[port];
        end
      end
    end
  end
`endif

  task automatic flip_held_word(input token_list_t tokens);
    int thread;
`ifndef IPK_TB_HELD_FLIP
    report("flip: this build has no operand-memory holding registers (IPK_TB_HELD_FLIP)");
    return;
`endif
    busy_thread(thread);
    if (thread < 0) begin
      report("flip: STATUS does not show exactly one busy thread");
      return;
    end
    $assertoff(0, dut);
    flip_thread = thread;
    flip_bit    = 32'(number(tokens[1]));
    held_flips  = 0;
    ->held_flip_event;
    @(held_flip_done);
    $display("  flip: bit %0d of a held word of thread %0d", flip_bit, flip_thread);
    if (held_flips == 0) report("flip: no held operand-memory word found");
  endtask

  // Words whose data bits are nonzero are live, so only those are flipped.
`ifndef IPK_TB_NO_OPMEM
  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_flip
    for (genvar bank = 0; bank < OPMEM_BANKS; bank++) begin : g_bank
      always @(flip_event) begin
        if (flip_thread == thread) begin
          for (int row = 0; row < ROWS_PER_BANK; row++) begin
            if (`IPK_TB_OPMEM_MEM(thread, bank)[row][WORD_W-1:0] != '0) begin
              `IPK_TB_OPMEM_MEM(thread, bank)[row][flip_bit] =
                  ~`IPK_TB_OPMEM_MEM(thread, bank)[row][flip_bit];
              flip_words++;
            end
          end
        end
      end
    end
  end
`endif

  // One live word of one bank, the ordinal-th in row order, modulo the live count
  event        flip_word_event;
  int unsigned flip_bank;
  int unsigned flip_ordinal;

  initial begin
    flip_bank    = 0;
    flip_ordinal = 0;
  end

`ifndef IPK_TB_NO_OPMEM
  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_flip_word
    for (genvar bank = 0; bank < OPMEM_BANKS; bank++) begin : g_bank
      always @(flip_word_event) begin
        if (flip_thread == thread && flip_bank == bank) begin
          int live;
          int target;
          live = 0;
          for (int row = 0; row < ROWS_PER_BANK; row++)
            if (`IPK_TB_OPMEM_MEM(thread, bank)[row][WORD_W-1:0] != '0) live++;
          if (live != 0) begin
            target = int'(flip_ordinal) % live;
            for (int row = 0; row < ROWS_PER_BANK; row++) begin
              if (`IPK_TB_OPMEM_MEM(thread, bank)[row][WORD_W-1:0] != '0) begin
                if (target == 0) begin
                  `IPK_TB_OPMEM_MEM(thread, bank)[row][flip_bit] =
                      ~`IPK_TB_OPMEM_MEM(thread, bank)[row][flip_bit];
                  flip_words++;
                end
                target--;
              end
            end
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Staging and key-store faults
  // ---------------------------------------------------------------------------
  localparam int unsigned KEY_PARITY_BIT = WORD_W;
  localparam int unsigned SLOT_WORDS = 256;

  event stage_flip_event;

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_stage_flip
    always @(stage_flip_event) begin
      if (flip_thread == thread) begin
        foreach (`IPK_TB_STAGE_MEM(thread)[row]) begin
          if (`IPK_TB_STAGE_MEM(thread)[row][WORD_W-1:0] != '0) begin
            `IPK_TB_STAGE_MEM(thread)[row][flip_bit] = ~`IPK_TB_STAGE_MEM(thread)[row][flip_bit];
            flip_words++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write addresses after the mark
  // ---------------------------------------------------------------------------
  localparam logic [AXI_IDW-1:0] RECORD_WRITE_ID = AXI_IDW'(2);

  u64_t        result_aw_cycle;
  u64_t        record_aw_cycle;
  int unsigned result_aw_id;
  int unsigned result_w_beats;

  initial begin
    result_aw_cycle = 0;
    record_aw_cycle = 0;
    result_aw_id    = 0;
    result_w_beats  = 0;
  end

  always @(posedge clk) begin
    if (rst_n && axi_awvalid && axi_awready) begin
      if (axi_awid == RECORD_WRITE_ID) begin
        if (record_aw_cycle == 0) record_aw_cycle = cycle;
      end else if (result_aw_cycle == 0) begin
        result_aw_cycle = cycle;
        result_aw_id    = int'(axi_awid);
      end
    end
    if (rst_n && axi_wvalid && axi_wready && result_aw_cycle != 0) result_w_beats++;
  end

  // ---------------------------------------------------------------------------
  // Record write beats
  // ---------------------------------------------------------------------------
  // The phase of the last record beat taken at each address, whatever its
  // response, kept until WAIT_RECORD_BEAT consumes it
  u64_t               write_addr  [$];
  logic [AXI_IDW-1:0] write_id    [$];
  bit                 record_beat [u64_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      write_addr.delete();
      write_id.delete();
      record_beat.delete();
    end else begin
      if (axi_awvalid && axi_awready) begin
        write_addr.push_back(u64_t'(axi_awaddr));
        write_id.push_back(axi_awid);
      end
      if (axi_wvalid && axi_wready && write_addr.size() > 0) begin
        if (write_id[0] == RECORD_WRITE_ID) record_beat[write_addr[0] & ~u64_t'(15)] = axi_wdata[127];
        if (axi_wlast) begin
          void'(write_addr.pop_front());
          void'(write_id.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor fetches by queue
  // ---------------------------------------------------------------------------
  u64_t ring_low    [NUM_QUEUES];
  u64_t ring_high   [NUM_QUEUES];
  int   fetch_queue [$];

  initial foreach (ring_high[queue]) ring_high[queue] = 0;

  always @(posedge clk) begin
    if (rst_n && axi_arvalid && axi_arready) begin
      foreach (ring_low[queue])
        if (u64_t'(axi_araddr) >= ring_low[queue] && u64_t'(axi_araddr) < ring_high[queue])
          fetch_queue.push_back(queue);
    end
  end

  // ---------------------------------------------------------------------------
  // Script state
  // ---------------------------------------------------------------------------
  string       test_name;
  string       script_path;
  int          line_number;
  int unsigned test_errors;
  bit          test_open;
  bit          skipping;
  bit          parse_error;
  u64_t        queue_sequence        [NUM_QUEUES];
  int unsigned protocol_errors_start;
  int unsigned port_errors_start;

  logic [ 7:0] last_status;
  u64_t        mark_cycle;
  u64_t        record_cycle;
  u64_t        last_exec;
  u64_t        last_total;
  longint      exec_end_offset       [string];

  string       count_group           [$];
  u64_t        count_exec            [$];
  u64_t        count_total           [$];

  function automatic void report(input string message);
    test_errors++;
    if (test_errors <= MAX_REPORTS)
      $display("  %s:%0d %s: %s", script_path, line_number, test_name, message);
  endfunction

  function automatic void abort_test(input string message);
    report(message);
    skipping = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Parsing
  // ---------------------------------------------------------------------------
  function automatic token_list_t split(input string line);
    token_list_t tokens;
    int          start;
    start = -1;
    for (int index = 0; index <= line.len(); index++) begin
      byte character;
      character = (index < line.len()) ? line.getc(index) : 8'h20;
      if (character == "#" && start < 0) break;
      if (character == " " || character == 8'h09 || character == 8'h0A || character == 8'h0D) begin
        if (start >= 0) tokens.push_back(line.substr(start, index - 1));
        start = -1;
      end else if (start < 0) begin
        start = index;
      end
    end
    return tokens;
  endfunction

  function automatic int hex_digit(input byte character);
    if (character >= "0" && character <= "9") return int'(character - "0");
    if (character >= "a" && character <= "f") return int'(character - "a") + 10;
    if (character >= "A" && character <= "F") return int'(character - "A") + 10;
    parse_error = 1'b1;
    return 0;
  endfunction

  function automatic u64_t hex(input string text);
    u64_t value;
    value = 0;
    for (int index = 0; index < text.len(); index++)
      value = (value << 4) | u64_t'(hex_digit(text.getc(index)));
    return value;
  endfunction

  function automatic u64_t number(input string text);
    u64_t value;
    value = 0;
    for (int index = 0; index < text.len(); index++) begin
      byte character;
      character = text.getc(index);
      if (character < "0" || character > "9") parse_error = 1'b1;
      else value = value * 10 + u64_t'(character - "0");
    end
    return value;
  endfunction

  function automatic longint signed_number(input string text);
    if (text.len() > 1 && text.getc(0) == "-") return -longint'(number(text.substr(1, text.len() - 1)));
    return longint'(number(text));
  endfunction

  function automatic logic [1:0] resp_code(input string text);
    case (text)
      "OKAY":   return RESP_OKAY;
      "EXOKAY": return RESP_EXOKAY;
      "SLVERR": return RESP_SLVERR;
      "DECERR": return RESP_DECERR;
      default: begin
        parse_error = 1'b1;
        return RESP_OKAY;
      end
    endcase
  endfunction

  function automatic string resp_name(input logic [1:0] resp);
    case (resp)
      RESP_OKAY:   return "OKAY";
      RESP_EXOKAY: return "EXOKAY";
      RESP_SLVERR: return "SLVERR";
      default:     return "DECERR";
    endcase
  endfunction

  function automatic int unsigned write_order(input string text);
    case (text)
      "BOTH":     return 0;
      "AW_FIRST": return 1;
      "W_FIRST":  return 2;
      default: begin
        parse_error = 1'b1;
        return 0;
      end
    endcase
  endfunction

  function automatic byte hex_byte(input string text, input int index);
    return byte'(hex_digit(text.getc(2 * index)) * 16 + hex_digit(text.getc(2 * index + 1)));
  endfunction

  function automatic int byte_count(input string text);
    return (text == "-") ? 0 : text.len() / 2;
  endfunction

  function automatic token_list_t split_choices(input string text);
    token_list_t choices;
    int          start;
    start = 0;
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text.getc(index) == "|") begin
        choices.push_back(text.substr(start, index - 1));
        start = index + 1;
      end
    end
    return choices;
  endfunction

  function automatic wide_t wide_hex(input string text);
    wide_t value;
    value = 0;
    if (text.len() > WIDE_W / 4) parse_error = 1'b1;
    for (int index = 0; index < text.len(); index++)
      value = (value << 4) | wide_t'(hex_digit(text.getc(index)));
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------
  task automatic lite_write(input bit root, input token_list_t tokens, input bit stop);
    logic [31:0] addr;
    logic [31:0] data;
    logic [ 3:0] strb;
    logic [ 1:0] resp;
    bit          ok;
    int unsigned order;
    int unsigned stop_after;
    addr = 32'(hex(tokens[1]));
    data = 32'(hex(tokens[2]));
    if (stop) begin
      strb       = 4'hF;
      order      = write_order(tokens[3]);
      stop_after = 32'(number(tokens[4]));
    end else begin
      strb       = 4'(hex(tokens[3]));
      order      = write_order(tokens[5]);
      stop_after = 0;
    end
    if (root) u_rot.write(ROT_AW'(addr), data, strb, order, stop_after, resp, ok);
    else u_host.write(HOST_AW'(addr), data, strb, order, stop_after, resp, ok);
    if (!ok) begin
      abort_test($sformatf("%s write %h: no response", root ? "rot" : "host", addr));
      return;
    end
    if (!stop && resp != resp_code(tokens[4]))
      report($sformatf("%s write %h: expected %s, seen %s", root ? "rot" : "host", addr, tokens[4],
                       resp_name(resp)));
  endtask

  task automatic lite_read(input bit root, input logic [31:0] addr, input int unsigned stop_after,
                           output logic [31:0] data, output logic [1:0] resp, output bit ok);
    if (root) u_rot.read(ROT_AW'(addr), stop_after, data, resp, ok);
    else u_host.read(HOST_AW'(addr), stop_after, data, resp, ok);
    if (!ok) abort_test($sformatf("%s read %h: no response", root ? "rot" : "host", addr));
  endtask

  task automatic check_read(input bit root, input token_list_t tokens);
    logic [31:0] addr;
    logic [31:0] expected;
    logic [31:0] mask;
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          ok;
    addr     = 32'(hex(tokens[1]));
    expected = 32'(hex(tokens[2]));
    mask     = 32'(hex(tokens[3]));
    lite_read(root, addr, 0, data, resp, ok);
    if (!ok) return;
    if ((data & mask) != expected || resp != resp_code(tokens[4]))
      report($sformatf("%s read %h: expected %h/%h %s, seen %h %s", root ? "rot" : "host", addr,
                       expected, mask, tokens[4], data, resp_name(resp)));
  endtask

  // A write and a read of the host port in progress together
  task automatic write_and_read(input token_list_t tokens);
    logic [31:0] read_data;
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    bit          read_ok;
    bit          write_ok;
    fork
      u_host.write(HOST_AW'(hex(tokens[1])), 32'(hex(tokens[2])), 4'hF, 0, 0, write_resp, write_ok);
      u_host.read(HOST_AW'(hex(tokens[4])), 0, read_data, read_resp, read_ok);
    join
    if (!write_ok || !read_ok) begin
      abort_test("write and read together: no response");
      return;
    end
    if (write_resp != resp_code(tokens[3]))
      report($sformatf("write %s with a read: expected %s, seen %s", tokens[1], tokens[3],
                       resp_name(write_resp)));
    if ((read_data & 32'(hex(tokens[6]))) != 32'(hex(tokens[5])) || read_resp != resp_code(tokens[7]))
      report($sformatf("read %s with a write: expected %s/%s %s, seen %h %s", tokens[4], tokens[5],
                       tokens[6], tokens[7], read_data, resp_name(read_resp)));
  endtask

  // Reads of both ports started on the same edge
  task automatic read_both_ports(input token_list_t tokens);
    logic [31:0] host_data;
    logic [31:0] rot_data;
    logic [ 1:0] host_resp;
    logic [ 1:0] rot_resp;
    bit          host_ok;
    bit          rot_ok;
    fork
      u_host.read(HOST_AW'(hex(tokens[1])), 0, host_data, host_resp, host_ok);
      u_rot.read(ROT_AW'(hex(tokens[5])), 0, rot_data, rot_resp, rot_ok);
    join
    if (!host_ok || !rot_ok) begin
      abort_test("reads of both ports: no response");
      return;
    end
    if ((host_data & 32'(hex(tokens[3]))) != 32'(hex(tokens[2])) || host_resp != resp_code(tokens[4]))
      report($sformatf("host read %s beside a rot read: expected %s/%s %s, seen %h %s", tokens[1], tokens[2],
                       tokens[3], tokens[4], host_data, resp_name(host_resp)));
    if ((rot_data & 32'(hex(tokens[7]))) != 32'(hex(tokens[6])) || rot_resp != resp_code(tokens[8]))
      report($sformatf("rot read %s beside a host read: expected %s/%s %s, seen %h %s", tokens[5], tokens[6],
                       tokens[7], tokens[8], rot_data, resp_name(rot_resp)));
  endtask

  task automatic poll(input bit root, input token_list_t tokens);
    logic [31:0] addr;
    logic [31:0] mask;
    logic [31:0] value;
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          ok;
    bit          equal;
    u64_t        limit;
    addr  = 32'(hex(tokens[1]));
    mask  = 32'(hex(tokens[2]));
    equal = (tokens[3] == "EQ");
    value = 32'(hex(tokens[4]));
    limit = cycle + number(tokens[5]);
    forever begin
      lite_read(root, addr, 0, data, resp, ok);
      if (!ok) return;
      if (resp == RESP_OKAY && (((data & mask) == value) == equal)) return;
      if (cycle > limit) begin
        abort_test($sformatf("%s poll %h: %s %h under mask %h not reached in %s cycles, last %h %s",
                             root ? "rot" : "host", addr, tokens[3], value, mask, tokens[5], data,
                             resp_name(resp)));
        return;
      end
      repeat (8) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------
  task automatic load_memory(input token_list_t tokens);
    u64_t addr;
    addr = hex(tokens[1]);
    for (int index = 0; index < byte_count(tokens[2]); index++)
      u_mem.poke(addr + u64_t'(index), hex_byte(tokens[2], index));
  endtask

  task automatic check_memory(input token_list_t tokens);
    u64_t addr;
    int   mismatches;
    int   first;
    addr       = hex(tokens[1]);
    mismatches = 0;
    first      = -1;
    for (int index = 0; index < byte_count(tokens[2]); index++) begin
      if (u_mem.peek(addr + u64_t'(index)) != hex_byte(tokens[2], index) ||
          !u_mem.was_written(addr + u64_t'(index))) begin
        mismatches++;
        if (first < 0) first = index;
      end
    end
    if (mismatches > 0)
      report($sformatf("memory %h: %0d of %0d bytes differ or were not written, first at +%0d (expected %h, seen %h)",
                       addr, mismatches, byte_count(tokens[2]), first, hex_byte(tokens[2], first),
                       u_mem.peek(addr + u64_t'(first))));
  endtask

  task automatic check_untouched(input token_list_t tokens, input bit reads);
    u64_t addr;
    u64_t length;
    addr   = hex(tokens[1]);
    length = number(tokens[2]);
    for (u64_t offset = 0; offset < length; offset++) begin
      if (reads ? u_mem.was_read(addr + offset) : u_mem.was_written(addr + offset)) begin
        report($sformatf("memory %h: byte +%0d was %s", addr, offset, reads ? "read" : "written"));
        return;
      end
    end
  endtask

  // CHECK_PREFIX addr bytes: every byte written, the first k as expected and
  // the rest zero, for some k
  task automatic check_prefix(input token_list_t tokens);
    u64_t addr;
    int   size;
    int   prefix;
    int   unwritten;
    addr      = hex(tokens[1]);
    size      = byte_count(tokens[2]);
    prefix    = 0;
    unwritten = 0;
    for (int index = 0; index < size; index++) if (!u_mem.was_written(addr + u64_t'(index))) unwritten++;
    while (prefix < size && u_mem.peek(addr + u64_t'(prefix)) == hex_byte(tokens[2], prefix)) prefix++;
    for (int index = prefix; index < size; index++) begin
      if (u_mem.peek(addr + u64_t'(index)) != 8'h00) begin
        report($sformatf("memory %h: byte +%0d is neither the result nor zero after a prefix of %0d", addr, index,
                         prefix));
        return;
      end
    end
    $display("  memory %h: %0d bytes of the result then zeros, %0d of %0d bytes not written", addr, prefix,
             unwritten, size);
    if (unwritten != 0) report($sformatf("memory %h: %0d bytes not written", addr, unwritten));
  endtask

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------
  // Registers are read only after the record's write response has settled
  localparam int unsigned RECORD_SETTLE = 32;

  task automatic wait_record(input token_list_t tokens);
    u64_t addr;
    bit   phase;
    u64_t limit;
    addr  = hex(tokens[1]);
    phase = bit'(number(tokens[2]));
    limit = cycle + number(tokens[3]);
    while (!(u_mem.sequence_of(addr) != 0 && u_mem.peek(addr + 15) >> 7 == 8'(phase))) begin
      if (cycle > limit) begin
        abort_test($sformatf("record %h with phase %0d not written in %s cycles", addr, phase,
                             tokens[3]));
        return;
      end
      @(negedge clk);
    end
    record_cycle = cycle;
    repeat (RECORD_SETTLE) @(negedge clk);
  endtask

  // WAIT_RECORD_BEAT addr phase timeout: returns in the cycle after the
  // record's write beat, before its write response, so that a register
  // write can follow it at once. Memory holds no bytes of a failed write, so
  // the beat is taken from the manager port.
  task automatic wait_record_beat(input token_list_t tokens);
    u64_t addr;
    bit   phase;
    u64_t limit;
    addr  = hex(tokens[1]);
    phase = bit'(number(tokens[2]));
    limit = cycle + number(tokens[3]);
    while (!(record_beat.exists(addr) && record_beat[addr] == phase)) begin
      if (cycle > limit) begin
        abort_test($sformatf("record beat %h with phase %0d not taken in %s cycles", addr, phase,
                             tokens[3]));
        return;
      end
      @(negedge clk);
    end
    record_beat.delete(addr);
    record_cycle = cycle;
  endtask

  // A status field may list outcomes as 00|11, with the byte counts as 64|0
  function automatic bit status_allowed(input record_t fields, input string statuses, input string counts);
    token_list_t status_list;
    token_list_t count_list;
    status_list = split_choices(statuses);
    count_list  = split_choices(counts);
    if (status_list.size() != count_list.size()) begin
      parse_error = 1'b1;
      return 1'b0;
    end
    foreach (status_list[index])
      if (fields.status == status_e'(hex(status_list[index])) &&
          fields.result_bytes == 16'(number(count_list[index])))
        return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_record(input token_list_t tokens);
    int unsigned queue;
    u64_t        addr;
    logic [127:0] record;
    record_t     fields;
    u64_t        sequence_number;
    queue = 32'(number(tokens[1]));
    addr  = hex(tokens[2]);
    for (int index = 0; index < 16; index++) record[8*index+:8] = u_mem.peek(addr + u64_t'(index));
    fields = record_t'(record);
    last_status = 8'(fields.status);
    last_exec   = u64_t'(fields.exec_cycles);
    last_total  = u64_t'(fields.total_cycles);
    if (split_choices(tokens[4]).size() > 1)
      $display("  record %h: status %h of the outcomes %s", addr, fields.status, tokens[4]);
    if (fields.sq_index != 16'(number(tokens[3])) || !status_allowed(fields, tokens[4], tokens[5]) ||
        fields.phase != 1'(number(tokens[6])) || fields.reserved != '0 || fields.reserved1 != '0)
      report($sformatf("record %h: expected index %s status %s bytes %s phase %s, seen %0d %h %0d %0d (reserved %h %h)",
                       addr, tokens[3], tokens[4], tokens[5], tokens[6], fields.sq_index,
                       fields.status, fields.result_bytes, fields.phase, fields.reserved,
                       fields.reserved1));
    if (fields.exec_cycles > fields.total_cycles)
      report($sformatf("record %h: exec_cycles %0d above total_cycles %0d", addr,
                       fields.exec_cycles, fields.total_cycles));
    if ((tokens[8] == "ZERO" && fields.exec_cycles != 0) ||
        (tokens[8] == "POSITIVE" && fields.exec_cycles == 0))
      report($sformatf("record %h: exec_cycles %0d, expected %s", addr, fields.exec_cycles, tokens[8]));
    if (tokens[8] != "ZERO" && tokens[8] != "POSITIVE" && tokens[8] != "ANY") parse_error = 1'b1;
    sequence_number = u_mem.sequence_of(addr);
    if (queue < NUM_QUEUES) begin
      if (sequence_number <= queue_sequence[queue])
        report($sformatf("record %h of queue %0d written out of order", addr, queue));
      queue_sequence[queue] = sequence_number;
    end
    // Each job as it ends, so a stopped run shows how far it came
    $display("  job queue %0d index %0d: status %h, exec_cycles %0d, total_cycles %0d, cycle %0d", queue,
             fields.sq_index, fields.status, fields.exec_cycles, fields.total_cycles, cycle);
    $fflush();
    if (tokens[7] != "-") begin
      count_group.push_back(tokens[7]);
      count_exec.push_back(u64_t'(fields.exec_cycles));
      count_total.push_back(u64_t'(fields.total_cycles));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Arbitration shares
  // ---------------------------------------------------------------------------
  task automatic check_fetch_share(input token_list_t tokens);
    int   first;
    int   count;
    int   queue;
    int   taken;
    first = int'(number(tokens[1]));
    count = int'(number(tokens[2]));
    queue = int'(number(tokens[3]));
    taken = 0;
    if (fetch_queue.size() < first + count) begin
      report($sformatf("shares: %0d descriptor fetches logged, fewer than %0d", fetch_queue.size(),
                       first + count));
      return;
    end
    for (int index = first; index < first + count; index++) if (fetch_queue[index] == queue) taken++;
    $display("  share of queue %0d: %0d of %0d fetches (allowed %s to %s)", queue, taken, count, tokens[4],
             tokens[5]);
    if (taken < int'(number(tokens[4])) || taken > int'(number(tokens[5])))
      report($sformatf("queue %0d took %0d of %0d fetches, outside %s to %s", queue, taken, count,
                       tokens[4], tokens[5]));
  endtask

  // ---------------------------------------------------------------------------
  // Cycle counts
  // ---------------------------------------------------------------------------
  task automatic expect_equal_counts(input string group, input int expected_members);
    int   members;
    u64_t exec_first;
    u64_t total_first;
    int   exec_differ;
    int   total_differ;
    members      = 0;
    exec_differ  = 0;
    total_differ = 0;
    foreach (count_group[index]) begin
      if (count_group[index] != group) continue;
      if (members == 0) begin
        exec_first  = count_exec[index];
        total_first = count_total[index];
      end
      if (count_exec[index] != exec_first) exec_differ++;
      if (count_total[index] != total_first) total_differ++;
      members++;
    end
    if (members < 2 || members != expected_members) begin
      report($sformatf("count group %s has %0d members, expected %0d", group, members, expected_members));
      return;
    end
    $display("  counts %s: %0d jobs, exec_cycles %0d, total_cycles %0d, %0d and %0d differ", group,
             members, exec_first, total_first, exec_differ, total_differ);
    if (exec_differ != 0 || total_differ != 0) begin
      foreach (count_group[index])
        if (count_group[index] == group)
          $display("    exec %0d total %0d", count_exec[index], count_total[index]);
      report($sformatf("cycle counts of group %s differ", group));
    end
  endtask

  // Counts of the first member of each group, which must differ by the given amounts
  task automatic expect_count_delta(input token_list_t tokens);
    int   first_a;
    int   first_b;
    u64_t total_delta;
    u64_t exec_delta;
    first_a = -1;
    first_b = -1;
    foreach (count_group[index]) begin
      if (count_group[index] == tokens[1] && first_a < 0) first_a = index;
      if (count_group[index] == tokens[2] && first_b < 0) first_b = index;
    end
    if (first_a < 0 || first_b < 0) begin
      report($sformatf("count groups %s and %s need a member each", tokens[1], tokens[2]));
      return;
    end
    total_delta = count_total[first_b] - count_total[first_a];
    exec_delta  = count_exec[first_b] - count_exec[first_a];
    $display("  counts %s to %s: total_cycles %0d to %0d, exec_cycles %0d to %0d", tokens[1], tokens[2],
             count_total[first_a], count_total[first_b], count_exec[first_a], count_exec[first_b]);
    if (total_delta != number(tokens[3]) || exec_delta != number(tokens[4]))
      report($sformatf("counts %s to %s: expected differences %s and %s, seen %0d and %0d", tokens[1],
                       tokens[2], tokens[3], tokens[4], longint'(total_delta), longint'(exec_delta)));
  endtask

  function automatic real group_mean(input string group, output int members);
    real sum;
    sum     = 0.0;
    members = 0;
    foreach (count_group[index]) begin
      if (count_group[index] == group) begin
        sum += real'(count_exec[index]);
        members++;
      end
    end
    return members > 0 ? sum / members : 0.0;
  endfunction

  task automatic report_rate(input token_list_t tokens);
    real short_mean;
    real long_mean;
    real rate;
    int  short_members;
    int  long_members;
    u64_t products;
    u64_t limit;
    short_mean = group_mean(tokens[1], short_members);
    long_mean  = group_mean(tokens[2], long_members);
    products   = number(tokens[3]);
    limit      = number(tokens[5]);
    if (short_members == 0 || long_members == 0 || products == 0) begin
      report("rate: a count group is empty");
      return;
    end
    rate = (long_mean - short_mean) / real'(products);
    $display("  rate %s: %0.1f cycles per Montgomery product per thread, both threads busy (limit %0d%s)",
             tokens[4], rate, limit, limit == 0 ? ", not checked at this size" : "");
    if (limit != 0 && rate > real'(limit))
      report($sformatf("rate %s: %0.1f cycles above the limit %0d", tokens[4], rate, limit));
  endtask

  task automatic report_latency(input token_list_t tokens);
    u64_t latency;
    u64_t limit;
    latency = record_cycle - mark_cycle;
    limit   = number(tokens[2]);
    $display("  latency %s: %0d cycles from the doorbell write to the record in host memory (limit %0d)",
             tokens[1], latency, limit);
    if (record_cycle <= mark_cycle) report($sformatf("latency %s: no record after the mark", tokens[1]));
    else if (limit != 0 && latency > limit)
      report($sformatf("latency %s: %0d cycles, above the limit %0d", tokens[1], latency, limit));
  endtask

  // ---------------------------------------------------------------------------
  // Requests after error responses
  // ---------------------------------------------------------------------------
  // CHECK_ERROR_STOPS: since the last check, no thread issued a read after a
  // read error of its own or a write after a write error of its own, and no
  // record was issued while a thread that had a write error still waited for
  // responses. The last holds only while one job runs.
  task automatic check_error_stops();
    $display("  after errors: %0d reads, %0d writes, %0d records before the responses",
             u_mem.reads_after_error, u_mem.writes_after_error, u_mem.early_records);
    if (u_mem.reads_after_error != 0) report("a thread issued a read after its read error");
    if (u_mem.writes_after_error != 0) report("a thread issued a write after its write error");
    if (u_mem.early_records != 0) report("a record was issued before every write response had arrived");
    u_mem.clear_error_stops();
  endtask

  // ---------------------------------------------------------------------------
  // Signatures
  // ---------------------------------------------------------------------------
  // CHECK_ECDSA dst bytes n p a gx gy qx qy e
  task automatic check_ecdsa(input token_list_t tokens);
    u64_t   addr;
    int     size;
    int     unwritten;
    wide_t  r;
    wide_t  s;
    curve_t curve;
    addr      = hex(tokens[1]);
    size      = int'(number(tokens[2]));
    r         = 0;
    s         = 0;
    unwritten = 0;
    for (int index = 0; index < 2 * size; index++) begin
      if (!u_mem.was_written(addr + u64_t'(index))) unwritten++;
      if (index < size) r = (r << 8) | wide_t'(u_mem.peek(addr + u64_t'(index)));
      else s = (s << 8) | wide_t'(u_mem.peek(addr + u64_t'(index)));
    end
    curve.n = wide_hex(tokens[3]);
    curve.p = wide_hex(tokens[4]);
    curve.a = wide_hex(tokens[5]);
    if (unwritten != 0) report($sformatf("signature %h: %0d bytes not written", addr, unwritten));
    else if (!ecdsa_verify(curve, wide_hex(tokens[6]), wide_hex(tokens[7]), wide_hex(tokens[8]),
                           wide_hex(tokens[9]), wide_hex(tokens[10]), r, s))
      report($sformatf("signature %h: r %h s %h does not verify", addr, r, s));
  endtask

  // ---------------------------------------------------------------------------
  // Reset and fault injection
  // ---------------------------------------------------------------------------
  // Returns on the falling edge before a rising edge that sees the address valid
  task automatic wait_bus(input token_list_t tokens);
    u64_t limit;
    limit = cycle + number(tokens[2]);
    forever begin
      if (tokens[1] == "AW" ? axi_awvalid : axi_arvalid) return;
      if (tokens[1] != "AW" && tokens[1] != "AR") begin
        parse_error = 1'b1;
        return;
      end
      if (cycle > limit) begin
        abort_test($sformatf("no %s request in %s cycles", tokens[1], tokens[2]));
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    u_host.idle();
    u_rot.idle();
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic flip_operand_memory(input token_list_t tokens);
    logic [31:0] status;
    logic [ 1:0] resp;
    bit          ok;
    lite_read(1'b0, 32'h008, 0, status, resp, ok);
    if (!ok) return;
    if (status[2:1] == 2'b01) flip_thread = 0;
    else if (status[2:1] == 2'b10) flip_thread = 1;
    else begin
      report($sformatf("flip: STATUS %h does not show exactly one busy thread", status));
      return;
    end
    // A flipped word breaks the design's own invariants downstream, so its
    // assertions stay off until the next script opens.
    $assertoff(0, dut);
    flip_bit     = 32'(number(tokens[2]));
    flip_words   = 0;
    ->flip_event;
    @(negedge clk);
    $display("  flip: bit %0d of %0d live words of thread %0d", flip_bit, flip_words, flip_thread);
    if (flip_words == 0) report("flip: no live operand-memory word found");
  endtask

  // Thread whose THREADn_BUSY bit alone is set, or -1
  task automatic busy_thread(output int thread);
    logic [31:0] status;
    logic [ 1:0] resp;
    bit          ok;
    thread = -1;
    lite_read(1'b0, 32'h008, 0, status, resp, ok);
    if (!ok) return;
    if (status[2:1] == 2'b01) thread = 0;
    else if (status[2:1] == 2'b10) thread = 1;
  endtask

  // SAVE_TIMING label store: the end of execute of the job just checked,
  // taken as the record's write address less the store term of its results
  task automatic save_timing(input token_list_t tokens);
    u64_t store;
    store = number(tokens[2]);
    if (record_aw_cycle == 0 || result_aw_cycle == 0) begin
      report("timing: no result and record write after the mark");
      return;
    end
    exec_end_offset[tokens[1]] = longint'(record_aw_cycle - mark_cycle) - longint'(store);
    $display("  timing %s: first result write %0d, record write %0d cycles after the mark, store term %0d, exec_cycles %0d, total_cycles %0d",
             tokens[1], result_aw_cycle - mark_cycle, record_aw_cycle - mark_cycle, store, last_exec, last_total);
  endtask

  // FLIP_OPMEM_AT label offset bit: every live word of the busy thread, at the
  // saved end of execute plus the offset
  task automatic flip_operand_memory_at(input token_list_t tokens);
    u64_t target;
    int   thread;
    if (!exec_end_offset.exists(tokens[1])) begin
      report($sformatf("flip: no timing saved as %s", tokens[1]));
      return;
    end
    target = u64_t'(longint'(mark_cycle) + exec_end_offset[tokens[1]] + signed_number(tokens[2]));
    thread = -1;
    while (thread < 0 && cycle + 64 < target) begin
      busy_thread(thread);
      if (thread < 0) repeat (8) @(negedge clk);
    end
    if (thread < 0) begin
      report("flip: no single busy thread found before the flip cycle");
      return;
    end
    while (cycle < target) @(negedge clk);
    $assertoff(0, dut);
    flip_thread = thread;
    flip_bit    = 32'(number(tokens[3]));
    flip_words  = 0;
    ->flip_event;
    @(negedge clk);
    $display("  flip: bit %0d of %0d live words of thread %0d, %0d cycles after the mark (%s %s)", flip_bit,
             flip_words, flip_thread, target - mark_cycle, tokens[1], tokens[2]);
    if (flip_words == 0) report("flip: no live operand-memory word found");
  endtask

  // FLIP_OPMEM_WORD bank ordinal bit: one live word of one bank of the busy thread
  task automatic flip_operand_word(input token_list_t tokens);
    int thread;
    busy_thread(thread);
    if (thread < 0) begin
      report("flip: STATUS does not show exactly one busy thread");
      return;
    end
    $assertoff(0, dut);
    flip_thread  = thread;
    flip_bank    = 32'(number(tokens[1]));
    flip_ordinal = 32'(number(tokens[2]));
    flip_bit     = 32'(number(tokens[3]));
    flip_words   = 0;
    ->flip_word_event;
    @(negedge clk);
    $display("  flip: bit %0d of live word %0d of bank %0d of thread %0d, %0d flipped", flip_bit, flip_ordinal,
             flip_bank, flip_thread, flip_words);
    if (flip_words == 0) report("flip: the bank holds no live word");
  endtask

  // FLIP_STAGE beats bit: every nonzero staging word of the thread that writes
  // the result, once that many write beats have gone out after its first address
  task automatic flip_stage(input token_list_t tokens);
    u64_t limit;
    u64_t beats;
    beats = number(tokens[1]);
    limit = cycle + DEFAULT_WATCHDOG;
    while (result_aw_cycle == 0 || result_w_beats < beats) begin
      if (cycle > limit) begin
        report("stage flip: no result write after the mark");
        return;
      end
      @(negedge clk);
    end
    $assertoff(0, dut);
    flip_thread = result_aw_id;
    flip_bit    = 32'(number(tokens[2]));
    flip_words  = 0;
    ->stage_flip_event;
    @(negedge clk);
    $display("  stage flip: bit %0d of %0d staging words of thread %0d after %0d write beats", flip_bit, flip_words,
             flip_thread, result_w_beats);
    if (flip_words == 0) report("stage flip: no nonzero staging word found");
  endtask

  // KEY_FLIP slot word bit KEEP|PARITY: KEEP also flips the parity bit, so the
  // word reads back as a consistent wrong value
  task automatic flip_key_word(input token_list_t tokens);
    int unsigned address;
    int unsigned bit_index;
    address   = 32'(number(tokens[1])) * SLOT_WORDS + 32'(number(tokens[2]));
    bit_index = 32'(number(tokens[3]));
    if (tokens[4] != "KEEP" && tokens[4] != "PARITY") begin
      parse_error = 1'b1;
      return;
    end
    `IPK_TB_KEYSTORE_MEM[address][bit_index] = ~`IPK_TB_KEYSTORE_MEM[address][bit_index];
    if (tokens[4] == "KEEP")
      `IPK_TB_KEYSTORE_MEM[address][KEY_PARITY_BIT] = ~`IPK_TB_KEYSTORE_MEM[address][KEY_PARITY_BIT];
    $display("  key flip: slot %s word %s bit %0d, parity %s", tokens[1], tokens[2], bit_index,
             tokens[4] == "KEEP" ? "kept consistent" : "broken");
  endtask

  // KEY_WRITE slot word value: a key-store word with its parity
  task automatic write_key_word(input token_list_t tokens);
    int unsigned address;
    u64_t        value;
    address = 32'(number(tokens[1])) * SLOT_WORDS + 32'(number(tokens[2]));
    value   = hex(tokens[3]);
    `IPK_TB_KEYSTORE_MEM[address][WORD_W-1:0]     = value;
    `IPK_TB_KEYSTORE_MEM[address][KEY_PARITY_BIT] = ^value;
  endtask

  // The force holds the inverted result for the given cycles, so that any
  // product leaving a PE in that window is wrong. A third token gives the word
  // to hold instead, the same for every thread.
  task automatic force_pe_result(input token_list_t tokens);
`ifdef IPK_TB_PE_RESULT
    automatic logic [$bits(`IPK_TB_PE_RESULT)-1:0] held = `IPK_TB_PE_RESULT;
    if (tokens.size() > 2) held = ~{NUM_THREADS{hex(tokens[2])}};
    $assertoff(0, dut);
    force `IPK_TB_PE_RESULT = ~held;
    repeat (number(tokens[1])) @(negedge clk);
    release `IPK_TB_PE_RESULT;
    $display("  force: PE result inverted for %s cycles", tokens[1]);
`else
    report("force: no PE result signal is defined (IPK_TB_PE_RESULT)");
`endif
  endtask

  // With +fetch_trace=N the bench prints every array write for N cycles after
  // each WAIT_FETCH, as cycles from the fetch, to read force windows from.
  u64_t fetch_trace_from;
  u64_t fetch_trace_cycles;
  initial begin
    fetch_trace_from = 0;
    if (!$value$plusargs("fetch_trace=%d", fetch_trace_cycles)) fetch_trace_cycles = 0;
  end

`ifdef IPK_TB_PE_WRITE
  always @(negedge clk) begin
    if (fetch_trace_from != 0 && cycle - fetch_trace_from < fetch_trace_cycles)
      for (int thread = 0; thread < NUM_THREADS; thread++)
        if (`IPK_TB_PE_WRITE.o_wr_valid[thread])
          $display("  fetch trace: +%0d thread %0d write %h", cycle - fetch_trace_from, thread,
                   `IPK_TB_PE_WRITE.o_wr_addr[thread]);
  end
`endif

  // WAIT_FETCH address count timeout: returns in the cycle in which a thread
  // fetches the address after another one for the count-th time, so that a
  // force can follow a step of a loop however the program before it moved.
  task automatic wait_fetch(input token_list_t tokens);
`ifdef IPK_TB_ROM_ADDR
    automatic int unsigned address = 32'(number(tokens[1]));
    automatic u64_t        start   = cycle;
    automatic int unsigned seen    = 0;
    automatic logic        [NUM_THREADS-1:0][ipk_ucode_pkg::UC_AW-1:0] previous;
    previous = `IPK_TB_ROM_ADDR;
    while (seen < number(tokens[2])) begin
      @(negedge clk);
      for (int thread = 0; thread < NUM_THREADS; thread++)
        if (`IPK_TB_ROM_ADDR[thread] == ipk_ucode_pkg::UC_AW'(address) &&
            previous[thread] != ipk_ucode_pkg::UC_AW'(address))
          seen++;
      previous = `IPK_TB_ROM_ADDR;
      if (seen < number(tokens[2]) && cycle - start > number(tokens[3])) begin
        report($sformatf("fetch: address %s reached %0d of %s times in %s cycles", tokens[1], seen,
                         tokens[2], tokens[3]));
        return;
      end
    end
    $display("  fetch: address %s reached %s times after %0d cycles", tokens[1], tokens[2], cycle - start);
    fetch_trace_from = cycle;
`else
    report("fetch: no ROM address signal is defined (IPK_TB_ROM_ADDR)");
`endif
  endtask

  // FORCE_WQ cycles: every write of the busy thread's array write queue held
  // back, so that the queue fills, its next result words are dropped and the
  // job must end with FAULT
  task automatic force_write_queue(input token_list_t tokens);
`ifdef IPK_TB_WQ_FREE0
    int thread;
    busy_thread(thread);
    if (thread < 0) begin
      report("force: STATUS does not show exactly one busy thread");
      return;
    end
    $assertoff(0, dut);
    if (thread == 0) force `IPK_TB_WQ_FREE0 = '0;
    else force `IPK_TB_WQ_FREE1 = '0;
    repeat (number(tokens[1])) @(negedge clk);
    if (thread == 0) release `IPK_TB_WQ_FREE0;
    else release `IPK_TB_WQ_FREE1;
    $display("  force: writes of the write queue of thread %0d held back for %s cycles", thread, tokens[1]);
`else
    report("force: no write queue signals are defined (IPK_TB_WQ_FREE0, IPK_TB_WQ_FREE1)");
`endif
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  function automatic int unsigned protocol_failures();
    return u_mem.protocol_errors + u_check.failures + u_host_check.failures + u_rot_check.failures;
  endfunction

  task automatic open_test(input string name);
    $asserton(0, dut);
    test_name             = name;
    test_errors           = 0;
    test_open             = 1'b1;
    skipping              = 1'b0;
    protocol_errors_start = protocol_failures();
    port_errors_start     = port_errors;
    u_mem.error_overlap   = 0;
    u_mem.bus_defaults();
    u_mem.clear_error_stops();
    u_mem.latency_max     = 0;
    u_mem.reads_max       = 0;
    last_status           = 8'hFF;
    mark_cycle            = cycle;
    record_cycle          = 0;
    exec_end_offset.delete();
    count_group.delete();
    count_exec.delete();
    count_total.delete();
    foreach (queue_sequence[queue]) queue_sequence[queue] = 0;
    foreach (ring_high[queue]) ring_high[queue] = 0;
    fetch_queue.delete();
    record_beat.delete();
  endtask

  task automatic close_test();
    int unsigned protocol;
    protocol = protocol_failures() - protocol_errors_start + port_errors - port_errors_start;
    if (protocol != 0) report($sformatf("%0d protocol or reset errors on the ports", protocol));
    $display("  longest read latency %0d cycles, at most %0d reads outstanding", u_mem.latency_max,
             u_mem.reads_max);
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s (%0d cycles)", test_name, cycle);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
    test_open = 1'b0;
  endtask

  task automatic run_line(input token_list_t tokens);
    string command;
    command = tokens[0];
    parse_error = 1'b0;
    case (command)
      "TEST":          open_test(tokens[1]);
      "SEED": begin
        u_mem.seed(number(tokens[1]));
        u_entropy.seed(number(tokens[1]));
      end
      "RESET":         apply_reset(32'(number(tokens[1])));
      "IDLE":          repeat (number(tokens[1])) @(negedge clk);
      "HOST_WR":       lite_write(1'b0, tokens, 1'b0);
      "ROT_WR":        lite_write(1'b1, tokens, 1'b0);
      "HOST_WR_ABORT": lite_write(1'b0, tokens, 1'b1);
      "ROT_WR_ABORT":  lite_write(1'b1, tokens, 1'b1);
      "HOST_RD":       check_read(1'b0, tokens);
      "ROT_RD":        check_read(1'b1, tokens);
      "HOST_RD_ABORT": begin
        logic [31:0] data;
        logic [ 1:0] resp;
        bit          ok;
        lite_read(1'b0, 32'(hex(tokens[1])), 32'(number(tokens[2])), data, resp, ok);
      end
      "HOST_WR_RD":    write_and_read(tokens);
      "HOST_POLL":     poll(1'b0, tokens);
      "ROT_POLL":      poll(1'b1, tokens);
      "MEM":           load_memory(tokens);
      "CHECK_MEM":     check_memory(tokens);
      "CHECK_NOWRITE": check_untouched(tokens, 1'b0);
      "CHECK_NOREAD":  check_untouched(tokens, 1'b1);
      "TRACK_CLEAR": begin
        u_mem.clear_tracking();
        foreach (queue_sequence[queue]) queue_sequence[queue] = 0;
      end
      "ERR_INJECT":
      u_mem.add_error(tokens[1] == "WR", hex(tokens[2]), hex(tokens[3]), resp_code(tokens[4]));
      "ERR_CLEAR":     u_mem.clear_errors();
      "BACKPRESSURE": begin
        u_mem.backpressure  = (tokens[1] == "ON");
        u_mem.stall_percent = 32'(number(tokens[2]));
      end
      "INTERLEAVE":    u_mem.interleave = (tokens[1] == "ON");
      "READ_LATENCY": begin
        u_mem.read_low  = 32'(number(tokens[1]));
        u_mem.read_high = 32'(number(tokens[2]));
        if (u_mem.read_low == 0 || u_mem.read_high < u_mem.read_low) parse_error = 1'b1;
      end
      "B_LATENCY": begin
        u_mem.write_latency = 32'(number(tokens[1]));
        if (u_mem.write_latency == 0) parse_error = 1'b1;
      end
      "W_READY": begin
        u_mem.wready_percent = 32'(number(tokens[1]));
        if (u_mem.wready_percent == 0) parse_error = 1'b1;
      end
      "ENTROPY_STALL": u_entropy.stall(32'(number(tokens[1])));
      "ENTROPY_FIXED":
      if (tokens[1] == "OFF") u_entropy.unfix();
      else u_entropy.fix(64'(hex(tokens[1])));
      "WAIT_RECORD":   wait_record(tokens);
      "WAIT_RECORD_BEAT": wait_record_beat(tokens);
      "CHECK_RECORD":  check_record(tokens);
      "CHECK_IRQ":
      if ((irq & 16'(hex(tokens[1]))) != 16'(hex(tokens[2])))
        report($sformatf("interrupts: expected %s under %s, seen %h", tokens[2], tokens[1], irq));
      "FLIP_OPMEM":    flip_operand_memory(tokens);
      "FLIP_HELD":     flip_held_word(tokens);
      "FORCE_PE":      force_pe_result(tokens);
      "WAIT_FETCH":    wait_fetch(tokens);
      "FORCE_WQ":      force_write_queue(tokens);
      "SAVE_TIMING":   save_timing(tokens);
      "FLIP_OPMEM_AT": flip_operand_memory_at(tokens);
      "FLIP_OPMEM_WORD": flip_operand_word(tokens);
      "FLIP_STAGE":    flip_stage(tokens);
      "KEY_FLIP":      flip_key_word(tokens);
      "KEY_WRITE":     write_key_word(tokens);
      "CHECK_PREFIX":  check_prefix(tokens);
      "CHECK_ECDSA":   check_ecdsa(tokens);
      "MARK": begin
        mark_cycle      = cycle;
        result_aw_cycle = 0;
        record_aw_cycle = 0;
        result_w_beats  = 0;
      end
      "REPORT_LATENCY": report_latency(tokens);
      "IF_STATUS": begin
        token_list_t rest;
        for (int index = 2; index < tokens.size(); index++) rest.push_back(tokens[index]);
        if (rest.size() == 0) parse_error = 1'b1;
        else if (last_status == 8'(hex(tokens[1]))) run_line(rest);
      end
      "CHECK_ERROR_OVERLAP": begin
        $display("  error beat with %0d other reads of its thread outstanding", u_mem.error_overlap);
        if (u_mem.error_overlap < number(tokens[1]))
          report($sformatf("no error beat met %s other reads of its thread", tokens[1]));
      end
      "CHECK_ERROR_STOPS": check_error_stops();
      "EXPECT_EQUAL_COUNTS": expect_equal_counts(tokens[1], int'(number(tokens[2])));
      "REPORT_RATE":   report_rate(tokens);
      "EXPECT_COUNT_DELTA": expect_count_delta(tokens);
      "WAIT_BUS":      wait_bus(tokens);
      "CHECK_READS_OUTSTANDING":
      if (u_mem.reads_max < number(tokens[1]))
        report($sformatf("at most %0d reads were outstanding, fewer than %s", u_mem.reads_max, tokens[1]));
      "CHECK_LATENCY_WITHIN":
      if (u_mem.latency_max > number(tokens[1]))
        report($sformatf("read latency reached %0d cycles, above %s, so the bus left the budget",
                         u_mem.latency_max, tokens[1]));
      "PORTS_RD":      read_both_ports(tokens);
      "FETCH_RING": begin
        ring_low[number(tokens[1])]  = hex(tokens[2]);
        ring_high[number(tokens[1])] = hex(tokens[2]) + number(tokens[3]);
      end
      "FETCH_CLEAR":   fetch_queue.delete();
      "CHECK_FETCH_SHARE": check_fetch_share(tokens);
      "CHECK_WRITTEN_BEFORE":
      if (u_mem.sequence_of(hex(tokens[1])) == 0 || u_mem.sequence_of(hex(tokens[2])) == 0 ||
          u_mem.sequence_of(hex(tokens[1])) >= u_mem.sequence_of(hex(tokens[2])))
        report($sformatf("the line of %s was not written before the line of %s", tokens[1], tokens[2]));
      default:         parse_error = 1'b1;
    endcase
    if (parse_error) abort_test($sformatf("cannot parse command %s", command));
  endtask

  task automatic run_script(input string path);
    int          handle;
    string       line;
    token_list_t tokens;
    script_path = path;
    line_number = 0;
    handle      = $fopen(path, "r");
    if (handle == 0) begin
      failed++;
      $display("FAIL %s (cannot open the script)", path);
      return;
    end
    test_open = 1'b0;
    while ($fgets(line, handle) > 0) begin
      line_number++;
      tokens = split(line);
      if (tokens.size() == 0) continue;
      if (tokens[0] == "END") begin
        if (test_open) close_test();
        continue;
      end
      if (tokens[0] != "TEST" && !test_open) begin
        failed++;
        $display("FAIL %s:%0d (command outside a test)", path, line_number);
        break;
      end
      if (skipping && tokens[0] != "TEST") continue;
      run_line(tokens);
    end
    if (test_open) begin
      report("script ends inside a test");
      close_test();
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string list_path;
    string path;
    int    handle;
    passed         = 0;
    failed         = 0;
    watchdog_limit = DEFAULT_WATCHDOG;
    rst_n          = 1'b0;
    void'($value$plusargs("max_cycles=%d", watchdog_limit));
    repeat (2) @(negedge clk);
    if ($value$plusargs("script=%s", path)) begin
      run_script(path);
    end else if ($value$plusargs("scripts=%s", list_path)) begin
      handle = $fopen(list_path, "r");
      if (handle == 0) begin
        failed++;
        $display("FAIL cannot open the script list %s", list_path);
      end else begin
        string line;
        while ($fgets(line, handle) > 0) begin
          token_list_t tokens;
          tokens = split(line);
          if (tokens.size() > 0) run_script(tokens[0]);
        end
        $fclose(handle);
      end
    end else begin
      failed++;
      $display("FAIL no +script or +scripts argument");
    end
    if (passed + failed == 0) begin
      failed++;
      $display("FAIL no test ran");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "top-level tests failed");
    $finish;
  end

endmodule
