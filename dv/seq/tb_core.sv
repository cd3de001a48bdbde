// =============================================================================
// tb_core.sv : two sequencers on the real array, ALU lanes and memories
// =============================================================================

module tb_core;
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;

  localparam int unsigned JOB_CYCLE_LIMIT = 8_000_000;
  localparam int unsigned NT = NUM_THREADS;

  logic i_clk;
  logic i_rst_n;
  logic go;
  logic [NT-1:0] loaded, done, eof, pass;
  int unsigned exec_cycles[NT];
  logic [7:0] status[NT];
  logic [7:0] opcode[NT];
  int unsigned n_bytes[NT];
  int unsigned e_bytes[NT];
  logic [NT-1:0] skipped;
  int unsigned paired_exec;
  string paired_job;
  int passed;
  int failed;
  longint job_cycles;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic [NT-1:0][UC_AW-1:0] rom_addr;
  uc_instr_t [NT-1:0] rom_data;
  logic [NT-1:0] seq_start;
  job_params_t [NT-1:0] seq_params;
  logic [NT-1:0] sys_valid, sys_ready, sys_done;
  sys_req_t [NT-1:0] sys;
  logic [NT-1:0] mont_valid, mont_ready, mont_idle, mont_src_done;
  mont_issue_t [NT-1:0] mont;
  logic [NT-1:0][1:0] arr_rd_valid;
  opaddr_t [NT-1:0][1:0] arr_rd_addr;
  word_t [NT-1:0][1:0] arr_rd_data;
  logic [NT-1:0] arr_wr_valid;
  opaddr_t [NT-1:0] arr_wr_addr;
  word_t [NT-1:0] arr_wr_data;
  logic [NT-1:0] array_clear, array_clear_busy;
  logic [NT-1:0] alu_valid, alu_ready, alu_idle, alu_flag;
  alu_issue_t [NT-1:0] alu;
  logic [NT-1:0][12:0] alu_xval;
  logic [NT-1:0][1:0] alu_wr_valid;
  opaddr_t [NT-1:0][1:0] alu_wr_addr;
  logic [NT-1:0][3:0] alu_mem_rd_valid, alu_mem_rd_grant;
  opaddr_t [NT-1:0][3:0] alu_mem_rd_addr;
  word_t   [NT-1:0][3:0] alu_mem_rd_data;
  logic [NT-1:0][1:0] alu_mem_wr_valid, alu_mem_wr_grant;
  opaddr_t [NT-1:0][1:0] alu_mem_wr_addr;
  word_t   [NT-1:0][1:0] alu_mem_wr_data;
  logic [NT-1:0] opmem_clear, opmem_clear_busy;
  logic [NT-1:0][5:0] lane_valid;
  opaddr_t [NT-1:0][5:0] lane_addr;
  logic [NT-1:0] tp_valid, tp_ready, tp_we, tp_rvalid, perr;
  opaddr_t [NT-1:0] tp_addr;
  word_t [NT-1:0] tp_wdata, tp_rdata;
  opmem_perr_t [NT-1:0] perr_port;

  // ---------------------------------------------------------------------------
  // Clock and shared units
  // ---------------------------------------------------------------------------
  initial i_clk = 1'b0;
  always #1 i_clk = !i_clk;

  ipk_ucode_rom u_rom (
      .i_clk (i_clk),
      .i_addr(rom_addr),
      .o_data(rom_data)
  );

  for (genvar t = 0; t < NT; t++) begin : g_lane
    assign lane_valid[t] = {alu_mem_wr_valid[t], alu_mem_rd_valid[t]};
    assign lane_addr[t]  = {alu_mem_wr_addr[t], alu_mem_rd_addr[t]};
  end

  ipk_mont_array u_mont_array (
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
      .o_wq_overflow()
  );

  // ---------------------------------------------------------------------------
  // Threads
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NT; t++) begin : g_thread
    ipk_seq #(
        .THREAD_ID(t)
    ) u_seq (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .o_rom_addr     (rom_addr[t]),
        .i_rom_data     (rom_data[t]),
        .i_start        (seq_start[t]),
        .i_params       (seq_params[t]),
        .i_abort        (1'b0),
        .o_idle_ack     (),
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

    tb_core_thread #(
        .COPY(t)
    ) u_thread (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_go              (go),
        .o_loaded          (loaded[t]),
        .o_done            (done[t]),
        .o_eof             (eof[t]),
        .o_pass            (pass[t]),
        .o_exec_cycles     (exec_cycles[t]),
        .o_status          (status[t]),
        .o_opcode          (opcode[t]),
        .o_n_bytes         (n_bytes[t]),
        .o_e_bytes         (e_bytes[t]),
        .o_skipped         (skipped[t]),
        .o_start           (seq_start[t]),
        .o_params          (seq_params[t]),
        .i_sys_valid       (sys_valid[t]),
        .o_sys_ready       (sys_ready[t]),
        .i_sys             (sys[t]),
        .o_sys_done        (sys_done[t]),
        .o_opmem_clear     (opmem_clear[t]),
        .i_opmem_clear_busy(opmem_clear_busy[t]),
        .o_array_clear     (array_clear[t]),
        .i_array_clear_busy(array_clear_busy[t]),
        .i_array_idle      (mont_idle[t]),
        .o_tp_valid        (tp_valid[t]),
        .i_tp_ready        (tp_ready[t]),
        .o_tp_we           (tp_we[t]),
        .o_tp_addr         (tp_addr[t]),
        .o_tp_wdata        (tp_wdata[t]),
        .i_tp_rvalid       (tp_rvalid[t]),
        .i_tp_rdata        (tp_rdata[t]),
        .i_perr            (perr[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Issue trace of thread 0
  // ---------------------------------------------------------------------------
  logic trace;
  initial trace = $test$plusargs("trace");

  always @(posedge i_clk) begin
    if (trace && i_rst_n) begin
      if (alu_valid[0] && alu_ready[0])
        $display(
            "%0t ALU %s w%0d a %0d b %0d c %0d d %0d imm %0d",
            $time,
            alu[0].op.name(),
            alu[0].words,
            alu[0].a_base,
            alu[0].b_base,
            alu[0].c_base,
            alu[0].d_base,
            alu[0].imm
        );
      if (mont_valid[0] && mont_ready[0])
        $display(
            "%0t MONT %s w%0d r%0d a %0d b %0d d %0d",
            $time,
            mont[0].op.name(),
            mont[0].words,
            mont[0].rows,
            mont[0].a_base[0],
            mont[0].b_base[0],
            mont[0].d_base[0]
        );
      for (int port = 0; port < 2; port++)
      if (alu_wr_valid[0][port]) $display("%0t   alu write %0d", $time, alu_wr_addr[0][port]);
      if (arr_wr_valid[0]) $display("%0t   array write %0d", $time, arr_wr_addr[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Step starts of thread 0
  // ---------------------------------------------------------------------------
  // With +step_addr=A the bench prints the job cycle at which thread 0 fetches
  // address A after fetching another one, which marks each ladder step.
  int unsigned step_addr;
  logic step_print;
  logic [UC_AW-1:0] step_prev_addr;
  initial step_print = $value$plusargs("step_addr=%d", step_addr);

  always @(posedge i_clk) begin
    step_prev_addr <= rom_addr[0];
    if (step_print && i_rst_n && rom_addr[0] == UC_AW'(step_addr) &&
        step_prev_addr != UC_AW'(step_addr))
      $display("step start %0d", job_cycles);
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n || go) begin
      job_cycles <= 0;
    end else begin
      job_cycles <= job_cycles + 1;
      if (job_cycles > longint'(JOB_CYCLE_LIMIT)) begin
        $display("ERROR: job ran past %0d cycles", JOB_CYCLE_LIMIT);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job pairs
  // ---------------------------------------------------------------------------
  initial begin
    passed = 0;
    failed = 0;
    go = 1'b0;
    i_rst_n = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    forever begin
      wait ((&(loaded | eof)) || (|eof));
      @(posedge i_clk);
      if (|eof) begin
        if (!(&eof)) begin
          $display("ERROR: the copies have different job counts");
          failed++;
        end
        break;
      end
      if (opcode[0] != opcode[1] || n_bytes[0] != n_bytes[1] || e_bytes[0] != e_bytes[1]) begin
        $display("ERROR: job pair with different public sizes");
        failed++;
      end
      go <= 1'b1;
      @(posedge i_clk);
      go <= 1'b0;
      @(posedge i_clk);
      // Results are read one edge after done rises. They arrive over port
      // connections of their own, and Verilator resumed the wait before
      // those had settled.
      wait (&done);
      @(posedge i_clk);
      for (int copy = 0; copy < NUM_THREADS; copy++) begin
        if (pass[copy]) passed++;
        else failed++;
      end
      $display("job %02x L=%0d E=%0d status %02x/%02x exec %0d/%0d cycles %s", opcode[0],
               n_bytes[0], e_bytes[0], status[0], status[1], exec_cycles[0], exec_cycles[1],
               (pass == '1) ? "ok" : "FAIL");

      // Equal public inputs must give equal execute times. A job run alone
      // must take as long as the last pair of its opcode and sizes.
      if (|skipped) begin
        int unsigned alone;
        alone = skipped[0] ? exec_cycles[1] : exec_cycles[0];
        if (paired_job == $sformatf("%02x %0d %0d", opcode[0], n_bytes[0], e_bytes[0]) &&
            alone == paired_exec) begin
          passed++;
        end else begin
          $display("ERROR: alone %0d cycles, paired %s %0d cycles", alone, paired_job,
                   paired_exec);
          failed++;
        end
      end else if (exec_cycles[0] == exec_cycles[1]) begin
        paired_job  = $sformatf("%02x %0d %0d", opcode[0], n_bytes[0], e_bytes[0]);
        paired_exec = exec_cycles[0];
        passed++;
      end else begin
        $display("ERROR: copies ended %0d cycles apart",
                 int'(exec_cycles[0]) - int'(exec_cycles[1]));
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sequencer core bench failed");
    $finish;
  end

endmodule
