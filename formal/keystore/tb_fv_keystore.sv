// =============================================================================
// tb_fv_keystore.sv : random run of the key store ownership harness
// =============================================================================

module tb_fv_keystore;
  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned WATCHDOG = CYCLES + 100;
  localparam int unsigned RESET_AT = 20_000;

  logic                         clk;
  logic                         rst_n;
  int                           cyc;
  int                           passed;
  int                           failed;

  logic                         cmd_valid;
  slot_id_t                     cmd_slot;
  key_cmd_e                     cmd;
  logic                         wr_valid;
  slot_id_t                     wr_slot;
  logic       [    SLOT_AW-1:0] wr_addr;
  word_t                        wr_data;
  slot_meta_t [  NUM_SLOTS-1:0] meta;
  logic       [NUM_THREADS-1:0] req_valid;
  key_req_t   [NUM_THREADS-1:0] req;
  logic       [NUM_THREADS-1:0] job_free;
  logic       [NUM_THREADS-1:0] host_grant;
  logic       [NUM_THREADS-1:0] prep_end;
  logic       [NUM_THREADS-1:0] prep_ok;
  logic       [NUM_THREADS-1:0] kput_valid;
  word_t      [NUM_THREADS-1:0] kput_word;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fv_keystore u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ks_cmd_valid (cmd_valid),
      .i_ks_cmd_slot  (cmd_slot),
      .i_ks_cmd       (cmd),
      .i_ks_wr_valid  (wr_valid),
      .i_ks_wr_slot   (wr_slot),
      .i_ks_wr_addr   (wr_addr),
      .i_ks_wr_data   (wr_data),
      .i_slot_meta    (meta),
      .i_key_req_valid(req_valid),
      .i_key_req      (req),
      .i_job_free     (job_free),
      .i_host_grant   (host_grant),
      .i_prep_end     (prep_end),
      .i_prep_ok      (prep_ok),
      .i_kput_valid   (kput_valid),
      .i_kput_word    (kput_word)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Two owner tags and a few job types, so that owned and foreign requests
  // both occur; commands are rare enough for slots to reach READY.
  function automatic job_op_e pick_op();
    case ($urandom_range(
        6
    ))
      0:       return OP_DH;
      1:       return OP_RSA_CRT;
      2:       return OP_ECDSA_SIGN;
      3:       return OP_ECDH;
      4:       return OP_X25519;
      5:       return OP_SLOT_PREP;
      default: return OP_MODEXP;
    endcase
  endfunction

  always @(negedge clk) begin
    cmd_valid <= ($urandom_range(40) == 0);
    cmd_slot  <= slot_id_t'($urandom);
    cmd       <= key_cmd_e'($urandom_range(3, 1));
    wr_valid  <= ($urandom_range(3) == 0);
    wr_slot   <= slot_id_t'($urandom);
    wr_addr   <= SLOT_AW'($urandom);
    wr_data   <= {$urandom, $urandom};
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ($urandom_range(200) == 0) begin
        meta[s].owner_tag <= owner_tag_t'($urandom_range(1));
        meta[s].policy    <= POLICY_W'($urandom);
        meta[s].slot_type <= slot_type_e'($urandom_range(1));
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      req_valid[t] <= ($urandom_range(3) == 0);
      req[t].slot <= slot_id_t'($urandom);
      req[t].owner_tag <= owner_tag_t'($urandom_range(1));
      req[t].opcode <= pick_op();
      req[t].prep <= ($urandom_range(5) == 0);
      req[t].write <= ($urandom_range(7) == 0);
      req[t].n_bytes <= ($urandom_range(7) == 0) ? nbytes_t'($urandom) : '0;
      req[t].probe <= ($urandom_range(7) == 0);
      req[t].generation <= ($urandom_range(3) == 0) ? GEN_W'($urandom) :
                                                      u_harness.slot_gen[req[t].slot];
      job_free[t] <= ($urandom_range(3) == 0) && !u_harness.job_r[t];
      host_grant[t] <= ($urandom_range(7) == 0);
      prep_end[t] <= ($urandom_range(60) == 0);
      prep_ok[t] <= ($urandom_range(5) != 0);
      kput_valid[t] <= ($urandom_range(2) != 0);
      kput_word[t] <= {$urandom, $urandom};
      req[t].offset <= ($urandom_range(3) == 0) ? SLOT_AW'($urandom) : SLOT_AW'($urandom_range(16));
      req[t].words <= ($urandom_range(
          7
      ) == 0) ? (SLOT_AW + 1)'($urandom) : (SLOT_AW + 1)'($urandom_range(
          12
      ));
    end

    // Aim host reads at READY slots with the fields that suit them, and
    // preparation reads and writes of a running job at its own slot
    for (int t = 0; t < NUM_THREADS; t++) begin
      automatic slot_id_t s = slot_id_t'($urandom);
      if ((u_harness.slot_state[s] == SS_READY) && ($urandom_range(1) == 0)) begin
        req_valid[t]      <= 1'b1;
        req[t].slot       <= s;
        req[t].opcode     <= (meta[s].slot_type == SLOT_ECC) ? OP_ECDH : OP_RSA_CRT;
        req[t].owner_tag  <= meta[s].owner_tag;
        req[t].generation <= u_harness.slot_gen[s];
        req[t].n_bytes    <= '0;
        req[t].prep       <= 1'b0;
        req[t].write      <= 1'b0;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (u_harness.job_r[t] && ($urandom_range(1) == 0)) begin
        req_valid[t]      <= 1'b1;
        req[t].slot       <= u_harness.job_slot_r[t];
        req[t].opcode     <= OP_SLOT_PREP;
        req[t].prep       <= 1'b1;
        req[t].generation <= ($urandom_range(3) == 0) ? GEN_W'($urandom) : u_harness.job_gen_r[t];
        req[t].offset     <= SLOT_AW'($urandom_range(60));
        req[t].words      <= (SLOT_AW + 1)'($urandom_range(4, 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int granted;
  int refused;
  int prep_granted;
  int host_granted;
  int zeroize_in_burst;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (rst_n && u_harness.key_done[t]) begin
        if (u_harness.key_ok[t]) begin
          granted <= granted + 1;
        end else begin
          refused <= refused + 1;
        end
      end
      if (rst_n && u_harness.accept[t] && u_harness.i_key_req[t].prep && u_harness.ref_allowed(
              u_harness.slot_state[u_harness.i_key_req[t].slot],
              meta[u_harness.i_key_req[t].slot],
              u_harness.slot_gen[u_harness.i_key_req[t].slot],
              u_harness.own_job[t],
              u_harness.job_gen_r[t],
              u_harness.i_key_req[t]
          )) begin
        prep_granted <= prep_granted + 1;
      end
      if (rst_n && u_harness.accept[t] && !u_harness.i_key_req[t].prep && u_harness.ref_allowed(
              u_harness.slot_state[u_harness.i_key_req[t].slot],
              meta[u_harness.i_key_req[t].slot],
              u_harness.slot_gen[u_harness.i_key_req[t].slot],
              u_harness.own_job[t],
              u_harness.job_gen_r[t],
              u_harness.i_key_req[t]
          )) begin
        host_granted <= host_granted + 1;
      end
      if (rst_n && u_harness.hold_r[t] && u_harness.allowed_r[t] && !u_harness.closed_r[t] &&
          u_harness.zeroize_now[u_harness.slot_r[t]]) begin
        zeroize_in_burst <= zeroize_in_burst + 1;
      end
    end
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog at cycle %0d: %0d passed, %0d failed", cyc, passed, failed + 1);
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    cyc              = 0;
    passed           = 0;
    failed           = 0;
    granted          = 0;
    refused          = 0;
    prep_granted     = 0;
    host_granted     = 0;
    zeroize_in_burst = 0;
    meta             = '0;
    req              = '0;
    req_valid        = '0;
    job_free         = '0;
    host_grant       = '0;
    prep_end         = '0;
    prep_ok          = '0;
    kput_valid       = '0;
    kput_word        = '0;
    rst_n            = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (cyc == RESET_AT);
    @(negedge clk) rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    wait (cyc == CYCLES);
    $display("granted %0d, refused %0d, host reads %0d, preparation requests %0d",
             granted, refused, host_granted, prep_granted);
    $display("ZEROIZE during a burst %0d", zeroize_in_burst);
    check(granted != 0, "no request was granted");
    check(refused != 0, "no request was refused");
    check(zeroize_in_burst != 0, "no ZEROIZE met a burst");
    check(prep_granted != 0, "no preparation request was granted");
    check(host_granted != 0, "no host read was granted");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "harness not exercised");
    $finish;
  end

endmodule
