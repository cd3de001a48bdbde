// =============================================================================
// tb_mont_fv.sv : small-size array property run in simulation
// =============================================================================

module tb_mont_fv;

  localparam int unsigned W = 8;
  localparam int unsigned RUNS = 16;
  localparam int unsigned CYCLES = 250;

  // Same shapes as the proof tasks
  localparam int unsigned SHAPES = 5;
  localparam int unsigned SHAPE_WORDS[SHAPES] = '{2, 2, 2, 3, 3};
  localparam int unsigned SHAPE_ROWS[SHAPES] = '{2, 5, 5, 3, 6};
  localparam bit SHAPE_MMX[SHAPES] = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b0};

  logic clk = 1'b0;
  logic restart = 1'b0;
  int   passed = 0;
  int   failed = 0;
  int   finished = 0;

  always #1 clk = !clk;

  // -n^-1 mod 2^(2W) by Newton steps
  function automatic logic [2*W-1:0] neg_inverse(logic [2*W-1:0] n);
    logic [2*W-1:0] x;
    x = n;
    for (int i = 0; i < 5; i++) begin
      x = x * (2 * W)'(2 - n * x);
    end
    return -x;
  endfunction

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    localparam int unsigned WORDS = SHAPE_WORDS[shape];
    localparam int unsigned REG = WORDS + 3;
    localparam int unsigned X_BITS = W * (WORDS + 2) + W / 4;

    logic [WORDS*W-1:0] n;
    logic [    2*W-1:0] n0;
    logic [  REG*W-1:0] a;
    logic [  REG*W-1:0] b;

    fv_mont #(
        .FV_WORD_W(W),
        .FV_NUM_PE(2),
        .FV_WORDS (WORDS),
        .FV_ROWS  (SHAPE_ROWS[shape]),
        .FV_MMX   (SHAPE_MMX[shape]),
        .FV_EXACT (SHAPE_MMX[shape] && SHAPE_ROWS[shape] == 2)
    ) u_fv (
        .i_clk    (clk),
        .i_restart(restart),
        .i_n      (n),
        .i_n0     (n0),
        .i_a      (a),
        .i_b      (b)
    );

    // Corner operands in the first runs, random ones after
    initial begin
      logic [REG*W-1:0] a_limit;
      void'($urandom(1000 * shape + 7));
      for (int run = 0; run < RUNS; run++) begin
        @(negedge clk);
        for (int i = 0; i < WORDS; i++) begin
          n[i*W+:W] = W'($urandom);
        end
        n[0] = 1'b1;
        if (run == 1) n = 1;
        if (run == 2) n = '1;
        n0 = neg_inverse((2 * W)'(n));
        a_limit = (SHAPE_MMX[shape] && SHAPE_ROWS[shape] == WORDS) ? (REG * W)'(n)
                : ((REG * W)'(1) << X_BITS);
        a = (REG * W)'({$urandom, $urandom, $urandom}) % a_limit;
        b = SHAPE_MMX[shape] ? (REG * W)'({$urandom, $urandom}) % (REG * W)'(n)
                             : (REG * W)'({$urandom, $urandom, $urandom}) % ((REG * W)'(1) << X_BITS);
        if (run == 3) a = 0;
        if (run == 4) a = a_limit - 1;
        if (run == 5) b = SHAPE_MMX[shape] ? (REG * W)'(n) - 1 : ((REG * W)'(1) << X_BITS) - 1;
        if (run == 6) b = 1;
        repeat (CYCLES) @(negedge clk);
        if (u_fv.done_r && u_fv.result_ok && u_fv.input_ok) begin
          passed++;
        end else begin
          failed++;
          $error("shape %0d run %0d: done %0d result %0d inputs %0d", shape, run, u_fv.done_r,
                 u_fv.result_ok, u_fv.input_ok);
        end
      end
      finished++;
    end
  end

  // Every instance restarts together, one run every CYCLES cycles
  initial begin
    for (int run = 0; run < RUNS; run++) begin
      @(negedge clk);
      restart = 1'b1;
      @(negedge clk);
      restart = 1'b0;
      repeat (CYCLES - 1) @(negedge clk);
    end
  end

  // Watchdog and closing line
  initial begin
    repeat (RUNS * (CYCLES + 4) + 100) @(posedge clk);
    if (finished != int'(SHAPES)) begin
      failed++;
      $error("watchdog: only %0d of %0d shapes finished", finished, SHAPES);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "small-size array property failed");
    end
    $finish;
  end

endmodule
