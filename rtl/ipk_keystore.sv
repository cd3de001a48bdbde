// =============================================================================
// ipk_keystore.sv : key slots with checked thread read ports
// =============================================================================

module ipk_keystore
  import ipk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // -------------------------------------------------------------------------
    // Root-of-trust port
    // -------------------------------------------------------------------------
    input  logic                                   i_ks_cmd_valid,
    input  slot_id_t                               i_ks_cmd_slot,
    input  key_cmd_e                               i_ks_cmd,
    input  logic                                   i_ks_wr_valid,
    output logic                                   o_ks_wr_ready,
    input  slot_id_t                               i_ks_wr_slot,
    input  logic        [  SLOT_AW-1:0]            i_ks_wr_addr,
    input  word_t                                  i_ks_wr_data,
    input  slot_meta_t  [NUM_SLOTS-1:0]            i_slot_meta,
    output slot_state_e [NUM_SLOTS-1:0]            o_slot_state,
    output logic        [NUM_SLOTS-1:0][GEN_W-1:0] o_slot_gen,
    output logic                                   o_sweep_busy,
    output logic        [NUM_SLOTS-1:0]            o_slot_zeroized,

    // -------------------------------------------------------------------------
    // Slot preparation jobs
    // -------------------------------------------------------------------------
    input  logic        [NUM_THREADS-1:0] i_job_free,
    input  logic        [NUM_THREADS-1:0] i_host_grant,
    output logic                          o_prep_pending,
    output logic        [NUM_THREADS-1:0] o_prep_grant_valid,
    output prep_grant_t                   o_prep_grant,
    output logic        [NUM_THREADS-1:0] o_prep_abort,
    input  logic        [NUM_THREADS-1:0] i_prep_end,
    input  logic        [NUM_THREADS-1:0] i_prep_ok,

    // -------------------------------------------------------------------------
    // Thread read ports
    // -------------------------------------------------------------------------
    input  logic      [NUM_THREADS-1:0] i_key_req_valid,
    output logic      [NUM_THREADS-1:0] o_key_req_ready,
    input  key_req_t  [NUM_THREADS-1:0] i_key_req,
    output logic      [NUM_THREADS-1:0] o_key_word_valid,
    output word_t     [NUM_THREADS-1:0] o_key_word,
    output logic      [NUM_THREADS-1:0] o_key_done,
    output logic      [NUM_THREADS-1:0] o_key_ok,
    output logic      [NUM_THREADS-1:0] o_key_fault,
    output key_info_t [NUM_THREADS-1:0] o_key_info,
    input  logic      [NUM_THREADS-1:0] i_kput_valid,
    output logic      [NUM_THREADS-1:0] o_kput_ready,
    input  word_t     [NUM_THREADS-1:0] i_kput_word
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned RAM_WORDS = NUM_SLOTS * SLOT_WORDS;
  localparam int unsigned RAM_AW = SLOT_W + SLOT_AW;
  localparam int unsigned RAM_W = WORD_W + 1;
  localparam int unsigned LEFT_W = SLOT_AW + 1;
  localparam logic [1:0] PREP_AREA = 2'b11;
  localparam int unsigned PREP_WORDS = 64;
  localparam logic [SLOT_AW-1:0] PREP_BASE = SLOT_AW'(192);

  // ---------------------------------------------------------------------------
  // Access check
  // ---------------------------------------------------------------------------
  // The only gate between a thread and key words. A host job reads a READY
  // slot whose owner tag matches the tag latched at fetch, whose policy allows
  // the job type, whose key type suits it and whose key size is L, under the
  // generation its probe found. A slot's own preparation job reads the slot
  // and writes its constants area in PREPARING, under the generation it was
  // started with.
  // The slot number and the auxiliary bits play no part in the rule.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic key_access_ok(slot_state_e state, slot_meta_t meta,
                                         logic [GEN_W-1:0] generation, logic own_job,
                                         key_req_t req);
    // verilator lint_on UNUSEDSIGNAL
    logic        policy_ok;
    logic        type_ok;
    logic        size_ok;
    logic        range_ok;
    logic [12:0] key_bytes;
    logic        prep;

    case (req.opcode)
      OP_DH:         policy_ok = meta.policy[POL_DH];
      OP_RSA_CRT:    policy_ok = meta.policy[POL_RSA_CRT];
      OP_ECDSA_SIGN: policy_ok = meta.policy[POL_ECDSA_SIGN];
      OP_ECDH:       policy_ok = meta.policy[POL_ECDH];
      OP_X25519:     policy_ok = meta.policy[POL_X25519];
      default:       policy_ok = 1'b0;
    endcase

    case (req.opcode)
      OP_RSA_CRT:             type_ok = (meta.slot_type == SLOT_RSA_CRT);
      OP_ECDSA_SIGN, OP_ECDH: type_ok = (meta.slot_type == SLOT_ECC);
      default:                type_ok = 1'b0;
    endcase

    key_bytes = 13'(slot_key_bytes(meta.mod_bits));
    size_ok   = (13'(req.n_bytes) == key_bytes);

    if (req.write) begin
      range_ok = (req.words != '0) && ({1'b0, req.offset} + req.words <= LEFT_W'(PREP_WORDS));
    end else begin
      range_ok = (req.words != '0) && ({1'b0, req.offset} + req.words <= LEFT_W'(SLOT_WORDS));
    end

    prep = req.prep;
    if (prep) begin
      return range_ok && (req.opcode == OP_SLOT_PREP) && (state == SS_PREPARING) && own_job &&
             (req.generation == generation);
    end
    return range_ok && !req.write && policy_ok && type_ok && size_ok && (state == SS_READY) &&
           (meta.owner_tag == req.owner_tag) && (req.probe || (req.generation == generation));
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  slot_state_e [  NUM_SLOTS-1:0]              state_r;
  slot_state_e [  NUM_SLOTS-1:0]              state_nxt;
  logic        [  NUM_SLOTS-1:0][  GEN_W-1:0] gen_r;
  logic        [  NUM_SLOTS-1:0][  GEN_W-1:0] gen_nxt;
  logic                                       phase_r;

  // Preparation jobs, per slot and per thread
  logic        [  NUM_SLOTS-1:0]              pend_r;
  logic        [  NUM_SLOTS-1:0]              pend_nxt;
  logic        [  NUM_SLOTS-1:0]              run_r;
  logic        [  NUM_SLOTS-1:0]              run_nxt;
  thread_id_t  [  NUM_SLOTS-1:0]              run_thread_r;
  thread_id_t  [  NUM_SLOTS-1:0]              run_thread_nxt;
  slot_id_t    [NUM_THREADS-1:0]              job_slot_r;
  slot_id_t    [NUM_THREADS-1:0]              job_slot_nxt;
  logic        [NUM_THREADS-1:0][  GEN_W-1:0] job_gen_r;
  logic        [NUM_THREADS-1:0][  GEN_W-1:0] job_gen_nxt;
  logic        [NUM_THREADS-1:0]              abort_r;
  logic        [NUM_THREADS-1:0]              abort_nxt;

  // Reset sweep of the whole RAM
  logic                                       rsweep_r;
  logic                                       rsweep_nxt;
  logic        [     RAM_AW-1:0]              rsweep_addr_r;
  logic        [     RAM_AW-1:0]              rsweep_addr_nxt;

  // Sweep of one zeroized slot
  logic                                       zsweep_r;
  logic                                       zsweep_nxt;
  slot_id_t                                   zsweep_slot_r;
  slot_id_t                                   zsweep_slot_nxt;
  logic        [    SLOT_AW-1:0]              zsweep_addr_r;
  logic        [    SLOT_AW-1:0]              zsweep_addr_nxt;

  // Read bursts
  logic        [NUM_THREADS-1:0]              busy_r;
  logic        [NUM_THREADS-1:0]              busy_nxt;
  logic        [NUM_THREADS-1:0]              act_r;
  logic        [NUM_THREADS-1:0]              act_nxt;
  slot_id_t    [NUM_THREADS-1:0]              rd_slot_r;
  slot_id_t    [NUM_THREADS-1:0]              rd_slot_nxt;
  logic        [NUM_THREADS-1:0][SLOT_AW-1:0] rd_addr_r;
  logic        [NUM_THREADS-1:0][SLOT_AW-1:0] rd_addr_nxt;
  logic        [NUM_THREADS-1:0][ LEFT_W-1:0] rd_left_r;
  logic        [NUM_THREADS-1:0][ LEFT_W-1:0] rd_left_nxt;
  logic        [NUM_THREADS-1:0]              word_r;
  logic        [NUM_THREADS-1:0]              word_nxt;
  logic        [NUM_THREADS-1:0]              last_r;
  logic        [NUM_THREADS-1:0]              last_nxt;
  logic        [NUM_THREADS-1:0]              refuse_r;
  logic        [NUM_THREADS-1:0]              refuse_nxt;
  logic        [NUM_THREADS-1:0]              wr_r;
  logic        [NUM_THREADS-1:0]              wr_nxt;
  logic        [NUM_THREADS-1:0][  GEN_W-1:0] wr_gen_r;
  logic        [NUM_THREADS-1:0][  GEN_W-1:0] wr_gen_nxt;
  logic        [NUM_THREADS-1:0]              wr_end_r;
  logic        [NUM_THREADS-1:0]              wr_end_nxt;
  logic        [NUM_THREADS-1:0]              wr_lost_r;
  logic        [NUM_THREADS-1:0]              wr_lost_nxt;
  logic        [NUM_THREADS-1:0]              fault_r;
  logic        [NUM_THREADS-1:0]              fault_nxt;
  logic        [NUM_THREADS-1:0]              done_r;
  logic        [NUM_THREADS-1:0]              done_nxt;
  logic        [NUM_THREADS-1:0]              ok_r;
  logic        [NUM_THREADS-1:0]              ok_nxt;
  logic        [NUM_THREADS-1:0]              fault_out_r;
  logic        [NUM_THREADS-1:0]              fault_out_nxt;
  key_info_t   [NUM_THREADS-1:0]              info_r;
  key_info_t   [NUM_THREADS-1:0]              info_nxt;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic        [NUM_THREADS-1:0]              accept;
  logic        [NUM_THREADS-1:0]              grant;
  logic        [NUM_THREADS-1:0]              prep_own;
  slot_state_e [NUM_THREADS-1:0]              req_state;
  logic                                       zeroize_cmd;
  logic        [  NUM_SLOTS-1:0]              zeroize_hit;

  assign zeroize_cmd = i_ks_cmd_valid && (i_ks_cmd == KCMD_ZEROIZE) && !rsweep_r;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      zeroize_hit[s] = zeroize_cmd && (i_ks_cmd_slot == SLOT_W'(s));
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_key_req_ready[t] = i_rst_n && !rsweep_r && !busy_r[t];
      accept[t] = i_key_req_valid[t] && o_key_req_ready[t];
      prep_own[t]        = run_r[i_key_req[t].slot] && (run_thread_r[i_key_req[t].slot] == 1'(t)) &&
                           (job_slot_r[t] == i_key_req[t].slot);

      // ZEROIZE in the same cycle closes the port to this request too.
      req_state[t] = state_r[i_key_req[t].slot];
      if (zeroize_hit[i_key_req[t].slot]) begin
        req_state[t] = SS_ZEROIZING;
      end
      grant[t] = accept[t] && key_access_ok(
        req_state[t],
        i_slot_meta[i_key_req[t].slot],
        gen_r[i_key_req[t].slot],
        prep_own[t],
        i_key_req[t]
      );
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // Each thread uses the RAM only in its own phase, so a burst never waits and
  // the other thread cannot change its length. Sweeps and loads use the rest.
  logic                       rd_now;
  logic                       put_now;
  logic                       port_taken;
  logic                       rd_thread;
  logic                       wr_take;
  logic                       wr_keep;
  logic                       zsweep_now;
  logic                       ram_en;
  logic                       ram_we;
  logic     [     RAM_AW-1:0] ram_addr;
  logic     [      RAM_W-1:0] ram_wdata;
  logic     [      RAM_W-1:0] ram_rdata;
  logic     [  NUM_SLOTS-1:0] slot_read;
  logic                       zsweep_pick;
  slot_id_t                   zsweep_pick_slot;
  logic     [NUM_THREADS-1:0] put_live;

  // A constants word lands only while its job still owns the slot. A word
  // refused here is dropped and the burst ends without ok.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      put_live[t] = (state_r[rd_slot_r[t]] == SS_PREPARING) &&
                    (gen_r[rd_slot_r[t]] == wr_gen_r[t]) && run_r[rd_slot_r[t]] &&
                    (run_thread_r[rd_slot_r[t]] == 1'(t)) && !zeroize_hit[rd_slot_r[t]];
    end
  end

  assign rd_thread = phase_r;
  assign rd_now = act_r[rd_thread] && !wr_r[rd_thread];
  assign put_now = act_r[rd_thread] && wr_r[rd_thread] && i_kput_valid[rd_thread];
  assign port_taken = act_r[rd_thread];
  assign o_ks_wr_ready = i_rst_n && !rsweep_r && !port_taken;
  assign wr_take = i_ks_wr_valid && o_ks_wr_ready;
  assign wr_keep       = wr_take && (state_r[i_ks_wr_slot] == SS_LOADING) &&
                         (i_ks_wr_addr[SLOT_AW-1:SLOT_AW-2] != PREP_AREA);
  assign zsweep_now = zsweep_r && !port_taken && !rsweep_r && !wr_take;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_kput_ready[t] = i_rst_n && act_r[t] && wr_r[t] && (rd_thread == 1'(t));
    end
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {rd_slot_r[rd_thread], rd_addr_r[rd_thread]};
    ram_wdata = '0;
    if (rd_now) begin
      ram_en = 1'b1;
    end else if (put_now) begin
      ram_en    = put_live[rd_thread];
      ram_we    = put_live[rd_thread];
      ram_wdata = {^i_kput_word[rd_thread], i_kput_word[rd_thread]};
    end else if (rsweep_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = rsweep_addr_r;
    end else if (wr_keep) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = {i_ks_wr_slot, i_ks_wr_addr};
      ram_wdata = {^i_ks_wr_data, i_ks_wr_data};
    end else if (zsweep_now) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = {zsweep_slot_r, zsweep_addr_r};
    end
  end

  ipk_ram_sp #(
      .DEPTH(RAM_WORDS),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Slot sweep choice
  // ---------------------------------------------------------------------------
  // A zeroized slot is swept only after every burst reading it has been
  // issued, so a read under way still sees the old key words.
  always_comb begin
    slot_read = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (act_r[t]) begin
        slot_read[rd_slot_r[t]] = 1'b1;
      end
    end
  end

  always_comb begin
    zsweep_pick      = 1'b0;
    zsweep_pick_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if ((state_r[s] == SS_ZEROIZING) && !slot_read[s]) begin
        zsweep_pick      = 1'b1;
        zsweep_pick_slot = SLOT_W'(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Preparation dispatch
  // ---------------------------------------------------------------------------
  // The lowest pending slot is offered to the thread whose phase it is, so both
  // threads free in one cycle never take the same job. A host grant to that
  // thread in the same cycle wins, and the queue manager makes no new decision
  // while a preparation is pending.
  logic                       pend_any;
  slot_id_t                   pend_slot;
  logic     [NUM_THREADS-1:0] dispatch;

  always_comb begin
    pend_any  = 1'b0;
    pend_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (pend_r[s]) begin
        pend_any  = 1'b1;
        pend_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      dispatch[t] = i_rst_n && !rsweep_r && pend_any && (rd_thread == 1'(t)) && i_job_free[t] &&
                    !i_host_grant[t];
    end
  end

  always_comb begin
    o_prep_grant            = '0;
    o_prep_grant.slot       = pend_slot;
    o_prep_grant.generation = gen_r[pend_slot];
    o_prep_grant.slot_type  = i_slot_meta[pend_slot].slot_type;
    o_prep_grant.mod_bits   = i_slot_meta[pend_slot].mod_bits;
    o_prep_grant.aux_bits   = i_slot_meta[pend_slot].aux_bits;
  end

  assign o_prep_grant_valid = dispatch;
  assign o_prep_pending     = pend_any;
  assign o_prep_abort       = abort_r;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] parity_bad;
  logic [  NUM_SLOTS-1:0] prep_done_ok;
  logic [  NUM_SLOTS-1:0] prep_failed;
  logic [  NUM_SLOTS-1:0] zeroized_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      parity_bad[t] = word_r[t] && (^ram_rdata);
    end
  end

  // Only the end of a slot's own preparation job, with status OK and under the
  // generation it started with, makes the slot READY. Any other end of that job
  // zeroizes the slot, so a key that could not be prepared is never used.
  always_comb begin
    prep_done_ok = '0;
    prep_failed  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_prep_end[t] && run_r[job_slot_r[t]] && (run_thread_r[job_slot_r[t]] == 1'(t)) &&
          !zeroize_hit[job_slot_r[t]]) begin
        if (i_prep_ok[t] && (state_r[job_slot_r[t]] == SS_PREPARING) &&
            (gen_r[job_slot_r[t]] == job_gen_r[t])) begin
          prep_done_ok[job_slot_r[t]] = 1'b1;
        end else begin
          prep_failed[job_slot_r[t]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    state_nxt       = state_r;
    gen_nxt         = gen_r;
    pend_nxt        = pend_r;
    run_nxt         = run_r;
    run_thread_nxt  = run_thread_r;
    job_slot_nxt    = job_slot_r;
    job_gen_nxt     = job_gen_r;
    abort_nxt       = '0;
    rsweep_nxt      = rsweep_r;
    rsweep_addr_nxt = rsweep_addr_r;
    zsweep_nxt      = zsweep_r;
    zsweep_slot_nxt = zsweep_slot_r;
    zsweep_addr_nxt = zsweep_addr_r;
    busy_nxt        = busy_r;
    act_nxt         = act_r;
    rd_slot_nxt     = rd_slot_r;
    rd_addr_nxt     = rd_addr_r;
    rd_left_nxt     = rd_left_r;
    word_nxt        = '0;
    last_nxt        = '0;
    refuse_nxt      = '0;
    wr_nxt          = wr_r;
    wr_gen_nxt      = wr_gen_r;
    wr_end_nxt      = '0;
    wr_lost_nxt     = wr_lost_r;
    fault_nxt       = fault_r;
    done_nxt        = '0;
    ok_nxt          = ok_r;
    fault_out_nxt   = fault_out_r;
    info_nxt        = info_r;

    // Reset sweep
    if (rsweep_r) begin
      rsweep_addr_nxt = rsweep_addr_r + RAM_AW'(1);
      if (rsweep_addr_r == RAM_AW'(RAM_WORDS - 1)) begin
        rsweep_nxt = 1'b0;
      end
    end

    // Preparation start and end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (dispatch[t]) begin
        pend_nxt[pend_slot]       = 1'b0;
        run_nxt[pend_slot]        = 1'b1;
        run_thread_nxt[pend_slot] = 1'(t);
        job_slot_nxt[t]           = pend_slot;
        job_gen_nxt[t]            = gen_r[pend_slot];
      end
    end

    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (prep_done_ok[s]) begin
        run_nxt[s]   = 1'b0;
        state_nxt[s] = SS_READY;
      end
      if (prep_failed[s]) begin
        run_nxt[s]   = 1'b0;
        state_nxt[s] = SS_ZEROIZING;
        gen_nxt[s]   = gen_r[s] + GEN_W'(1);
      end
    end

    // Root-of-trust commands
    if (i_ks_cmd_valid && !rsweep_r) begin
      case (i_ks_cmd)
        KCMD_LOAD: begin
          if (state_r[i_ks_cmd_slot] == SS_EMPTY) begin
            state_nxt[i_ks_cmd_slot] = SS_LOADING;
          end
        end
        KCMD_LOCK: begin
          if (state_r[i_ks_cmd_slot] == SS_LOADING) begin
            state_nxt[i_ks_cmd_slot] = SS_PREPARING;
            pend_nxt[i_ks_cmd_slot]  = 1'b1;
          end
        end
        KCMD_ZEROIZE: begin
          state_nxt[i_ks_cmd_slot] = SS_ZEROIZING;
          gen_nxt[i_ks_cmd_slot]   = gen_r[i_ks_cmd_slot] + GEN_W'(1);
          pend_nxt[i_ks_cmd_slot]  = 1'b0;
          run_nxt[i_ks_cmd_slot]   = 1'b0;
          if (run_r[i_ks_cmd_slot]) begin
            abort_nxt[run_thread_r[i_ks_cmd_slot]] = 1'b1;
          end
          // The command does not gate the offer, to keep it off the grant path.
          // A preparation handed out in the same cycle is aborted instead.
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (dispatch[t] && (pend_slot == i_ks_cmd_slot)) begin
              abort_nxt[t] = 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end

    // Slot sweep
    if (!zsweep_r && zsweep_pick) begin
      zsweep_nxt      = 1'b1;
      zsweep_slot_nxt = zsweep_pick_slot;
      zsweep_addr_nxt = '0;
    end
    if (zsweep_now) begin
      zsweep_addr_nxt = zsweep_addr_r + SLOT_AW'(1);
      if (zsweep_addr_r == SLOT_AW'(SLOT_WORDS - 1)) begin
        zsweep_nxt = 1'b0;
        if (!zeroize_hit[zsweep_slot_r]) begin
          state_nxt[zsweep_slot_r] = SS_EMPTY;
        end
      end
    end

    // Read and write bursts
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (accept[t]) begin
        busy_nxt[t]    = 1'b1;
        fault_nxt[t]   = 1'b0;
        wr_lost_nxt[t] = 1'b0;
        info_nxt[t]    = '0;
        refuse_nxt[t]  = !grant[t];
        if (grant[t]) begin
          act_nxt[t] = 1'b1;
          wr_nxt[t] = i_key_req[t].write;
          wr_gen_nxt[t] = i_key_req[t].generation;
          rd_slot_nxt[t] = i_key_req[t].slot;
          rd_addr_nxt[t]         = i_key_req[t].write ? (PREP_BASE + i_key_req[t].offset) :
                                                        i_key_req[t].offset;
          rd_left_nxt[t] = i_key_req[t].words;
          info_nxt[t].slot_type = i_slot_meta[i_key_req[t].slot].slot_type;
          info_nxt[t].mod_bits = i_slot_meta[i_key_req[t].slot].mod_bits;
          info_nxt[t].aux_bits = i_slot_meta[i_key_req[t].slot].aux_bits;
          info_nxt[t].generation = gen_r[i_key_req[t].slot];
        end
      end

      if ((rd_now || put_now) && (rd_thread == 1'(t))) begin
        rd_addr_nxt[t] = rd_addr_r[t] + SLOT_AW'(1);
        rd_left_nxt[t] = rd_left_r[t] - LEFT_W'(1);
        word_nxt[t]    = rd_now;
        if (put_now && !put_live[t]) begin
          wr_lost_nxt[t] = 1'b1;
        end
        if (rd_left_r[t] == LEFT_W'(1)) begin
          act_nxt[t]    = 1'b0;
          last_nxt[t]   = rd_now;
          wr_end_nxt[t] = put_now;
        end
      end

      if (parity_bad[t]) begin
        fault_nxt[t] = 1'b1;
      end

      if ((word_r[t] && last_r[t]) || refuse_r[t] || wr_end_r[t]) begin
        busy_nxt[t]      = 1'b0;
        done_nxt[t]      = 1'b1;
        ok_nxt[t]        = !refuse_r[t] && !fault_r[t] && !parity_bad[t] && !wr_lost_r[t];
        fault_out_nxt[t] = !refuse_r[t] && (fault_r[t] || parity_bad[t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= {NUM_SLOTS{SS_EMPTY}};
      gen_r         <= '0;
      pend_r        <= '0;
      run_r         <= '0;
      run_thread_r  <= '0;
      job_slot_r    <= '0;
      job_gen_r     <= '0;
      abort_r       <= '0;
      phase_r       <= 1'b0;
      rsweep_r      <= 1'b1;
      rsweep_addr_r <= '0;
      zsweep_r      <= 1'b0;
      zsweep_slot_r <= '0;
      zsweep_addr_r <= '0;
      busy_r        <= '0;
      act_r         <= '0;
      rd_slot_r     <= '0;
      rd_addr_r     <= '0;
      rd_left_r     <= '0;
      word_r        <= '0;
      last_r        <= '0;
      refuse_r      <= '0;
      wr_r          <= '0;
      wr_gen_r      <= '0;
      wr_end_r      <= '0;
      wr_lost_r     <= '0;
      fault_r       <= '0;
      done_r        <= '0;
      ok_r          <= '0;
      fault_out_r   <= '0;
      info_r        <= '0;
      zeroized_r    <= '0;
    end else begin
      state_r       <= state_nxt;
      gen_r         <= gen_nxt;
      pend_r        <= pend_nxt;
      run_r         <= run_nxt;
      run_thread_r  <= run_thread_nxt;
      job_slot_r    <= job_slot_nxt;
      job_gen_r     <= job_gen_nxt;
      abort_r       <= abort_nxt;
      phase_r       <= !phase_r;
      rsweep_r      <= rsweep_nxt;
      rsweep_addr_r <= rsweep_addr_nxt;
      zsweep_r      <= zsweep_nxt;
      zsweep_slot_r <= zsweep_slot_nxt;
      zsweep_addr_r <= zsweep_addr_nxt;
      busy_r        <= busy_nxt;
      act_r         <= act_nxt;
      rd_slot_r     <= rd_slot_nxt;
      rd_addr_r     <= rd_addr_nxt;
      rd_left_r     <= rd_left_nxt;
      word_r        <= word_nxt;
      last_r        <= last_nxt;
      refuse_r      <= refuse_nxt;
      wr_r          <= wr_nxt;
      wr_gen_r      <= wr_gen_nxt;
      wr_end_r      <= wr_end_nxt;
      wr_lost_r     <= wr_lost_nxt;
      fault_r       <= fault_nxt;
      done_r        <= done_nxt;
      ok_r          <= ok_nxt;
      fault_out_r   <= fault_out_nxt;
      info_r        <= info_nxt;
      zeroized_r    <= prep_failed;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // Key words appear only on the port of the thread that read them.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_key_word_valid[t] = word_r[t];
      o_key_word[t]       = word_r[t] ? ram_rdata[WORD_W-1:0] : '0;
    end
  end

  assign o_key_done      = done_r;
  assign o_key_ok        = ok_r & done_r;
  assign o_key_fault     = fault_out_r & done_r;
  assign o_key_info      = info_r;
  assign o_slot_state    = state_r;
  assign o_slot_gen      = gen_r;
  assign o_sweep_busy    = rsweep_r;

  // A failed preparation zeroizes the slot without a command, so the
  // root-of-trust port is told to clear the slot's metadata.
  assign o_slot_zeroized = zeroized_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_grant_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant[t] |->
        ((req_state[t] == SS_READY) && !i_key_req[t].write &&
         (i_slot_meta[i_key_req[t].slot].owner_tag == i_key_req[t].owner_tag)) ||
        (i_key_req[t].prep && (i_key_req[t].opcode == OP_SLOT_PREP) &&
         (req_state[t] == SS_PREPARING) && run_r[i_key_req[t].slot] &&
         (run_thread_r[i_key_req[t].slot] == 1'(t)) &&
         (i_key_req[t].generation == gen_r[i_key_req[t].slot])));

    a_put_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we && put_now && (rd_thread == 1'(t)) |->
        (state_r[rd_slot_r[t]] == SS_PREPARING) && run_r[rd_slot_r[t]] &&
        (run_thread_r[rd_slot_r[t]] == 1'(t)) && (gen_r[rd_slot_r[t]] == wr_gen_r[t]) &&
        (rd_addr_r[t][SLOT_AW-1:SLOT_AW-2] == PREP_AREA));

    a_word_in_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_word_valid[t] |-> busy_r[t]);

    a_word_in_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_key_word_valid[t] |-> (phase_r != 1'(t)));

    a_quiet_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_key_word_valid[t] |-> (o_key_word[t] == '0));

    a_done_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_done[t] |=> !o_key_done[t]);

    a_no_sweep_under_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zsweep_now |-> !(act_r[t] && (rd_slot_r[t] == zsweep_slot_r)));

    a_no_read_after_zeroize :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept[t] && (req_state[t] == SS_ZEROIZING) |-> !grant[t]);

    a_dispatch_not_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch[t] |-> !i_host_grant[t]);
  end

  a_one_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dispatch));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(|o_key_req_ready) && !o_ks_wr_ready &&
                                               !(|o_prep_grant_valid) && !(|o_kput_ready));

  a_write_owned_area :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we && !rsweep_r && !zsweep_now |->
      (!put_now && (state_r[ram_addr[RAM_AW-1:SLOT_AW]] == SS_LOADING) &&
       (ram_addr[SLOT_AW-1:SLOT_AW-2] != PREP_AREA)) ||
      (put_now && (state_r[ram_addr[RAM_AW-1:SLOT_AW]] == SS_PREPARING) &&
       (ram_addr[SLOT_AW-1:SLOT_AW-2] == PREP_AREA)));

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_assert
    a_ready_by_prep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_nxt[s] == SS_READY) && (state_r[s] != SS_READY) |-> prep_done_ok[s]);

    a_run_in_preparing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r[s] || pend_r[s] |-> (state_r[s] == SS_PREPARING));
  end
`endif

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Formal properties
  // ---------------------------------------------------------------------------
  // Each is one clocked expression, as the formal flow takes them. The rules
  // are restated here rather than calling key_access_ok.
  logic [NUM_THREADS-1:0] f_owned_r;
  logic [  NUM_SLOTS-1:0] f_ready_r;
  logic [  NUM_SLOTS-1:0] f_ready_cause_r;

  // The proof starts in reset. This initial value exists only for the solver,
  // which has no other way to mark the first cycle.
  // verilator lint_off PROCASSINIT
  logic                   f_started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    f_started_r <= 1'b1;
  end

  f_reset_first :
  assume property (@(posedge i_clk) f_started_r || !i_rst_n);

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!i_rst_n) begin
        f_owned_r[t] <= 1'b0;
      end else if (accept[t]) begin
        f_owned_r[t] <= ((req_state[t] == SS_READY) && !i_key_req[t].write &&
                         (i_slot_meta[i_key_req[t].slot].owner_tag == i_key_req[t].owner_tag)) ||
                        (i_key_req[t].prep && (i_key_req[t].opcode == OP_SLOT_PREP) &&
                         (req_state[t] == SS_PREPARING) && run_r[i_key_req[t].slot] &&
                         (run_thread_r[i_key_req[t].slot] == 1'(t)) &&
                         (i_key_req[t].generation == gen_r[i_key_req[t].slot]));
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      f_ready_r[s]       <= i_rst_n && (state_r[s] == SS_READY);
      f_ready_cause_r[s] <= i_rst_n && prep_done_ok[s];
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_formal
    f_word_owned :
    assert property (@(posedge i_clk) !i_rst_n || !o_key_word_valid[t] || f_owned_r[t]);

    f_burst_owned :
    assert property (@(posedge i_clk) !i_rst_n || !act_r[t] || (busy_r[t] && f_owned_r[t]));

    f_word_in_burst :
    assert property (@(posedge i_clk) !i_rst_n || !word_r[t] || (busy_r[t] && f_owned_r[t]));

    f_refusal_open :
    assert property (@(posedge i_clk) !i_rst_n || !refuse_r[t] || (busy_r[t] && !act_r[t]));

    f_quiet_word :
    assert property (@(posedge i_clk) o_key_word_valid[t] || (o_key_word[t] == '0));

    f_grant_owned :
    assert property (@(posedge i_clk)
      !grant[t] ||
      ((req_state[t] == SS_READY) && !i_key_req[t].write &&
       (i_slot_meta[i_key_req[t].slot].owner_tag == i_key_req[t].owner_tag)) ||
      (i_key_req[t].prep && (i_key_req[t].opcode == OP_SLOT_PREP) &&
       (req_state[t] == SS_PREPARING) && run_r[i_key_req[t].slot] &&
       (run_thread_r[i_key_req[t].slot] == 1'(t)) &&
       (i_key_req[t].generation == gen_r[i_key_req[t].slot])));

    f_put_owned :
    assert property (@(posedge i_clk)
      !i_rst_n || !(ram_we && put_now && (rd_thread == 1'(t))) ||
      ((state_r[rd_slot_r[t]] == SS_PREPARING) && run_r[rd_slot_r[t]] &&
       (run_thread_r[rd_slot_r[t]] == 1'(t)) && (gen_r[rd_slot_r[t]] == wr_gen_r[t]) &&
       f_owned_r[t] && wr_r[t]));
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_formal_slot
    f_ready_by_prep :
    assert property (@(posedge i_clk)
      !f_started_r || !i_rst_n || (state_r[s] != SS_READY) || f_ready_r[s] || f_ready_cause_r[s]);
  end
`endif

endmodule
