// =============================================================================
// tb_seq.sv : two sequencer copies on behavioral unit models
// =============================================================================

module tb_seq;
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;

  localparam int unsigned JOB_CYCLE_LIMIT = 8_000_000;

  logic i_clk;
  logic i_rst_n;
  logic [NUM_THREADS-1:0][UC_AW-1:0] rom_addr;
  uc_instr_t [NUM_THREADS-1:0] rom_data;
  logic go;
  logic [NUM_THREADS-1:0] loaded, done, eof, pass;
  int unsigned exec_cycles[NUM_THREADS];
  logic [7:0] status[NUM_THREADS];
  logic [7:0] opcode[NUM_THREADS];
  int unsigned n_bytes[NUM_THREADS];
  int unsigned e_bytes[NUM_THREADS];
  int passed;
  int failed;
  longint job_cycles;

  // ---------------------------------------------------------------------------
  // Clock, ROM and copies
  // ---------------------------------------------------------------------------
  initial i_clk = 1'b0;
  always #1 i_clk = !i_clk;

  ipk_ucode_rom u_rom (
      .i_clk (i_clk),
      .i_addr(rom_addr),
      .o_data(rom_data)
  );

  for (genvar copy = 0; copy < NUM_THREADS; copy++) begin : g_copy
    tb_seq_env #(
        .COPY(copy)
    ) u_env (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .o_rom_addr   (rom_addr[copy]),
        .i_rom_data   (rom_data[copy]),
        .i_go         (go),
        .o_loaded     (loaded[copy]),
        .o_done       (done[copy]),
        .o_eof        (eof[copy]),
        .o_pass       (pass[copy]),
        .o_exec_cycles(exec_cycles[copy]),
        .o_status     (status[copy]),
        .o_opcode     (opcode[copy]),
        .o_n_bytes    (n_bytes[copy]),
        .o_e_bytes    (e_bytes[copy])
    );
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
      wait (&done);
      for (int copy = 0; copy < NUM_THREADS; copy++) begin
        if (pass[copy]) passed++;
        else failed++;
      end
      $display("job %02x L=%0d E=%0d status %02x/%02x exec %0d/%0d cycles %s", opcode[0],
               n_bytes[0], e_bytes[0], status[0], status[1], exec_cycles[0], exec_cycles[1],
               (pass == '1) ? "ok" : "FAIL");

      // Equal public inputs must give equal execute times
      if (exec_cycles[0] == exec_cycles[1]) begin
        passed++;
      end else begin
        $display("ERROR: copies ended %0d cycles apart",
                 int'(exec_cycles[0]) - int'(exec_cycles[1]));
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sequencer bench failed");
    $finish;
  end

endmodule
