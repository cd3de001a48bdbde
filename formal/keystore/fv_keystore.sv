// =============================================================================
// fv_keystore.sv : key store read port ownership proof harness
// =============================================================================

module fv_keystore
  import ipk_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_ks_cmd_valid,
    input slot_id_t                     i_ks_cmd_slot,
    input key_cmd_e                     i_ks_cmd,
    input logic                         i_ks_wr_valid,
    input slot_id_t                     i_ks_wr_slot,
    input logic       [    SLOT_AW-1:0] i_ks_wr_addr,
    input word_t                        i_ks_wr_data,
    input slot_meta_t [  NUM_SLOTS-1:0] i_slot_meta,
    input logic       [NUM_THREADS-1:0] i_key_req_valid,
    input key_req_t   [NUM_THREADS-1:0] i_key_req,
    input logic       [NUM_THREADS-1:0] i_job_free,
    input logic       [NUM_THREADS-1:0] i_host_grant,
    input logic       [NUM_THREADS-1:0] i_prep_end,
    input logic       [NUM_THREADS-1:0] i_prep_ok,
    input logic       [NUM_THREADS-1:0] i_kput_valid,
    input word_t      [NUM_THREADS-1:0] i_kput_word
);

  localparam int unsigned LEFT_W = SLOT_AW + 1;
  localparam int unsigned GAP_W = 3;
  localparam int unsigned GAP_MAX = 2;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                                     ks_wr_ready;
  slot_state_e [  NUM_SLOTS-1:0]            slot_state;
  logic        [  NUM_SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic                                     sweep_busy;
  logic                                     prep_pending;
  logic        [NUM_THREADS-1:0]            prep_grant_valid;
  prep_grant_t                              prep_grant;
  logic        [NUM_THREADS-1:0]            prep_abort;
  logic        [NUM_THREADS-1:0]            kput_ready;
  logic        [NUM_THREADS-1:0]            key_req_ready;
  logic        [NUM_THREADS-1:0]            key_word_valid;
  word_t       [NUM_THREADS-1:0]            key_word;
  logic        [NUM_THREADS-1:0]            key_done;
  logic        [NUM_THREADS-1:0]            key_ok;
  logic        [NUM_THREADS-1:0]            key_fault;
  key_info_t   [NUM_THREADS-1:0]            key_info;

  ipk_keystore u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ks_cmd_valid  (i_ks_cmd_valid),
      .i_ks_cmd_slot   (i_ks_cmd_slot),
      .i_ks_cmd        (i_ks_cmd),
      .i_ks_wr_valid   (i_ks_wr_valid),
      .o_ks_wr_ready   (ks_wr_ready),
      .i_ks_wr_slot    (i_ks_wr_slot),
      .i_ks_wr_addr    (i_ks_wr_addr),
      .i_ks_wr_data    (i_ks_wr_data),
      .i_slot_meta     (i_slot_meta),
      .o_slot_state    (slot_state),
      .o_slot_gen      (slot_gen),
      .o_sweep_busy    (sweep_busy),
      .i_job_free      (i_job_free),
      .i_host_grant    (i_host_grant),
      .o_prep_pending  (prep_pending),
      .o_prep_grant_valid(prep_grant_valid),
      .o_prep_grant    (prep_grant),
      .o_prep_abort    (prep_abort),
      .i_prep_end      (i_prep_end),
      .i_prep_ok       (i_prep_ok),
      .i_key_req_valid (i_key_req_valid),
      .o_key_req_ready (key_req_ready),
      .i_key_req       (i_key_req),
      .o_key_word_valid(key_word_valid),
      .o_key_word      (key_word),
      .o_key_done      (key_done),
      .o_key_ok        (key_ok),
      .o_key_fault     (key_fault),
      .o_key_info      (key_info),
      .i_kput_valid    (i_kput_valid),
      .o_kput_ready    (kput_ready),
      .i_kput_word     (i_kput_word)
  );

  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{ks_wr_ready, prep_pending, prep_abort, key_fault, key_info};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Reference access rule
  // ---------------------------------------------------------------------------
  // Written from the interface rule, not from the key store's own check.
  function automatic logic policy_allows(logic [POLICY_W-1:0] policy, job_op_e opcode);
    case (opcode)
      OP_DH:         return policy[POL_DH];
      OP_RSA_CRT:    return policy[POL_RSA_CRT];
      OP_ECDSA_SIGN: return policy[POL_ECDSA_SIGN];
      OP_ECDH:       return policy[POL_ECDH];
      OP_X25519:     return policy[POL_X25519];
      default:       return 1'b0;
    endcase
  endfunction

  // A preparation request is allowed only from the thread running that slot's
  // own preparation job, under the generation the job was started with, which
  // must still be the slot's.
  function automatic logic ref_allowed(slot_state_e state, slot_meta_t meta,
                                       logic [GEN_W-1:0] generation, logic own_job,
                                       logic [GEN_W-1:0] job_gen, key_req_t req);
    if (req.prep) begin
      return (req.opcode == OP_SLOT_PREP) && (state == SS_PREPARING) && own_job &&
             (req.generation == job_gen) && (req.generation == generation);
    end
    return (state == SS_READY) && !req.write && (meta.owner_tag == req.owner_tag) &&
           policy_allows(meta.policy, req.opcode) && (req.probe || (req.generation == generation));
  endfunction

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // ---------------------------------------------------------------------------
  // Commands seen by the key store
  // ---------------------------------------------------------------------------
  logic                 cmd_taken;
  logic [NUM_SLOTS-1:0] zeroize_now;
  logic [NUM_SLOTS-1:0] lock_now;
  logic [NUM_SLOTS-1:0] relock_r;
  logic [NUM_SLOTS-1:0] closed_now;

  assign cmd_taken = i_rst_n && i_ks_cmd_valid && !sweep_busy;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      zeroize_now[s] = cmd_taken && (i_ks_cmd == KCMD_ZEROIZE) && (i_ks_cmd_slot == SLOT_W'(s));
      lock_now[s]    = cmd_taken && (i_ks_cmd == KCMD_LOCK) && (i_ks_cmd_slot == SLOT_W'(s)) &&
          (slot_state[s] == SS_LOADING);
      closed_now[s] = relock_r[s] || zeroize_now[s];
    end
  end

  // A slot is closed from reset or ZEROIZE until its next accepted LOCK.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      relock_r <= '1;
    end else begin
      relock_r <= (relock_r | zeroize_now) & ~lock_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Preparation jobs as the threads see them
  // ---------------------------------------------------------------------------
  logic     [NUM_THREADS-1:0]            job_r;
  slot_id_t [NUM_THREADS-1:0]            job_slot_r;
  logic     [NUM_THREADS-1:0][GEN_W-1:0] job_gen_r;
  logic     [NUM_THREADS-1:0]            own_job;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_job[t] = job_r[t] && (job_slot_r[t] == i_key_req[t].slot);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!i_rst_n) begin
        job_r[t]      <= 1'b0;
        job_slot_r[t] <= '0;
        job_gen_r[t]  <= '0;
      end else if (prep_grant_valid[t]) begin
        job_r[t]      <= 1'b1;
        job_slot_r[t] <= prep_grant.slot;
        job_gen_r[t]  <= prep_grant.generation;
      end else if (i_prep_end[t] || zeroize_now[job_slot_r[t]]) begin
        job_r[t] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request trackers
  // ---------------------------------------------------------------------------
  logic     [NUM_THREADS-1:0]              accept;
  logic     [NUM_THREADS-1:0]              hold_r;
  logic     [NUM_THREADS-1:0]              write_r;
  logic     [NUM_THREADS-1:0]              put;
  logic     [NUM_THREADS-1:0]              allowed_r;
  logic     [NUM_THREADS-1:0]              closed_r;
  slot_id_t [NUM_THREADS-1:0]              slot_r;
  logic     [NUM_THREADS-1:0][SLOT_AW-1:0] next_r;
  logic     [NUM_THREADS-1:0][ LEFT_W-1:0] left_r;
  logic     [NUM_THREADS-1:0][  GAP_W-1:0] gap_r;
  word_t    [NUM_THREADS-1:0]              expect_word;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      accept[t]      = i_key_req_valid[t] && key_req_ready[t];
      put[t]         = i_kput_valid[t] && kput_ready[t];
      expect_word[t] = WORD_W'({slot_r[t], next_r[t]});
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!i_rst_n) begin
        hold_r[t]    <= 1'b0;
        write_r[t]   <= 1'b0;
        allowed_r[t] <= 1'b0;
        closed_r[t]  <= 1'b0;
        slot_r[t]    <= '0;
        next_r[t]    <= '0;
        left_r[t]    <= '0;
        gap_r[t]     <= '0;
      end else begin
        if (key_word_valid[t] || put[t]) begin
          next_r[t] <= next_r[t] + SLOT_AW'(1);
          left_r[t] <= left_r[t] - LEFT_W'(1);
        end
        if (key_word_valid[t] || !hold_r[t] || write_r[t]) begin
          gap_r[t] <= '0;
        end else if (gap_r[t] != '1) begin
          gap_r[t] <= gap_r[t] + GAP_W'(1);
        end
        if (key_done[t]) begin
          hold_r[t] <= 1'b0;
        end
        if (accept[t]) begin
          hold_r[t] <= 1'b1;
          write_r[t] <= i_key_req[t].write;
          allowed_r[t] <= ref_allowed(
              slot_state[i_key_req[t].slot],
              i_slot_meta[i_key_req[t].slot],
              slot_gen[i_key_req[t].slot],
              own_job[t],
              job_gen_r[t],
              i_key_req[t]
          );
          closed_r[t] <= closed_now[i_key_req[t].slot];
          slot_r[t] <= i_key_req[t].slot;
          // A write burst counts from the constants area, as the key store's address does.
          next_r[t] <= i_key_req[t].write ? (SLOT_AW'(192) + i_key_req[t].offset) :
                                             i_key_req[t].offset;
          left_r[t] <= i_key_req[t].words;
          gap_r[t] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Relations to the key store's burst registers
  // ---------------------------------------------------------------------------
  // Proved with the rest. Without them the solver needs over 100 frames to
  // find these relations itself and comes close to the time limit.
  logic [NUM_THREADS-1:0] dut_tracked;
  logic [NUM_THREADS-1:0] dut_echo;
  logic [NUM_THREADS-1:0] dut_held;
  logic [NUM_THREADS-1:0] dut_kind;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      dut_tracked[t] = !(hold_r[t] && allowed_r[t] && !write_r[t] &&
                         (u_dut.act_r[t] || u_dut.word_r[t])) ||
          ((u_dut.rd_slot_r[t] == slot_r[t]) &&
           (u_dut.rd_addr_r[t] == next_r[t] + SLOT_AW'(u_dut.word_r[t])) &&
           (u_dut.rd_left_r[t] == left_r[t] - LEFT_W'(u_dut.word_r[t])));
      dut_echo[t] = !u_dut.word_r[t] ||
          (u_dut.ram_rdata[WORD_W-1:0] ==
           WORD_W'({u_dut.rd_slot_r[t], u_dut.rd_addr_r[t] - SLOT_AW'(1)}));
      dut_held[t] = !u_dut.act_r[t] || hold_r[t];
      dut_kind[t] = !u_dut.act_r[t] || (u_dut.wr_r[t] == write_r[t]);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_r) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        // Words only for an open, owned request, in order, from its own slot
        assert (!key_word_valid[t] || (hold_r[t] && allowed_r[t] && !closed_r[t]));
        assert (!key_word_valid[t] || (left_r[t] != '0));
        assert (!key_word_valid[t] || (key_word[t] == expect_word[t]));
        assert (key_word_valid[t] || (key_word[t] == '0));

        // Constants words taken only for the slot's own preparation job
        assert (!kput_ready[t] || (hold_r[t] && write_r[t] && allowed_r[t] && (left_r[t] != '0)));

        // A good answer only after every requested word
        assert (!(key_done[t] && key_ok[t]) || (allowed_r[t] && !closed_r[t] && (left_r[t] == '0)));
        assert (!key_done[t] || hold_r[t]);

        // Key store bursts agree with the tracker
        assert (dut_tracked[t]);
        assert (dut_echo[t]);
        assert (dut_held[t]);
        assert (dut_kind[t]);

        // One request at a time, and every burst runs to its end
        assert (!(hold_r[t] && !key_done[t]) || !key_req_ready[t]);
        assert (!hold_r[t] || (gap_r[t] <= GAP_W'(GAP_MAX)));
      end
    end
  end
`endif

endmodule
