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
    output logic        [NUM_SLOTS-1:0]            o_prep_req,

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
    output key_info_t [NUM_THREADS-1:0] o_key_info
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned RAM_WORDS = NUM_SLOTS * SLOT_WORDS;
  localparam int unsigned RAM_AW = SLOT_W + SLOT_AW;
  localparam int unsigned RAM_W = WORD_W + 1;
  localparam int unsigned LEFT_W = SLOT_AW + 1;
  localparam logic [1:0] PREP_AREA = 2'b11;

  // ---------------------------------------------------------------------------
  // Access check
  // ---------------------------------------------------------------------------
  // The only gate between a thread and key words. A job reads a READY slot
  // whose owner tag matches the tag latched at fetch and whose policy allows
  // the job type; a slot's own preparation job reads it in PREPARING.
  function automatic logic key_access_ok(slot_state_e state, owner_tag_t slot_owner,
                                         logic [POLICY_W-1:0] policy, owner_tag_t job_owner,
                                         job_op_e opcode, logic prep, logic [SLOT_AW-1:0] offset,
                                         logic [LEFT_W-1:0] words);
    logic policy_ok;
    logic range_ok;

    case (opcode)
      OP_DH:         policy_ok = policy[POL_DH];
      OP_RSA_CRT:    policy_ok = policy[POL_RSA_CRT];
      OP_ECDSA_SIGN: policy_ok = policy[POL_ECDSA_SIGN];
      OP_ECDH:       policy_ok = policy[POL_ECDH];
      OP_X25519:     policy_ok = policy[POL_X25519];
      default:       policy_ok = 1'b0;
    endcase

    range_ok = (words != '0) && ({1'b0, offset} + words <= LEFT_W'(SLOT_WORDS));

    if (prep) begin
      return range_ok && (opcode == OP_SLOT_PREP) && (state == SS_PREPARING);
    end
    return range_ok && policy_ok && (state == SS_READY) && (slot_owner == job_owner);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  slot_state_e [  NUM_SLOTS-1:0]              state_r;
  slot_state_e [  NUM_SLOTS-1:0]              state_nxt;
  logic        [  NUM_SLOTS-1:0][  GEN_W-1:0] gen_r;
  logic        [  NUM_SLOTS-1:0][  GEN_W-1:0] gen_nxt;
  logic        [  NUM_SLOTS-1:0]              prep_r;
  logic        [  NUM_SLOTS-1:0]              prep_nxt;
  logic                                       phase_r;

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
  slot_state_e [NUM_THREADS-1:0]              req_state;
  logic                                       zeroize_cmd;

  assign zeroize_cmd = i_ks_cmd_valid && (i_ks_cmd == KCMD_ZEROIZE) && !rsweep_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_key_req_ready[t] = i_rst_n && !rsweep_r && !busy_r[t];
      accept[t]          = i_key_req_valid[t] && o_key_req_ready[t];

      // ZEROIZE in the same cycle closes the port to this request too.
      req_state[t]       = state_r[i_key_req[t].slot];
      if (zeroize_cmd && (i_ks_cmd_slot == i_key_req[t].slot)) begin
        req_state[t] = SS_ZEROIZING;
      end
      grant[t] = accept[t] && key_access_ok(
        req_state[t],
        i_slot_meta[i_key_req[t].slot].owner_tag,
        i_slot_meta[i_key_req[t].slot].policy,
        i_key_req[t].owner_tag,
        i_key_req[t].opcode,
        i_key_req[t].prep,
        i_key_req[t].offset,
        i_key_req[t].words
      );
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // Each thread reads only in its own phase, so a burst never waits and the
  // other thread cannot change its length. Sweeps and loads use the rest.
  logic                     rd_now;
  logic                     rd_thread;
  logic                     wr_take;
  logic                     wr_keep;
  logic                     zsweep_now;
  logic                     ram_en;
  logic                     ram_we;
  logic     [   RAM_AW-1:0] ram_addr;
  logic     [    RAM_W-1:0] ram_wdata;
  logic     [    RAM_W-1:0] ram_rdata;
  logic     [NUM_SLOTS-1:0] slot_read;
  logic                     zsweep_pick;
  slot_id_t                 zsweep_pick_slot;

  assign rd_thread = phase_r;
  assign rd_now = act_r[rd_thread];
  assign o_ks_wr_ready = i_rst_n && !rsweep_r && !rd_now;
  assign wr_take = i_ks_wr_valid && o_ks_wr_ready;
  assign wr_keep       = wr_take && (state_r[i_ks_wr_slot] == SS_LOADING) &&
                         (i_ks_wr_addr[SLOT_AW-1:SLOT_AW-2] != PREP_AREA);
  assign zsweep_now = zsweep_r && !rd_now && !rsweep_r && !wr_take;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {rd_slot_r[rd_thread], rd_addr_r[rd_thread]};
    ram_wdata = '0;
    if (rd_now) begin
      ram_en = 1'b1;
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
  // Next state
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] parity_bad;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      parity_bad[t] = word_r[t] && (^ram_rdata);
    end
  end

  always_comb begin
    state_nxt       = state_r;
    gen_nxt         = gen_r;
    prep_nxt        = '0;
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

    // Preparation is not built yet, so a locked slot is ready one cycle later.
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (state_r[s] == SS_PREPARING) begin
        state_nxt[s] = SS_READY;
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
            prep_nxt[i_ks_cmd_slot]  = 1'b1;
          end
        end
        KCMD_ZEROIZE: begin
          state_nxt[i_ks_cmd_slot] = SS_ZEROIZING;
          gen_nxt[i_ks_cmd_slot]   = gen_r[i_ks_cmd_slot] + GEN_W'(1);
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
        if (!(zeroize_cmd && (i_ks_cmd_slot == zsweep_slot_r))) begin
          state_nxt[zsweep_slot_r] = SS_EMPTY;
        end
      end
    end

    // Read ports
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (accept[t]) begin
        busy_nxt[t]   = 1'b1;
        fault_nxt[t]  = 1'b0;
        info_nxt[t]   = '0;
        refuse_nxt[t] = !grant[t];
        if (grant[t]) begin
          act_nxt[t]             = 1'b1;
          rd_slot_nxt[t]         = i_key_req[t].slot;
          rd_addr_nxt[t]         = i_key_req[t].offset;
          rd_left_nxt[t]         = i_key_req[t].words;
          info_nxt[t].slot_type  = i_slot_meta[i_key_req[t].slot].slot_type;
          info_nxt[t].mod_bits   = i_slot_meta[i_key_req[t].slot].mod_bits;
          info_nxt[t].aux_bits   = i_slot_meta[i_key_req[t].slot].aux_bits;
          info_nxt[t].generation = gen_r[i_key_req[t].slot];
        end
      end

      if (rd_now && (rd_thread == 1'(t))) begin
        rd_addr_nxt[t] = rd_addr_r[t] + SLOT_AW'(1);
        rd_left_nxt[t] = rd_left_r[t] - LEFT_W'(1);
        word_nxt[t]    = 1'b1;
        if (rd_left_r[t] == LEFT_W'(1)) begin
          act_nxt[t]  = 1'b0;
          last_nxt[t] = 1'b1;
        end
      end

      if (parity_bad[t]) begin
        fault_nxt[t] = 1'b1;
      end

      if ((word_r[t] && last_r[t]) || refuse_r[t]) begin
        busy_nxt[t]      = 1'b0;
        done_nxt[t]      = 1'b1;
        ok_nxt[t]        = !refuse_r[t] && !fault_r[t] && !parity_bad[t];
        fault_out_nxt[t] = !refuse_r[t] && (fault_r[t] || parity_bad[t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= {NUM_SLOTS{SS_EMPTY}};
      gen_r         <= '0;
      prep_r        <= '0;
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
      fault_r       <= '0;
      done_r        <= '0;
      ok_r          <= '0;
      fault_out_r   <= '0;
      info_r        <= '0;
    end else begin
      state_r       <= state_nxt;
      gen_r         <= gen_nxt;
      prep_r        <= prep_nxt;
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
      fault_r       <= fault_nxt;
      done_r        <= done_nxt;
      ok_r          <= ok_nxt;
      fault_out_r   <= fault_out_nxt;
      info_r        <= info_nxt;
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

  assign o_key_done   = done_r;
  assign o_key_ok     = ok_r & done_r;
  assign o_key_fault  = fault_out_r & done_r;
  assign o_key_info   = info_r;
  assign o_slot_state = state_r;
  assign o_slot_gen   = gen_r;
  assign o_sweep_busy = rsweep_r;
  assign o_prep_req   = prep_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_grant_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant[t] |->
        ((req_state[t] == SS_READY) &&
         (i_slot_meta[i_key_req[t].slot].owner_tag == i_key_req[t].owner_tag)) ||
        (i_key_req[t].prep && (req_state[t] == SS_PREPARING)));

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
  end

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(|o_key_req_ready) && !o_ks_wr_ready);

  a_write_only_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we && !rsweep_r && !zsweep_now |-> (state_r[ram_addr[RAM_AW-1:SLOT_AW]] == SS_LOADING));
`endif

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Formal properties
  // ---------------------------------------------------------------------------
  // Each is one clocked expression, as the formal flow takes them. The owner
  // check is restated here rather than calling key_access_ok.
  logic [NUM_THREADS-1:0] f_owned_r;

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
        f_owned_r[t] <= ((req_state[t] == SS_READY) &&
                         (i_slot_meta[i_key_req[t].slot].owner_tag == i_key_req[t].owner_tag)) ||
                        (i_key_req[t].prep && (i_key_req[t].opcode == OP_SLOT_PREP) &&
                         (req_state[t] == SS_PREPARING));
      end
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
      ((req_state[t] == SS_READY) &&
       (i_slot_meta[i_key_req[t].slot].owner_tag == i_key_req[t].owner_tag)) ||
      (i_key_req[t].prep && (req_state[t] == SS_PREPARING)));
  end
`endif

endmodule
