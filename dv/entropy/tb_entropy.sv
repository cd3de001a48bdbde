// =============================================================================
// tb_entropy.sv : entropy pool testbench
// =============================================================================

module tb_entropy;
  import ipk_pkg::*;

  localparam int unsigned TB_SEED = 32'h0E17_2091;
  localparam int unsigned WATCHDOG = 200_000;
  localparam logic [63:0] WORD_TAG = 64'hE000_0000_0000_0000;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned rng_state;
  int unsigned passed;
  int unsigned failed;
  string       case_name;
  int unsigned mismatches;
  int unsigned reused;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("FAIL %s (watchdog)", case_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // A case passes when none of its checks fails and the model agreed on every
  // cycle of it. Failed checks are printed as errors, cases as PASS or FAIL.
  int unsigned check_errors;
  int unsigned case_errors_at_start;
  int unsigned case_mismatches_at_start;
  int unsigned case_reused_at_start;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      check_errors++;
      $display("  error [cycle %0d] %s", cycle, what);
    end
  endtask

  task automatic begin_case(input string name);
    case_name                = name;
    case_errors_at_start     = check_errors;
    case_mismatches_at_start = mismatches;
    case_reused_at_start     = reused;
  endtask

  task automatic end_case();
    check(mismatches == case_mismatches_at_start, $sformatf(
          "%0d cycle mismatches against the model", mismatches - case_mismatches_at_start));
    check(reused == case_reused_at_start, $sformatf(
          "%0d words handed out twice", reused - case_reused_at_start));
    if (check_errors == case_errors_at_start) begin
      passed++;
      $display("PASS %s", case_name);
    end else begin
      failed++;
      $display("FAIL %s", case_name);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                    ent_valid;
  logic                    ent_ready;
  word_t                   ent_data;
  logic  [NUM_THREADS-1:0] thread_idle;
  logic  [NUM_THREADS-1:0] pool_full;
  logic  [NUM_THREADS-1:0] pool_pop;
  word_t [NUM_THREADS-1:0] pool_word;

  ipk_entropy dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ent_valid  (ent_valid),
      .o_ent_ready  (ent_ready),
      .i_ent_data   (ent_data),
      .i_thread_idle(thread_idle),
      .o_pool_full  (pool_full),
      .i_pool_pop   (pool_pop),
      .o_pool_word  (pool_word)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  word_t       pool_model    [NUM_THREADS]          [$];
  bit          turn;
  int unsigned next_word;
  int unsigned offered;
  int unsigned kept          [NUM_THREADS];
  int unsigned dropped;
  bit          used          [logic         [63:0]];
  int unsigned valid_pct;
  int unsigned pop_pct;
  bit          pop_when_idle;

  // Compare, then advance the model by what the cycle carried
  always @(posedge clk) begin
    if (!rst_n) begin
      if (ent_ready) begin
        mismatches++;
        $display("MISMATCH [cycle %0d] ready high in reset", cycle);
      end
      for (int t = 0; t < NUM_THREADS; t++) pool_model[t].delete();
      turn = 1'b0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        word_t expected;
        expected = (pool_model[t].size() != 0) ? pool_model[t][0] : '0;
        if ((pool_full[t] !== (pool_model[t].size() == POOL_WORDS)) ||
            (pool_word[t] !== expected)) begin
          mismatches++;
          if (mismatches < 10) begin
            $display("MISMATCH [cycle %0d] pool %0d full %b/%b word %h/%h", cycle, t, pool_full[t],
                     pool_model[t].size() == POOL_WORDS, pool_word[t], expected);
          end
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pool_pop[t] && (pool_model[t].size() != 0)) begin
          word_t word;
          word = pool_model[t].pop_front();
          if (used.exists(word)) reused++;
          used[word] = 1'b1;
        end
      end
      if (ent_valid && ent_ready) begin
        offered++;
        if ((pool_model[turn].size() < POOL_WORDS) && thread_idle[turn]) begin
          pool_model[turn].push_back(ent_data);
          kept[turn]++;
        end else begin
          dropped++;
        end
        turn = ~turn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (ent_valid && ent_ready) begin
      next_word <= next_word + 1;
    end
    if ((rnd() % 100) < valid_pct) begin
      ent_valid <= 1'b1;
      ent_data  <= WORD_TAG | 64'((ent_valid && ent_ready) ? next_word + 1 : next_word);
    end else begin
      ent_valid <= 1'b0;
      ent_data  <= '0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      pool_pop[t] <= rst_n && ((rnd() % 100) < pop_pct) && (!thread_idle[t] || pop_when_idle) &&
                     (pool_model[t].size() > ((pool_pop[t] && (pool_model[t].size() != 0)) ? 1 : 0));
    end
  end

  // Settings change on the falling edge, away from the sampling edge
  task automatic run_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic reset_counts();
    offered = 0;
    dropped = 0;
    for (int t = 0; t < NUM_THREADS; t++) kept[t] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin : main
    rng_state     = TB_SEED;
    cycle         = 0;
    passed        = 0;
    failed        = 0;
    check_errors  = 0;
    case_name     = "reset";
    mismatches    = 0;
    reused        = 0;
    next_word     = 0;
    turn          = 1'b0;
    rst_n         = 1'b0;
    ent_valid     = 1'b0;
    ent_data      = '0;
    pool_pop      = '0;
    thread_idle   = '1;
    valid_pct     = 100;
    pop_pct       = 0;
    pop_when_idle = 1'b0;
    reset_counts();

    begin_case("ready low in reset");
    run_cycles(4);
    check(!ent_ready, "ready high in reset");
    rst_n = 1'b1;
    end_case();

    begin_case("both idle: words alternate, fill both pools, then drop");
    run_cycles(40);
    check(pool_full == '0, "pools full after 40 cycles");
    run_cycles(60);
    check(pool_full == '1, "pools not full after 100 cycles");
    check(kept[0] == POOL_WORDS && kept[1] == POOL_WORDS, "a pool kept more or less than its size");
    check(dropped == offered - 2 * POOL_WORDS, "words beyond full not dropped");
    end_case();

    begin_case("busy thread: its words dropped, the other pool kept full");
    reset_counts();
    thread_idle = 2'b10;
    pop_pct     = 60;
    run_cycles(200);
    check(kept[0] == 0, "busy thread's pool refilled");
    check(pool_full[1], "idle thread's pool not full");
    end_case();

    begin_case("idle again: the drawn pool refills");
    thread_idle = 2'b01;
    run_cycles(400);
    check(kept[0] > 0, "idle pool not refilled");
    end_case();

    begin_case("sparse input with pops and pushes in one cycle");
    thread_idle   = 2'b11;
    pop_when_idle = 1'b1;
    valid_pct     = 30;
    pop_pct       = 20;
    run_cycles(3000);
    pop_when_idle = 1'b0;
    end_case();

    begin_case("reset under traffic empties both pools");
    rst_n = 1'b0;
    run_cycles(2);
    check(!ent_ready, "ready high in reset under traffic");
    rst_n   = 1'b1;
    pop_pct = 0;
    run_cycles(1);
    check(pool_full == '0 && pool_word[0] == '0 && pool_word[1] == '0,
          "pools not empty after reset");
    valid_pct = 100;
    run_cycles(200);
    check(pool_full == '1, "pools not refilled after reset");
    end_case();

    begin_case("drain: every word handed out once");
    thread_idle = 2'b00;
    pop_pct     = 100;
    run_cycles(200);
    check(pool_full == '0 && pool_word[0] == '0 && pool_word[1] == '0, "pools not drained");
    check(used.num() > 2 * POOL_WORDS, $sformatf("only %0d distinct words drawn", used.num()));
    end_case();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "entropy testbench failed");
    end
    $finish;
  end

endmodule
