// =============================================================================
// tb_fv_thread_m18.sv : random run of the M18 equivalence harness
// =============================================================================

module tb_fv_thread_m18;
  import ipk_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_EVERY = 4_000;
  localparam int unsigned SEED = 18;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   checked = 0;
  int   differ = 0;
  int   running = 0;

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Inputs, all random
  // ---------------------------------------------------------------------------
  logic        job_grant_valid;
  job_grant_t  job_grant;
  logic        prep_grant_valid;
  prep_grant_t prep_grant;
  logic        prep_abort;
  logic        rd_cmd_ready;
  logic        rd_word_valid;
  logic [ 5:0] rd_word_index;
  word_t       rd_word;
  logic        rd_done;
  logic [ 1:0] rd_resp;
  logic        wr_cmd_ready;
  logic        wr_word_ready;
  logic        wr_done;
  logic [ 1:0] wr_resp;
  logic        key_req_ready;
  logic        key_word_valid;
  word_t       key_word;
  logic        key_done;
  logic        key_ok;
  key_info_t   key_info;
  logic        kput_ready;
  logic        pool_full;
  word_t       pool_word;
  logic        done_ready;
  logic        idle_ack;
  logic        sys_valid;
  sys_req_t    sys;
  logic        tp_ready;
  logic        tp_rvalid;
  word_t       tp_rdata;
  logic        perr;
  logic        opmem_clear_busy;
  logic        array_clear_busy;
  logic        sweep_busy;
  logic [15:0] bus_budget;

  fv_thread_m18 u_pair (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_job_grant_valid (job_grant_valid),
      .i_job_grant       (job_grant),
      .i_prep_grant_valid(prep_grant_valid),
      .i_prep_grant      (prep_grant),
      .i_prep_abort      (prep_abort),
      .i_rd_cmd_ready    (rd_cmd_ready),
      .i_rd_word_valid   (rd_word_valid),
      .i_rd_word_index   (rd_word_index),
      .i_rd_word         (rd_word),
      .i_rd_done         (rd_done),
      .i_rd_resp         (rd_resp),
      .i_wr_cmd_ready    (wr_cmd_ready),
      .i_wr_word_ready   (wr_word_ready),
      .i_wr_done         (wr_done),
      .i_wr_resp         (wr_resp),
      .i_key_req_ready   (key_req_ready),
      .i_key_word_valid  (key_word_valid),
      .i_key_word        (key_word),
      .i_key_done        (key_done),
      .i_key_ok          (key_ok),
      .i_key_info        (key_info),
      .i_kput_ready      (kput_ready),
      .i_pool_full       (pool_full),
      .i_pool_word       (pool_word),
      .i_done_ready      (done_ready),
      .i_idle_ack        (idle_ack),
      .i_sys_valid       (sys_valid),
      .i_sys             (sys),
      .i_tp_ready        (tp_ready),
      .i_tp_rvalid       (tp_rvalid),
      .i_tp_rdata        (tp_rdata),
      .i_perr            (perr),
      .i_opmem_clear_busy(opmem_clear_busy),
      .i_array_clear_busy(array_clear_busy),
      .i_sweep_busy      (sweep_busy),
      .i_bus_budget      (bus_budget)
  );

  function automatic logic [255:0] noise();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Grants follow the port rules and are rare, so that jobs run for a while
  initial begin
    void'($urandom(SEED));
    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      rst_n            = (cycle % RESET_EVERY) != 0;
      prep_grant       = prep_grant_t'(noise());
      prep_abort       = chance(1);
      rd_cmd_ready     = chance(80);
      rd_word_valid    = chance(60);
      rd_word_index    = 6'($urandom);
      rd_word          = word_t'(noise());
      rd_done          = chance(10);
      rd_resp          = chance(95) ? 2'b00 : 2'($urandom);
      wr_cmd_ready     = chance(80);
      wr_word_ready    = chance(80);
      wr_done          = chance(10);
      wr_resp          = chance(95) ? 2'b00 : 2'($urandom);
      key_req_ready    = chance(70);
      key_word_valid   = chance(50);
      key_word         = word_t'(noise());
      key_done         = chance(10);
      key_ok           = chance(80);
      key_info         = key_info_t'(noise());
      kput_ready       = chance(70);
      pool_full        = chance(70);
      pool_word        = word_t'(noise());
      done_ready       = chance(70);
      idle_ack         = chance(30);
      sys_valid        = chance(20);
      sys              = sys_req_t'(noise());
      tp_ready         = chance(80);
      tp_rvalid        = chance(50);
      tp_rdata         = word_t'(noise());
      perr             = chance(1);
      opmem_clear_busy = chance(30);
      array_clear_busy = chance(30);
      sweep_busy       = chance(30);
      bus_budget       = 16'($urandom % 512);
      #1;
      job_grant_valid  = u_pair.gold.job_req && chance(5);
      job_grant        = job_grant_t'(noise());
      prep_grant_valid = u_pair.gold.job_req && !job_grant_valid && chance(2);
      @(posedge clk);
      #1;
      if (rst_n) begin
        if ((u_pair.state_same !== 1'b0) && (u_pair.gold === u_pair.mutant)) begin
          checked++;
          running += int'(u_pair.u_gold.svc_active);
        end else begin
          differ++;
        end
      end
    end
    if (differ != 0) begin
      $display("FAIL equivalence (%0d errors)", differ);
      $display("0 passed, 1 failed");
    end else begin
      $display("PASS equivalence");
      $display("1 passed, 0 failed");
    end
    $display("%0d cycles compared, %0d of them with a running job", checked, running);
    $finish;
  end

endmodule
