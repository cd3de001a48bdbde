// =============================================================================
// tb_fv_seq.sv : random run of the sequencer pair harness
// =============================================================================

module tb_fv_seq;
  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG = 200_000;

  logic                     clk;
  int                       cyc;
  int                       passed;
  int                       failed;

  nbytes_t                  e_bytes;
  logic                     abort;
  logic                     alu_go;
  logic                     mont_go;
  logic                     sys_go;
  logic                     flag_public;
  logic    [           1:0] flag_secret;
  logic    [ALU_XVAL_W-1:0] xval_public;
  logic    [ALU_XVAL_W-1:0] xval_secret_0;
  logic    [ALU_XVAL_W-1:0] xval_secret_1;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fv_seq_pair u_pair (
      .i_clk          (clk),
      .i_e_bytes      (e_bytes),
      .i_abort        (abort),
      .i_alu_go       (alu_go),
      .i_mont_go      (mont_go),
      .i_sys_go       (sys_go),
      .i_flag_public  (flag_public),
      .i_flag_secret  (flag_secret),
      .i_xval_public  (xval_public),
      .i_xval_secret_0(xval_secret_0),
      .i_xval_secret_1(xval_secret_1)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Public checks pass, so the program runs to its end; secrets change freely.
  int secret_picks;
  int modulus_bits;
  int end_cycle;
  int end_count;

  always @(negedge clk) begin
    abort         <= 1'b0;
    alu_go        <= ($urandom_range(3) != 0);
    mont_go       <= ($urandom_range(3) != 0);
    sys_go        <= ($urandom_range(3) != 0);
    flag_public   <= 1'b1;
    flag_secret   <= 2'($urandom);
    xval_public   <= ALU_XVAL_W'(modulus_bits);
    xval_secret_0 <= ALU_XVAL_W'($urandom);
    xval_secret_1 <= ALU_XVAL_W'($urandom);
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (u_pair.mont_valid[0] && (u_pair.mont[0].b_base[0] != u_pair.mont[1].b_base[0])) begin
      secret_picks <= secret_picks + 1;
    end
    if (u_pair.job_end[0]) begin
      end_cycle <= cyc;
      end_count <= end_count + 1;
    end
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog at cycle %0d: %0d passed, %0d failed", cyc, passed, failed + 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    cyc          = 0;
    passed       = 0;
    failed       = 0;
    secret_picks = 0;
    end_count    = 0;
    e_bytes      = nbytes_t'($urandom_range(16, 1));
    modulus_bits = $urandom_range(128, 1);
    flag_public  = 1'b1;
    wait (end_count == 1);
    repeat (20) @(posedge clk);
    $display("%0d-bit modulus, %0d-byte exponent: job end at cycle %0d, %0d issues with a secret table pick",
             modulus_bits, e_bytes, end_cycle, secret_picks);
    if (secret_picks != 0) passed++;
    else failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "secret addressing not reached");
    $finish;
  end

endmodule
