// =============================================================================
// tb_mont_fv.sv : small-size array proofs run in simulation
// =============================================================================

module tb_mont_fv;

  localparam int unsigned W = 8;
  localparam int unsigned RUNS = 16;
  localparam int unsigned CYCLES = 250;

  // Same shapes as the proof tasks
  localparam int unsigned SHAPES = 7;
  localparam int unsigned SHAPE_WORDS[SHAPES] = '{2, 2, 2, 3, 3, 3, 2};
  localparam int unsigned SHAPE_ROWS[SHAPES] = '{2, 5, 5, 3, 6, 6, 2};
  localparam bit SHAPE_MMX[SHAPES] = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1};
  localparam int unsigned SHAPE_BOUND[SHAPES] = '{113, 161, 106, 151, 199, 134, 123};
  localparam int unsigned SHAPE_PE[SHAPES] = '{2, 2, 2, 2, 2, 2, 4};
  localparam int unsigned SHAPE_LANES[SHAPES] = '{1, 1, 1, 1, 1, 1, 2};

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
        .FV_NUM_PE(SHAPE_PE[shape]),
        .FV_WORDS (WORDS),
        .FV_ROWS  (SHAPE_ROWS[shape]),
        .FV_MMX   (SHAPE_MMX[shape]),
        .FV_BOUND (SHAPE_BOUND[shape]),
        .FV_LANES (SHAPE_LANES[shape])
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

  // ---------------------------------------------------------------------------
  // Row step of the recurrence, random inputs within its bounds
  // ---------------------------------------------------------------------------
  localparam int unsigned STEPS = 2000;

  for (genvar kind = 0; kind < 4; kind++) begin : g_step
    localparam int unsigned WORDS = 2 + kind / 2;
    localparam bit MMX = kind[0];
    localparam int unsigned REG = WORDS + 3;
    localparam int unsigned MW = WORDS + 2;
    localparam int unsigned X_BITS = W * (WORDS + 2) + W / 4;

    logic [REG*W-1:0]          t = '0;
    logic [    W-1:0]          digit = '0;
    logic [REG*W-1:0]          b = '0;
    logic [ MW*W-1:0]          m = '0;
    logic [    W-1:0]          n0 = '0;
    logic [    W-1:0]          quot = '0;
    logic [WORDS+3:0][2*W-1:0] ab = '0;
    logic [WORDS+3:0][2*W-1:0] qm = '0;

    fv_mont_step #(
        .FV_WORD_W(W),
        .FV_WORDS (WORDS),
        .FV_MMX   (MMX)
    ) u_step (
        .i_clk  (clk),
        .i_t    (t),
        .i_digit(digit),
        .i_b    (b),
        .i_m    (m),
        .i_n0   (n0),
        .i_quot (quot),
        .i_ab   (ab),
        .i_qm   (qm)
    );

    initial begin
      logic [63:0] limit;
      void'($urandom(500 + kind));
      for (int step = 0; step < STEPS; step++) begin
        @(negedge clk);
        m = MW'({$urandom, $urandom});
        if (MMX) begin
          m[MW*W-1:WORDS*W] = '0;
          m[0] = 1'b1;
          n0 = W'(neg_inverse((2 * W)'(m)));
          b = (REG * W)'({$urandom, $urandom}) % (REG * W)'(m);
        end else begin
          m[2*W-1:0] = '1;
          n0 = W'($urandom);
          b = (REG * W)'({$urandom, $urandom}) % ((REG * W)'(1) << X_BITS);
        end
        if (step % 4 == 1) b = '0;
        limit = 64'(b) + 64'(m);
        t = (REG * W)'(64'({$urandom, $urandom}) % limit);
        if (step % 4 == 2) t = (REG * W)'(limit - 1);
        digit = (step % 3 == 0) ? W'($urandom % (1 << (W / 4))) : W'($urandom);
        if (step % 5 == 3) digit = '1;
        quot = (step % 7 == 4) ? '1 : W'($urandom);

        // Word products within their bounds, and every fourth set at its bound
        for (int column = 0; column < int'(WORDS) + 4; column++) begin
          logic [2*W-1:0] b_part;
          logic [2*W-1:0] m_part;
          b_part = (column < int'(REG)) ? (2 * W)'(b[column*W+:W]) : '0;
          m_part = (column < int'(MW)) ? (2 * W)'(m[column*W+:W]) : '0;
          ab[column] = (2 * W)'(digit) * b_part;
          qm[column] = (2 * W)'(quot) * m_part;
          if (step % 4 == 3) begin
            ab[column] = (digit < W'(1 << (W / 4))) ? (2 * W)'((1 << (W / 4)) - 1) * b_part
                                                     : (2 * W)'((1 << W) - 1) * b_part;
            qm[column] = (2 * W)'((1 << W) - 1) * m_part;
          end
        end
        @(posedge clk);
        #0;
        if (u_step.modulus_ok && u_step.operand_ok && u_step.product_ok && u_step.word_ok
            && u_step.exact_ok && u_step.low_ok && u_step.bound_ok && u_step.last_ok
            && u_step.result_ok) begin
          passed++;
        end else begin
          failed++;
          $error("row step %0d of kind %0d: inputs %0d %0d %0d words %0d exact %0d low %0d bound %0d %0d result %0d",
                 step, kind, u_step.modulus_ok, u_step.operand_ok, u_step.product_ok,
                 u_step.word_ok, u_step.exact_ok, u_step.low_ok, u_step.bound_ok,
                 u_step.last_ok, u_step.result_ok);
        end
      end
      finished++;
    end
  end

  // ---------------------------------------------------------------------------
  // Row sum bound, one column per cycle
  // ---------------------------------------------------------------------------
  // The carries are checked against the same comparisons made on whole
  // numbers, including rows whose T is not below B + M.
  localparam int unsigned SUM_ROWS = 300;

  for (genvar short_digit = 0; short_digit < 2; short_digit++) begin : g_sum
    typedef logic [127:0] big_t;

    logic           start = 1'b0;
    logic           last = 1'b0;
    logic [  W-1:0] t_word = '0;
    logic [  W-1:0] b_word = '0;
    logic [  W-1:0] m_word = '0;
    logic [  W-1:0] x_word = '0;
    logic [2*W-1:0] ab_word = '0;
    logic [2*W-1:0] qm_word = '0;

    fv_mont_sum #(
        .FV_WORD_W(W),
        .FV_SMALL (short_digit)
    ) u_sum (
        .i_clk  (clk),
        .i_start(start),
        .i_end  (last),
        .i_t    (t_word),
        .i_b    (b_word),
        .i_m    (m_word),
        .i_x    (x_word),
        .i_ab   (ab_word),
        .i_qm   (qm_word)
    );

    initial begin
      void'($urandom(700 + short_digit));
      for (int row = 0; row < int'(SUM_ROWS); row++) begin
        int unsigned words;
        int unsigned columns;
        big_t        b;
        big_t        m;
        big_t        t;
        big_t        x;
        big_t        total;
        big_t        limit;
        logic [W-1:0] digit;
        logic [W-1:0] quot;
        logic        below;
        logic        in_range;

        // Operands of one row
        words = 2 + row % 2;
        columns = words + 5;
        x = big_t'(1) << (W * (words + 2) + W / 4);
        m = big_t'({$urandom, $urandom}) & ((big_t'(1) << (W * (words + 2))) - 1);
        if (short_digit || row % 3 == 0) begin
          m[2*W-1:0] = '1;
          b = big_t'({$urandom, $urandom, $urandom}) % x;
        end else begin
          m = m & ((big_t'(1) << (W * words)) - 1) | 1;
          b = big_t'({$urandom, $urandom}) % m;
        end
        if (short_digit && row % 5 == 1) b = x - 1;
        t = big_t'({$urandom, $urandom, $urandom}) % (b + m);
        if (row % 4 == 2) t = b + m - 1;
        if (row % 9 == 5) t = b + m + big_t'($urandom % 300);
        digit = short_digit ? W'($urandom % (1 << (W / 4))) : W'($urandom);
        quot = W'($urandom);
        if (row % 4 == 3) begin
          digit = short_digit ? W'((1 << (W / 4)) - 1) : '1;
          quot = '1;
        end

        // Columns from the low word up, then the end marker
        total = t;
        for (int column = 0; column <= int'(columns); column++) begin
          @(negedge clk);
          start   = (column == 0);
          last    = (column == int'(columns));
          t_word  = W'(t >> (W * column));
          b_word  = W'(b >> (W * column));
          m_word  = W'(m >> (W * column));
          x_word  = short_digit ? W'(x >> (W * column)) : '0;
          ab_word = (2 * W)'(digit) * (2 * W)'(b_word);
          qm_word = (2 * W)'(quot) * (2 * W)'(m_word);
          total   = total + (big_t'(ab_word) << (W * column)) + (big_t'(qm_word) << (W * column));
        end
        @(negedge clk);
        start = 1'b0;
        last = 1'b0;
        @(posedge clk);
        #0;

        // Whole-number comparisons
        limit = short_digit ? 4 * x + (m << W) : (b + m) << W;
        below = total < limit;
        in_range = (t < b + m) && (!short_digit || (b < x));
        if (u_sum.closed && ((u_sum.sum_carry_r >= 0) == below)
            && ((u_sum.lower_carry_r >= 0) == (t < b + m))
            && (!short_digit || ((u_sum.upper_carry_r >= 0) == (b < x)))
            && (!in_range || below)) begin
          passed++;
        end else begin
          failed++;
          $error("row sum %0d of kind %0d: closed %0d carries %0d %0d %0d below %0d range %0d",
                 row, short_digit, u_sum.closed, u_sum.sum_carry_r, u_sum.lower_carry_r,
                 u_sum.upper_carry_r, below, in_range);
        end
      end
      finished++;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier against a·b four cycles earlier
  // ---------------------------------------------------------------------------
  logic [W-1:0] mul_a = '0;
  logic [W-1:0] mul_b = '0;

  fv_mul #(
      .FV_WORD_W(W)
  ) u_mul (
      .i_clk(clk),
      .i_a  (mul_a),
      .i_b  (mul_b)
  );

  initial begin
    void'($urandom(900));
    for (int step = 0; step < STEPS; step++) begin
      @(negedge clk);
      mul_a = (step < 256) ? W'(step) : W'($urandom);
      mul_b = (step < 256) ? ~W'(step) : W'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // Write queue with free words, reads and lane requests
  // ---------------------------------------------------------------------------
  localparam int unsigned WQ_ADDR_W = 6;
  localparam int unsigned WQ_CYCLES = 3000;

  logic                                wq_push = 1'b0;
  logic [WQ_ADDR_W-1:0]                wq_push_addr = '0;
  logic                                wq_push_bit = 1'b0;
  logic                                wq_reg_word = 1'b0;
  logic [          1:0]                wq_rd_valid = '0;
  logic [          1:0][WQ_ADDR_W-1:0] wq_rd_addr = '0;
  logic [          5:0]                wq_lane_valid = '0;
  logic [          5:0][WQ_ADDR_W-1:0] wq_lane_addr = '0;
  logic [WQ_ADDR_W-1:0]                wq_watch = '0;

  fv_mont_wq #(
      .FV_CHECK (0),
      .FV_ADDR_W(WQ_ADDR_W)
  ) u_wq (
      .i_clk         (clk),
      .i_push_any    (wq_push),
      .i_push_addr   (wq_push_addr),
      .i_push_bit    (wq_push_bit),
      .i_reg_word    (wq_reg_word),
      .i_push_lane   ('0),
      .i_restart     ('0),
      .i_restart_addr('0),
      .i_mark        (1'b0),
      .i_rd_on       ('0),
      .i_rd_stay     ('0),
      .i_rd_jump     ('0),
      .i_rd_jump_addr('0),
      .i_rd_any_valid(wq_rd_valid),
      .i_rd_any_addr (wq_rd_addr),
      .i_lane_valid  (wq_lane_valid),
      .i_lane_addr   (wq_lane_addr),
      .i_watch       (wq_watch)
  );

  // Port 0 often reads the bank of the oldest unwritten word of the followed
  // register, so that later words of the register find their banks free
  // while it waits
  initial begin
    void'($urandom(1100));
    wq_watch = WQ_ADDR_W'($urandom);
    for (int cycle = 0; cycle < WQ_CYCLES; cycle++) begin
      @(negedge clk);
      wq_push       = ($urandom % 2) != 0;
      wq_push_addr  = WQ_ADDR_W'($urandom);
      wq_push_bit   = 1'($urandom);
      wq_reg_word   = ($urandom % 6) == 0;

      wq_rd_valid   = 2'($urandom);
      wq_rd_addr[0] = wq_watch + u_wq.reg_out_r;
      wq_rd_addr[1] = WQ_ADDR_W'($urandom);

      for (int port = 0; port < 6; port++) begin
        wq_lane_valid[port] = ($urandom % 8) == 0;
        wq_lane_addr[port]  = WQ_ADDR_W'($urandom);
      end
    end
    @(negedge clk);
    wq_push     = 1'b0;
    wq_rd_valid = '0;
    repeat (20) @(negedge clk);
    if (u_wq.reg_out_r == '1) begin
      passed++;
    end else begin
      failed++;
      $error("write queue: only %0d words of the followed register written", u_wq.reg_out_r);
    end
    finished++;
  end

  // Watchdog and closing line
  initial begin
    repeat (RUNS * (CYCLES + 4) + 100) @(posedge clk);
    if (finished != int'(SHAPES) + 7) begin
      failed++;
      $error("watchdog: only %0d of %0d shapes finished", finished, SHAPES + 7);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "small-size array property failed");
    end
    $finish;
  end

endmodule
