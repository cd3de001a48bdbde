// =============================================================================
// tb_keystore.sv : key store testbench
// =============================================================================

module tb_keystore;
  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam longint WATCHDOG = 200_000;
  localparam int unsigned T = NUM_THREADS;
  localparam int unsigned S = NUM_SLOTS;
  localparam int unsigned RESET_SWEEP = NUM_SLOTS * SLOT_WORDS;
  localparam int unsigned KEY_WORDS = 192;
  localparam logic [POLICY_W-1:0] ALL_POLICY = 16'h001F;

  // ---------------------------------------------------------------------------
  // Clock, reset and counters
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cyc;
  int     passed;
  int     failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial cyc = 0;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cyc);
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cyc, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                 cmd_valid;
  slot_id_t                             cmd_slot;
  key_cmd_e                             cmd;
  logic                                 wr_valid;
  logic                                 wr_ready;
  slot_id_t                             wr_slot;
  logic        [SLOT_AW-1:0]            wr_addr;
  word_t                                wr_data;
  slot_meta_t  [      S-1:0]            meta;
  slot_state_e [      S-1:0]            state;
  logic        [      S-1:0][GEN_W-1:0] gen;
  logic                                 sweep_busy;
  logic        [      T-1:0]            job_free;
  logic        [      T-1:0]            host_grant;
  logic                                 prep_pending;
  logic        [      T-1:0]            prep_grant_valid;
  prep_grant_t                          prep_grant;
  logic        [      T-1:0]            prep_abort;
  logic        [      T-1:0]            prep_end;
  logic        [      T-1:0]            prep_ok;
  logic        [      T-1:0]            kput_valid;
  logic        [      T-1:0]            kput_ready;
  word_t       [      T-1:0]            kput_word;
  logic        [      T-1:0]            req_valid;
  logic        [      T-1:0]            req_ready;
  key_req_t    [      T-1:0]            req;
  logic        [      T-1:0]            word_valid;
  word_t       [      T-1:0]            word;
  logic        [      T-1:0]            done;
  logic        [      T-1:0]            ok;
  logic        [      T-1:0]            fault;
  key_info_t   [      T-1:0]            info;
  logic        [      S-1:0]            slot_zeroized;

  ipk_keystore u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ks_cmd_valid  (cmd_valid),
      .i_ks_cmd_slot   (cmd_slot),
      .i_ks_cmd        (cmd),
      .i_ks_wr_valid   (wr_valid),
      .o_ks_wr_ready   (wr_ready),
      .i_ks_wr_slot    (wr_slot),
      .i_ks_wr_addr    (wr_addr),
      .i_ks_wr_data    (wr_data),
      .i_slot_meta     (meta),
      .o_slot_state    (state),
      .o_slot_gen      (gen),
      .o_sweep_busy    (sweep_busy),
      .o_slot_zeroized (slot_zeroized),
      .i_job_free      (job_free),
      .i_host_grant    (host_grant),
      .o_prep_pending  (prep_pending),
      .o_prep_grant_valid(prep_grant_valid),
      .o_prep_grant    (prep_grant),
      .o_prep_abort    (prep_abort),
      .i_prep_end      (prep_end),
      .i_prep_ok       (prep_ok),
      .i_key_req_valid (req_valid),
      .o_key_req_ready (req_ready),
      .i_key_req       (req),
      .o_key_word_valid(word_valid),
      .o_key_word      (word),
      .o_key_done      (done),
      .o_key_ok        (ok),
      .o_key_fault     (fault),
      .o_key_info      (info),
      .i_kput_valid    (kput_valid),
      .o_kput_ready    (kput_ready),
      .i_kput_word     (kput_word)
  );

  // ---------------------------------------------------------------------------
  // Slot model
  // ---------------------------------------------------------------------------
  word_t model[S][SLOT_WORDS];

  function automatic word_t key_word(int slot, int addr, int seed);
    return {32'(seed * 977 + slot * 131 + 7), 32'(addr * 2654435761 + slot + seed)};
  endfunction

  // ---------------------------------------------------------------------------
  // Read port monitor
  // ---------------------------------------------------------------------------
  // Samples two time units after each edge, where the cycle's values are settled.
  word_t     got_words  [T] [$];
  longint    got_cycle  [T] [$];
  int        got_done   [T];
  bit        got_ok     [T];
  bit        got_fault  [T];
  key_info_t got_info   [T];
  longint    done_cycle [T];
  int        prep_grants[S];
  int        abort_pulses[T];
  int        zeroized_pulses[S];
  longint    release_cycle;
  int        parity_words;
  int        parity_wrong;

  always @(posedge clk) begin
    #2;
    for (int t = 0; t < T; t++) begin
      if (word_valid[t]) begin
        got_words[t].push_back(word[t]);
        got_cycle[t].push_back(cyc);
        // Cycle 0 is the first with i_rst_n high. Thread 0 reads the RAM in
        // even cycles, so its words are valid in odd ones.
        parity_words++;
        if ((cyc - release_cycle) % 2 != longint'(1 - t)) begin
          if (parity_wrong == 0)
            $display("  thread %0d word valid %0d cycles after reset", t, cyc - release_cycle);
          parity_wrong++;
        end
      end else if (word[t] != '0) begin
        check(0, $sformatf("thread %0d key word bus not zero while idle", t));
      end
      if (done[t]) begin
        got_done[t]++;
        got_ok[t]     = ok[t];
        got_fault[t]  = fault[t];
        got_info[t]   = info[t];
        done_cycle[t] = cyc;
      end
    end
    for (int t = 0; t < T; t++) begin
      if (prep_grant_valid[t]) prep_grants[prep_grant.slot]++;
      if (prep_abort[t]) abort_pulses[t]++;
    end
    for (int s = 0; s < S; s++) begin
      if (slot_zeroized[s]) zeroized_pulses[s]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Inputs change one time unit after an edge and are sampled at the next edge.
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic command(int slot, key_cmd_e c);
    cmd_valid = 1'b1;
    cmd_slot  = slot_id_t'(slot);
    cmd       = c;
    tick();
    cmd_valid = 1'b0;
    cmd       = KCMD_NONE;
  endtask

  task automatic write_word(int slot, int addr, word_t data);
    wr_valid = 1'b1;
    wr_slot  = slot_id_t'(slot);
    wr_addr  = SLOT_AW'(addr);
    wr_data  = data;
    #1;
    while (!wr_ready) begin
      tick();
      #1;
    end
    tick();
    wr_valid = 1'b0;
  endtask

  // Offer thread t as free until it is handed the preparation of the slot
  task automatic take_prep(int t, int slot);
    longint start = cyc;
    job_free[t] = 1'b1;
    #1;
    while (!prep_grant_valid[t] && cyc - start < 100) begin
      tick();
      #1;
    end
    check(prep_grant_valid[t] && prep_grant.slot == slot_id_t'(slot) &&
            prep_grant.generation == gen[slot] && prep_grant.mod_bits == meta[slot].mod_bits &&
            prep_grant.slot_type == meta[slot].slot_type,
          $sformatf("thread %0d takes the preparation of slot %0d", t, slot));
    tick();
    job_free[t] = 1'b0;
  endtask

  task automatic end_prep(int t, bit good);
    prep_end[t] = 1'b1;
    prep_ok[t]  = good;
    tick();
    prep_end[t] = 1'b0;
    prep_ok[t]  = 1'b0;
  endtask

  // Load words 0..count-1 and set the metadata as the root-of-trust port would
  task automatic load_slot(int slot, int count, int seed, owner_tag_t owner,
                           logic [POLICY_W-1:0] policy, bit lock = 1'b1,
                           slot_type_e kind = slot_type_e'(slot % 2));
    command(slot, KCMD_LOAD);
    check(state[slot] == SS_LOADING, $sformatf("slot %0d LOADING after LOAD", slot));
    meta[slot].slot_type = kind;
    meta[slot].mod_bits  = 13'(1024 + slot);
    meta[slot].aux_bits  = 13'(17 + slot);
    meta[slot].owner_tag = owner;
    meta[slot].policy    = policy;
    for (int a = 0; a < count; a++) begin
      write_word(slot, a, key_word(slot, a, seed));
      model[slot][a] = key_word(slot, a, seed);
    end
    if (lock) begin
      command(slot, KCMD_LOCK);
      check(state[slot] == SS_PREPARING, $sformatf("slot %0d PREPARING after LOCK", slot));
      take_prep(slot % 2, slot);
      check(state[slot] == SS_PREPARING, $sformatf("slot %0d PREPARING while prepared", slot));
      end_prep(slot % 2, 1'b1);
      check(state[slot] == SS_READY, $sformatf("slot %0d READY at the preparation end", slot));
    end
  endtask

  task automatic zero_model(int slot);
    for (int a = 0; a < SLOT_WORDS; a++) model[slot][a] = '0;
  endtask

  // L defaults to the slot's key size and the generation to the current one
  function automatic key_req_t make_req(int slot, owner_tag_t owner, job_op_e op, int offset,
                                        int words, bit prep = 1'b0, bit write = 1'b0);
    key_req_t r;
    r.slot       = slot_id_t'(slot);
    r.owner_tag  = owner;
    r.opcode     = op;
    r.n_bytes    = nbytes_t'((int'(meta[slot].mod_bits) + 7) / 8);
    r.generation = gen[slot];
    r.probe      = 1'b0;
    r.prep       = prep;
    r.write      = write;
    r.offset     = SLOT_AW'(offset);
    r.words      = (SLOT_AW + 1)'(words);
    return r;
  endfunction

  function automatic bit type_suits(job_op_e op, slot_type_e kind);
    case (op)
      OP_RSA_CRT:             return kind == SLOT_RSA_CRT;
      OP_ECDSA_SIGN, OP_ECDH: return kind == SLOT_ECC;
      default:                return 1'b0;
    endcase
  endfunction

  // Write words into the constants area as a preparation job would; the
  // model follows only when the key store is expected to keep them.
  task automatic kput(int t, key_req_t r, int seed, bit want_ok, string what);
    longint start;
    int     sent;
    request(t, r);
    sent  = 0;
    start = cyc;
    while (sent < int'(r.words) && got_done[t] == 0 && cyc - start < 2000) begin
      kput_valid[t] = 1'b1;
      kput_word[t]  = key_word(int'(r.slot), 192 + int'(r.offset) + sent, seed);
      #1;
      if (kput_ready[t]) begin
        if (want_ok) model[r.slot][192+int'(r.offset)+sent] = kput_word[t];
        sent++;
      end
      tick();
    end
    kput_valid[t] = 1'b0;
    kput_word[t]  = '0;
    wait_done(t);
    check(got_ok[t] == want_ok && got_words[t].size() == 0, $sformatf(
          "%s: ok %0d, expected %0d", what, got_ok[t], want_ok));
    check(!want_ok || sent == int'(r.words), {what, ": every word taken"});
  endtask

  task automatic clear_got(int t);
    got_words[t].delete();
    got_cycle[t].delete();
    got_done[t] = 0;
  endtask

  // Present a request; returns once it is accepted
  task automatic request(int t, key_req_t r);
    clear_got(t);
    req[t]       = r;
    req_valid[t] = 1'b1;
    #1;
    while (!req_ready[t]) begin
      tick();
      #1;
    end
    tick();
    req_valid[t] = 1'b0;
  endtask

  task automatic wait_done(int t);
    longint start = cyc;
    while (got_done[t] == 0) begin
      tick();
      if (cyc - start > 2000) begin
        check(0, $sformatf("thread %0d read never finished", t));
        return;
      end
    end
  endtask

  // Read and compare against the model
  task automatic read_check(int t, key_req_t r, bit want_ok, string what);
    request(t, r);
    wait_done(t);
    check(got_done[t] == 1, {what, ": one done"});
    check(got_ok[t] == want_ok, $sformatf("%s: ok %0d, expected %0d", what, got_ok[t], want_ok));
    check(!got_fault[t], {what, ": no fault"});
    if (want_ok) begin
      automatic bit same = (got_words[t].size() == int'(r.words));
      for (int i = 0; same && i < int'(r.words); i++) begin
        same = (got_words[t][i] == model[r.slot][int'(r.offset)+i]);
        if (!same)
          $display(
              "  word %0d is %h, expected %h", i, got_words[t][i], model[r.slot][int'(r.offset)+i]
          );
      end
      check(same, {what, ": words match the model"});
      check(
          got_info[t].generation == gen[r.slot] && got_info[t].mod_bits == meta[r.slot].mod_bits &&
            got_info[t].slot_type == meta[r.slot].slot_type,
          {what, ": key info"});
    end else begin
      check(got_words[t].size() == 0, {what, ": no words on a refused read"});
    end
  endtask

  task automatic wait_empty(int slot, int limit = 2000);
    longint start = cyc;
    while (state[slot] != SS_EMPTY && cyc - start < limit) tick();
    check(state[slot] == SS_EMPTY, $sformatf("slot %0d EMPTY after its sweep", slot));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    tick(3);
    check(!(|req_ready) && !wr_ready, "readies low in reset");
    rst_n = 1'b1;
    release_cycle = cyc;
    #1;
    check(sweep_busy && !(|req_ready) && !wr_ready, "ports closed in the first cycle after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    longint t0;
    int     sweep_cycles;
    int     g;
    word_t  saved;

    passed    = 0;
    failed    = 0;
    rst_n     = 1'b0;
    cmd_valid = 1'b0;
    cmd_slot  = '0;
    cmd       = KCMD_NONE;
    wr_valid  = 1'b0;
    wr_slot   = '0;
    wr_addr   = '0;
    wr_data   = '0;
    meta      = '0;
    req_valid = '0;
    req       = '0;
    job_free   = '0;
    host_grant = '0;
    prep_end   = '0;
    prep_ok    = '0;
    kput_valid = '0;
    kput_word  = '0;
    for (int t = 0; t < T; t++) abort_pulses[t] = 0;
    for (int s = 0; s < S; s++) zeroized_pulses[s] = 0;
    release_cycle = 0;
    parity_words = 0;
    parity_wrong = 0;
    for (int s = 0; s < S; s++) prep_grants[s] = 0;
    for (int t = 0; t < T; t++) clear_got(t);
    for (int s = 0; s < S; s++) zero_model(s);
    tick(4);

    // Reset sweep
    $display("test: reset sweep");
    do_reset();
    t0 = cyc;
    while (sweep_busy) tick();
    sweep_cycles = int'(cyc - t0);
    check(sweep_cycles >= RESET_SWEEP && sweep_cycles <= RESET_SWEEP + 2, $sformatf(
          "reset sweep took %0d cycles", sweep_cycles));
    for (int s = 0; s < S; s++) begin
      check(state[s] == SS_EMPTY && gen[s] == '0, $sformatf("slot %0d EMPTY after reset", s));
    end

    // Load, lock and read
    $display("test: load, lock and read");
    load_slot(0, KEY_WORDS, 1, 16'h1234, ALL_POLICY);
    check(prep_grants[0] == 1 && !prep_pending, "one preparation job per LOCK");
    read_check(0, make_req(0, 16'h1234, OP_RSA_CRT, 0, 256), 1, "full slot read");
    read_check(1, make_req(0, 16'h1234, OP_RSA_CRT, 32, 32), 1, "part read on thread 1");
    read_check(0, make_req(0, 16'h1234, OP_RSA_CRT, 255, 1), 1, "last word");

    // Tag, policy and range checks
    $display("test: tag, policy and range checks");
    read_check(0, make_req(0, 16'h1235, OP_RSA_CRT, 0, 8), 0, "wrong owner tag");
    read_check(1, make_req(0, 16'h0000, OP_RSA_CRT, 0, 8), 0, "zero owner tag");
    read_check(0, make_req(0, 16'h1234, OP_RSA_CRT, 250, 7), 0, "read past the slot end");
    read_check(0, make_req(0, 16'h1234, OP_RSA_CRT, 0, 0), 0, "zero-length read");
    read_check(0, make_req(0, 16'h1234, OP_MODEXP, 0, 8), 0, "job type without a policy bit");
    read_check(0, make_req(0, 16'h1234, OP_SLOT_PREP, 0, 8, 1), 0,
               "preparation read of a READY slot");
    begin
      automatic job_op_e ops [5] = '{OP_DH, OP_RSA_CRT, OP_ECDSA_SIGN, OP_ECDH, OP_X25519};
      automatic int      bits[5] = '{POL_DH, POL_RSA_CRT, POL_ECDSA_SIGN, POL_ECDH, POL_X25519};
      // Each slot gets the key type its policy bit's job needs where there is
      // one, so the policy rule is seen granting as well as refusing.
      for (int p = 0; p < 5; p++) begin
        automatic slot_type_e kind = (ops[p] == OP_RSA_CRT) ? SLOT_RSA_CRT : SLOT_ECC;
        load_slot(1 + p, 4, 10 + p, 16'h0A00 + 16'(p), 16'(1) << bits[p], 1'b1, kind);
        for (int q = 0; q < 5; q++) begin
          read_check(p % 2, make_req(1 + p, 16'h0A00 + 16'(p), ops[q], 0, 4),
                     (p == q) && type_suits(ops[q], kind), $sformatf(
                     "policy bit %0d, job %s", bits[p], ops[q].name()));
        end
      end
    end

    // Several slots waiting for their sweeps at once
    for (int s = 1; s <= 5; s++) begin
      command(s, KCMD_ZEROIZE);
      zero_model(s);
    end
    for (int s = 1; s <= 5; s++) wait_empty(s, 3000);

    // Unprepared and empty slots
    $display("test: unprepared, loading and empty slots");
    read_check(0, make_req(7, 16'h0000, OP_ECDH, 0, 1), 0, "EMPTY slot");
    load_slot(7, 4, 20, 16'h7777, ALL_POLICY, 1'b0);
    read_check(0, make_req(7, 16'h7777, OP_ECDH, 0, 1), 0, "LOADING slot");
    read_check(1, make_req(7, 16'h7777, OP_SLOT_PREP, 0, 4, 1), 0,
               "preparation read of a LOADING slot");

    // Host read and the slot's own preparation read in one cycle
    command(7, KCMD_LOCK);
    read_check(1, make_req(7, 16'h7777, OP_SLOT_PREP, 0, 4, 1), 0,
               "preparation read before the job is dispatched");
    take_prep(1, 7);
    req[0] = make_req(7, 16'h7777, OP_ECDH, 0, 4);
    req[1] = make_req(7, 16'h7777, OP_SLOT_PREP, 0, 4, 1);
    clear_got(0);
    clear_got(1);
    req_valid = '1;
    check(state[7] == SS_PREPARING && (&req_ready), "both requests meet PREPARING");
    tick();
    req_valid = '0;
    wait_done(0);
    wait_done(1);
    check(!got_ok[0] && got_words[0].size() == 0, "host read of a PREPARING slot refused");
    check(got_ok[1] && got_words[1].size() == 4 && got_words[1][3] == model[7][3],
          "preparation read by the slot's own job");
    read_check(0, make_req(7, 16'h7777, OP_SLOT_PREP, 0, 4, 1), 0,
               "preparation read from the other thread");
    begin
      automatic key_req_t r = make_req(7, 16'h7777, OP_SLOT_PREP, 0, 4, 1);
      r.generation = gen[7] + 1'b1;
      read_check(1, r, 0, "preparation read under another generation");
    end
    kput(1, make_req(7, 16'h7777, OP_SLOT_PREP, 3, 5, 1, 1), 21, 1, "constants write");
    kput(1, make_req(7, 16'h7777, OP_SLOT_PREP, 60, 5, 1, 1), 21, 0,
         "constants write past the area");
    kput(0, make_req(7, 16'h7777, OP_SLOT_PREP, 0, 2, 1, 1), 21, 0,
         "constants write from the other thread");
    check(state[7] == SS_PREPARING, "slot PREPARING until its job ends");
    end_prep(0, 1'b1);
    check(state[7] == SS_PREPARING, "end of another thread's job ignored");
    end_prep(1, 1'b1);
    check(state[7] == SS_READY, "slot READY at its own job's OK end");
    read_check(0, make_req(7, 16'h7777, OP_ECDH, 192, 64), 1,
               "constants area holds the words written");

    // Both threads in one cycle
    $display("test: both threads in one cycle");
    begin
      longint c0;
      longint c1;
      longint alone;
      automatic bit alternate = 1'b1;
      while (cyc % 2 != 0) tick();
      req[0] = make_req(0, 16'h1234, OP_RSA_CRT, 0, 64);
      clear_got(0);
      req_valid[0] = 1'b1;
      tick();
      req_valid[0] = 1'b0;
      c0 = cyc;
      wait_done(0);
      alone  = done_cycle[0] - c0;

      req[0] = make_req(0, 16'h1234, OP_RSA_CRT, 0, 64);
      req[1] = make_req(0, 16'h1234, OP_RSA_CRT, 64, 64);
      while (cyc % 2 != 0) tick();
      clear_got(0);
      clear_got(1);
      req_valid = '1;
      tick();
      req_valid = '0;
      c1 = cyc;
      wait_done(0);
      wait_done(1);
      check(got_ok[0] && got_ok[1], "both reads granted");
      for (int i = 0; i < 64; i++) begin
        alternate &= (got_words[0][i] == model[0][i]) && (got_words[1][i] == model[0][64+i]);
        alternate &= (got_cycle[0][i] % 2) != (got_cycle[1][i] % 2);
      end
      check(alternate, "each thread gets its own words, on alternate cycles");
      check(done_cycle[0] - c1 == alone, $sformatf(
            "thread 0 burst time %0d with thread 1 busy, %0d alone", done_cycle[0] - c1, alone));
    end

    // Zeroize in every state
    $display("test: zeroize in every state");
    g = int'(gen[6]);
    command(6, KCMD_ZEROIZE);
    check(state[6] == SS_ZEROIZING && int'(gen[6]) == g + 1, "zeroize EMPTY slot");
    wait_empty(6);
    load_slot(6, 10, 30, 16'h0606, ALL_POLICY, 1'b0);
    g = int'(gen[6]);
    command(6, KCMD_ZEROIZE);
    check(state[6] == SS_ZEROIZING && int'(gen[6]) == g + 1, "zeroize LOADING slot");
    check(model[6][3] != '0, "model holds the old key");
    zero_model(6);
    wait_empty(6);
    write_word(6, 0, 64'hDEAD);
    check(state[6] == SS_EMPTY, "write to an EMPTY slot is ignored");
    load_slot(6, 2, 31, 16'h0606, ALL_POLICY);
    read_check(1, make_req(6, 16'h0606, OP_RSA_CRT, 0, 256), 1,
               "zeroized slot reads back zero beyond the new key");
    g = int'(gen[6]);
    command(6, KCMD_ZEROIZE);
    check(state[6] == SS_ZEROIZING && int'(gen[6]) == g + 1, "zeroize READY slot");
    read_check(0, make_req(6, 16'h0606, OP_RSA_CRT, 0, 1), 0, "ZEROIZING slot refused");
    g = int'(gen[6]);
    command(6, KCMD_ZEROIZE);
    check(state[6] == SS_ZEROIZING && int'(gen[6]) == g + 1, "zeroize ZEROIZING slot");
    zero_model(6);
    wait_empty(6);

    // Zeroize during PREPARING
    $display("test: zeroize during PREPARING");
    load_slot(5, 8, 40, 16'h0505, ALL_POLICY, 1'b0);
    g = int'(gen[5]);
    command(5, KCMD_LOCK);
    check(state[5] == SS_PREPARING && prep_pending, "slot PREPARING, job pending");
    command(5, KCMD_ZEROIZE);
    check(state[5] == SS_ZEROIZING && int'(gen[5]) == g + 1 && !prep_pending,
          "zeroize withdraws a pending preparation");
    job_free = '1;
    tick(4);
    check(!(|prep_grant_valid), "no job for a zeroized slot");
    job_free = '0;
    zero_model(5);
    wait_empty(5);

    // Zeroize while the preparation job runs, and the old job's late requests
    load_slot(5, 8, 41, 16'h0505, ALL_POLICY, 1'b0);
    command(5, KCMD_LOCK);
    take_prep(1, 5);
    abort_pulses[1] = 0;
    begin
      automatic key_req_t old_read = make_req(5, 16'h0505, OP_SLOT_PREP, 0, 4, 1);
      automatic key_req_t old_put  = make_req(5, 16'h0505, OP_SLOT_PREP, 0, 4, 1, 1);
      g = int'(gen[5]);
      command(5, KCMD_ZEROIZE);
      tick();
      check(abort_pulses[1] == 1 && abort_pulses[0] == 0, "running preparation job aborted");
      read_check(1, old_read, 0, "preparation read after zeroize");
      kput(1, old_put, 41, 0, "constants write after zeroize");
      end_prep(1, 1'b1);
      check(state[5] == SS_ZEROIZING && int'(gen[5]) == g + 1,
            "aborted job's OK end leaves the slot zeroizing");
      zero_model(5);
      wait_empty(5);

      // The next key in the slot is prepared by a new job; the old one's
      // generation no longer opens it.
      load_slot(5, 8, 42, 16'h0505, ALL_POLICY, 1'b0);
      command(5, KCMD_LOCK);
      take_prep(0, 5);
      read_check(0, old_read, 0, "preparation read from a stale generation");
      kput(0, old_put, 42, 0, "constants write from a stale generation");
      kput(0, make_req(5, 16'h0505, OP_SLOT_PREP, 0, 4, 1, 1), 42, 1,
           "constants write of the new key");
      end_prep(0, 1'b1);
      check(state[5] == SS_READY && int'(gen[5]) == g + 1, "new key READY");
      read_check(1, make_req(5, 16'h0505, OP_ECDH, 0, 256), 1, "new key and constants read back");
    end

    // Zeroize in the cycle the preparation is handed out
    command(5, KCMD_ZEROIZE);
    zero_model(5);
    wait_empty(5);
    load_slot(5, 2, 52, 16'h0505, ALL_POLICY, 1'b0);
    command(5, KCMD_LOCK);
    abort_pulses[0] = 0;
    job_free[0] = 1'b1;
    #1;
    while (!prep_grant_valid[0]) begin
      tick();
      #1;
    end
    cmd_valid = 1'b1;
    cmd_slot  = 3'd5;
    cmd       = KCMD_ZEROIZE;
    tick();
    job_free[0] = 1'b0;
    cmd_valid   = 1'b0;
    cmd         = KCMD_NONE;
    tick();
    check(abort_pulses[0] == 1, "preparation handed out with a zeroize is aborted");
    read_check(0, make_req(5, 16'h0505, OP_SLOT_PREP, 0, 2, 1), 0,
               "its preparation read refused");
    end_prep(0, 1'b1);
    check(state[5] == SS_ZEROIZING || state[5] == SS_EMPTY, "its OK end ignored");
    zero_model(5);
    wait_empty(5);
    load_slot(5, 8, 41, 16'h0505, ALL_POLICY);

    // A preparation that fails zeroizes the slot
    $display("test: failed preparation");
    g = int'(gen[5]);
    command(5, KCMD_ZEROIZE);
    zero_model(5);
    wait_empty(5);
    load_slot(5, 8, 43, 16'h0505, ALL_POLICY, 1'b0);
    command(5, KCMD_LOCK);
    take_prep(1, 5);
    kput(1, make_req(5, 16'h0505, OP_SLOT_PREP, 0, 4, 1, 1), 43, 1, "constants write");
    check(zeroized_pulses[5] == 0, "no zeroize event for a ZEROIZE command or a good preparation");
    end_prep(1, 1'b0);
    check(state[5] == SS_ZEROIZING && int'(gen[5]) == g + 2, "failed preparation zeroizes");
    tick();
    check(zeroized_pulses[5] == 1 && zeroized_pulses.sum() == 1,
          "failed preparation raises one zeroize event for its slot only");
    zero_model(5);
    wait_empty(5);
    load_slot(5, 0, 44, 16'h0505, ALL_POLICY);
    read_check(0, make_req(5, 16'h0505, OP_ECDH, 0, 256), 1,
               "failed key and its constants swept");

    // Zeroize in the middle of a constants write
    $display("test: zeroize during a constants write");
    load_slot(2, 8, 45, 16'h0202, ALL_POLICY, 1'b0, SLOT_RSA_CRT);
    command(2, KCMD_LOCK);
    take_prep(0, 2);
    begin
      automatic key_req_t r = make_req(2, 16'h0202, OP_SLOT_PREP, 0, 64, 1, 1);
      automatic int sent = 0;
      request(0, r);
      while (sent < 64) begin
        kput_valid[0] = 1'b1;
        kput_word[0]  = 64'hA5A5_0000_0000_0000 | 64'(sent);
        #1;
        if (kput_ready[0]) sent++;
        if (sent == 20) begin
          cmd_valid = 1'b1;
          cmd_slot  = 3'd2;
          cmd       = KCMD_ZEROIZE;
        end
        tick();
        cmd_valid = 1'b0;
        cmd       = KCMD_NONE;
      end
      kput_valid[0] = 1'b0;
      wait_done(0);
      check(!got_ok[0], "constants write cut by zeroize ends without ok");
      check(state[2] == SS_ZEROIZING, "slot zeroizing after the burst");
      zero_model(2);
      wait_empty(2);
      load_slot(2, 0, 46, 16'h0202, ALL_POLICY, 1'b1, SLOT_RSA_CRT);
      read_check(1, make_req(2, 16'h0202, OP_RSA_CRT, 192, 64), 1,
                 "no constants word of the zeroized key remains");
      command(2, KCMD_ZEROIZE);
      zero_model(2);
      wait_empty(2);
    end

    // Dispatch order against host grants and thread phases
    $display("test: preparation dispatch");
    load_slot(3, 2, 47, 16'h0303, ALL_POLICY, 1'b0);
    load_slot(4, 2, 48, 16'h0404, ALL_POLICY, 1'b0);
    command(4, KCMD_LOCK);
    command(3, KCMD_LOCK);
    host_grant = '1;
    job_free   = '1;
    tick(4);
    check(!(|prep_grant_valid) && prep_pending, "a host grant in the cycle wins");
    host_grant = '0;
    #1;
    check($onehot(prep_grant_valid) && prep_grant.slot == 3'd3,
          "lowest pending slot offered to one thread");
    begin
      automatic int first = prep_grant_valid[1] ? 1 : 0;
      tick();
      job_free[first] = 1'b0;
      #1;
      check(!prep_grant_valid[first], "thread that took a job is not offered another");
      while (!prep_grant_valid[1-first]) begin
        tick();
        #1;
      end
      check(prep_grant.slot == 3'd4, "second slot to the other thread");
      tick();
      job_free = '0;
      check(!prep_pending, "nothing pending after both dispatches");
      end_prep(first, 1'b1);
      end_prep(1 - first, 1'b1);
      check(state[3] == SS_READY && state[4] == SS_READY, "both slots READY");
    end

    // Rules on type, size, generation and writes of host jobs
    $display("test: key type, size and generation");
    begin
      automatic key_req_t r;
      read_check(0, make_req(3, 16'h0303, OP_ECDH, 0, 2), 1, "ECC slot for ECDH");
      read_check(0, make_req(3, 16'h0303, OP_RSA_CRT, 0, 2), 0, "ECC slot for RSA_CRT");
      read_check(1, make_req(4, 16'h0404, OP_RSA_CRT, 0, 2), 1, "RSA slot for RSA_CRT");
      read_check(1, make_req(4, 16'h0404, OP_ECDSA_SIGN, 0, 2), 0, "RSA slot for ECDSA_SIGN");
      r = make_req(4, 16'h0404, OP_RSA_CRT, 0, 2);
      r.n_bytes = r.n_bytes - 1'b1;
      read_check(1, r, 0, "L one below the key size");
      r.n_bytes = r.n_bytes + 2'd2;
      read_check(1, r, 0, "L one above the key size");
      r = make_req(4, 16'h0404, OP_RSA_CRT, 0, 2);
      r.generation = r.generation - 1'b1;
      read_check(0, r, 0, "host read under another generation");
      r.probe = 1'b1;
      read_check(0, r, 1, "probe reads under any generation");
      check(got_info[0].generation == gen[4], "probe reports the generation");
      kput(1, make_req(4, 16'h0404, OP_RSA_CRT, 0, 2, 0, 1), 49, 0, "write from a host job");
      kput(1, make_req(4, 16'h0404, OP_SLOT_PREP, 0, 2, 1, 1), 49, 0,
           "constants write to a READY slot");
    end

    // Reuse of a slot: the old generation does not open the new key
    $display("test: slot reuse");
    begin
      automatic key_req_t old_req = make_req(4, 16'h0404, OP_RSA_CRT, 0, 2);
      command(4, KCMD_ZEROIZE);
      zero_model(4);
      wait_empty(4);
      load_slot(4, 4, 50, 16'h0404, ALL_POLICY);
      read_check(0, old_req, 0, "request granted under the old key refused");
      read_check(0, make_req(4, 16'h0404, OP_RSA_CRT, 0, 4), 1, "new key read");
      command(3, KCMD_ZEROIZE);
      command(4, KCMD_ZEROIZE);
      zero_model(3);
      zero_model(4);
      wait_empty(3);
      wait_empty(4);
    end

    // Zeroize during a read burst
    $display("test: zeroize during a read burst");
    load_slot(4, KEY_WORDS, 50, 16'h0404, ALL_POLICY);
    request(0, make_req(4, 16'h0404, OP_RSA_CRT, 0, 256));
    tick(40);
    g = int'(gen[4]);
    command(4, KCMD_ZEROIZE);
    check(got_done[0] == 0, "zeroize lands inside the burst");
    req[1] = make_req(4, 16'h0404, OP_RSA_CRT, 0, 4);
    clear_got(1);
    req_valid[1] = 1'b1;
    tick();
    req_valid[1] = 1'b0;
    wait_done(0);
    wait_done(1);
    begin
      automatic bit same = (got_words[0].size() == 256);
      for (int i = 0; same && i < 256; i++) same = (got_words[0][i] == model[4][i]);
      check(same && got_ok[0], "burst under way finishes with the old key");
      check(got_info[0].generation == GEN_W'(g), "burst reports the generation it started in");
    end
    check(!got_ok[1] && got_words[1].size() == 0, "request after zeroize refused");
    check(int'(gen[4]) == g + 1, "generation incremented");
    zero_model(4);
    wait_empty(4);
    load_slot(4, 1, 51, 16'h0404, ALL_POLICY);
    read_check(0, make_req(4, 16'h0404, OP_RSA_CRT, 0, 256), 1, "slot swept after the burst");

    // Zeroize in the cycle a request is taken
    $display("test: zeroize and request in one cycle");
    load_slot(3, 4, 60, 16'h0303, ALL_POLICY);
    req[0] = make_req(3, 16'h0303, OP_ECDH, 0, 4);
    clear_got(0);
    req_valid[0] = 1'b1;
    cmd_valid    = 1'b1;
    cmd_slot     = 3'd3;
    cmd          = KCMD_ZEROIZE;
    tick();
    req_valid[0] = 1'b0;
    cmd_valid    = 1'b0;
    cmd          = KCMD_NONE;
    wait_done(0);
    check(!got_ok[0] && got_words[0].size() == 0, "request meeting zeroize refused");
    zero_model(3);
    wait_empty(3);

    // Writes outside LOADING or into the constants area
    $display("test: refused writes");
    saved = model[0][5];
    write_word(0, 5, ~saved);
    load_slot(2, 2, 70, 16'h0202, ALL_POLICY, 1'b0);
    write_word(2, 200, 64'hFFFF_0000_FFFF_0000);
    command(2, KCMD_LOCK);
    take_prep(0, 2);
    end_prep(0, 1'b1);
    read_check(0, make_req(0, 16'h1234, OP_RSA_CRT, 5, 1), 1, "write to a READY slot ignored");
    read_check(1, make_req(2, 16'h0202, OP_RSA_CRT, 200, 1), 1,
               "write to the constants area ignored");

    // Parity error
    $display("test: parity error");
    u_dut.u_ram.mem[{3'd0, 8'd9}] = u_dut.u_ram.mem[{3'd0, 8'd9}] ^ 65'h1_0000;
    request(1, make_req(0, 16'h1234, OP_RSA_CRT, 0, 16));
    wait_done(1);
    check(!got_ok[1] && got_fault[1], "parity error gives a fault");
    check(got_words[1].size() == 16, "burst runs to its end");

    // Reset in mid-traffic, with one preparation running and one pending
    $display("test: reset during a burst and during preparations");
    load_slot(6, 2, 81, 16'h0606, ALL_POLICY, 1'b0);
    load_slot(1, 2, 82, 16'h0101, ALL_POLICY, 1'b0, SLOT_ECC);
    command(6, KCMD_LOCK);
    command(1, KCMD_LOCK);
    take_prep(1, 1);
    check(prep_pending, "second preparation still pending");
    request(0, make_req(0, 16'h1234, OP_RSA_CRT, 0, 256));
    tick(30);
    do_reset();
    clear_got(0);
    check(!prep_pending && !(|prep_grant_valid) && !(|kput_ready),
          "no preparation offered or written in the first cycle after reset");
    while (sweep_busy) tick();
    for (int s = 0; s < S; s++) zero_model(s);
    check(state[0] == SS_EMPTY && got_done[0] == 0, "reset drops the burst and empties slots");
    check(state[6] == SS_EMPTY && state[1] == SS_EMPTY && !prep_pending,
          "reset drops the running and the pending preparation");
    end_prep(1, 1'b1);
    check(state[1] == SS_EMPTY, "end of a preparation from before the reset ignored");
    meta = '0;
    load_slot(0, 1, 80, 16'h1234, ALL_POLICY);
    read_check(0, make_req(0, 16'h1234, OP_RSA_CRT, 0, 256), 1, "reset sweep cleared the old key");

    // Thread phases counted from the release of reset
    $display("test: read cycle parity after reset");
    check(parity_words > 0 && parity_wrong == 0, $sformatf(
          "%0d of %0d key words off their thread's cycle parity", parity_wrong, parity_words));

    tick(4);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "key store testbench failed");
    $finish;
  end

endmodule
