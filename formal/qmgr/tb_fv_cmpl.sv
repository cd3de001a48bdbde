// =============================================================================
// tb_fv_cmpl.sv : random run of the completion acknowledgement harness
// =============================================================================

module tb_fv_cmpl;
  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned WATCHDOG = CYCLES + 100;
  localparam int unsigned RESET_EVERY = 40_000;
  localparam int unsigned QUEUES = 2;

  logic                        clk;
  logic                        rst_n;
  int                          cyc;
  int                          passed;
  int                          failed;

  logic                        reserve_valid;
  queue_id_t                   reserve_q;
  logic                        reserve_thread;
  logic      [     QUEUES-1:0] ring_reset;
  logic      [NUM_THREADS-1:0] finish;
  status_e   [NUM_THREADS-1:0] status;
  logic                        rec_ready;
  logic                        rec_done;
  logic      [            1:0] rec_resp;
  logic      [RING_SIZE_W-1:0] cq_size_0;
  logic      [RING_SIZE_W-1:0] cq_size_1;
  logic      [RING_SIZE_W-1:0] irq_count_0;
  logic      [RING_SIZE_W-1:0] irq_count_1;
  logic      [           23:0] irq_timer_0;
  logic      [           23:0] irq_timer_1;
  logic                        cq_head_wr;
  queue_id_t                   cq_head_q;
  ring_idx_t                   cq_head_val;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ipk_cmpl_formal u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reserve_valid (reserve_valid),
      .i_reserve_q     (reserve_q),
      .i_reserve_thread(reserve_thread),
      .i_ring_reset    (ring_reset),
      .i_finish        (finish),
      .i_status        (status),
      .i_rec_ready     (rec_ready),
      .i_rec_done      (rec_done),
      .i_rec_resp      (rec_resp),
      .i_cq_size_0     (cq_size_0),
      .i_cq_size_1     (cq_size_1),
      .i_irq_count_0   (irq_count_0),
      .i_irq_count_1   (irq_count_1),
      .i_irq_timer_0   (irq_timer_0),
      .i_irq_timer_1   (irq_timer_1),
      .i_cq_head_wr    (cq_head_wr),
      .i_cq_head_q     (cq_head_q),
      .i_cq_head_val   (cq_head_val)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge, from the harness state of the rising
  // edge before, so every rule of the harness holds at the next rising edge.
  // The driver acknowledges up to one past the issued or failed record in
  // about half of its CQ_HEAD writes, as a driver polling the phase would.
  function automatic status_e pick_status();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 80) return ST_OK;
    if (roll < 90) return ST_OPERAND_RANGE;
    if (roll < 95) return ST_FAULT;
    if (roll < 98) return ST_MALFORMED;
    return ST_DMA_ERROR;
  endfunction

  always @(negedge clk) begin
    int unsigned queue;
    int unsigned thread;
    int unsigned size;
    int unsigned step;
    bit          go;
    bit          reset_now;

    // Ring resets, with a new size in the cycle after
    queue = $urandom_range(QUEUES - 1);
    go = $urandom_range(299) == 0;
    reset_now = go && (u_harness.ring_reset_r == '0) && (ring_reset == '0)
              && !u_harness.q_inflight[queue];
    ring_reset <= '0;
    if (reset_now) ring_reset[queue] <= 1'b1;
    if (ring_reset[0]) cq_size_0 <= RING_SIZE_W'($urandom_range(4, 2));
    if (ring_reset[1]) cq_size_1 <= RING_SIZE_W'($urandom_range(4, 2));

    // Reservations to a free thread
    thread = $urandom_range(NUM_THREADS - 1);
    queue = $urandom_range(QUEUES - 1);
    go = $urandom_range(1) == 0;
    reserve_valid <= go && !reset_now && u_harness.room[queue] && !u_harness.holding_r[thread];
    reserve_q <= queue_id_t'(queue);
    reserve_thread <= thread[0];

    // Hand-overs
    for (int t = 0; t < NUM_THREADS; t++) begin
      finish[t] <= $urandom_range(3) == 0;
      status[t] <= pick_status();
    end

    // Record channel, answered after a random delay
    rec_ready <= $urandom_range(2) != 0;
    go = $urandom_range(3) == 0;
    rec_done <= go && (u_harness.issued_r != '0);
    step = $urandom_range(59);
    rec_resp <= (step == 0) ? RESP_SLVERR : (step == 1) ? RESP_DECERR : RESP_OKAY;

    // Interrupt settings
    if ($urandom_range(499) == 0) begin
      irq_count_0 <= RING_SIZE_W'($urandom_range(3));
      irq_count_1 <= RING_SIZE_W'($urandom_range(3));
      irq_timer_0 <= 24'($urandom_range(40));
      irq_timer_1 <= 24'($urandom_range(40));
    end

    // CQ_HEAD writes within the legal range
    queue = $urandom_range(QUEUES - 1);
    size  = int'(u_harness.cq_size[queue]);
    step  = $urandom_range(int'(u_harness.reach[queue]));
    if ($urandom_range(1) == 0) step = int'(u_harness.reach[queue]);
    cq_head_wr  <= $urandom_range(3) == 0;
    cq_head_q   <= queue_id_t'(queue);
    cq_head_val <= ring_idx_t'((int'(u_harness.head_r[queue]) + step) % size);
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int records;
  int early_issued;
  int early_failed;
  int early_same_cycle;
  int failures;
  int count_irqs;
  int timer_irqs;
  int ahead_room;
  int ring_resets;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      if (u_harness.issue) records <= records + 1;
      if (u_harness.failed != '0) failures <= failures + 1;
      if (u_harness.ring_reset_r != '0) ring_resets <= ring_resets + 1;
      for (int q = 0; q < QUEUES; q++) begin
        if (u_harness.head_hit[q] && u_harness.ack_open[q]) begin
          if (u_harness.failed_r[q]) early_failed <= early_failed + 1;
          else if (u_harness.written[q] || u_harness.failed[q]) begin
            early_same_cycle <= early_same_cycle + 1;
          end else early_issued <= early_issued + 1;
        end
        if (u_harness.irq[q] && u_harness.count_irq_r[q]) count_irqs <= count_irqs + 1;
        if (u_harness.irq[q] && u_harness.timer_irq_r[q] && !u_harness.count_irq_r[q]) begin
          timer_irqs <= timer_irqs + 1;
        end
        if (u_harness.ahead_r[q] && u_harness.reserve[q]) ahead_room <= ahead_room + 1;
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
    records          = 0;
    early_issued     = 0;
    early_failed     = 0;
    early_same_cycle = 0;
    failures         = 0;
    count_irqs       = 0;
    timer_irqs       = 0;
    ahead_room       = 0;
    ring_resets      = 0;
    reserve_valid    = 1'b0;
    reserve_q        = '0;
    reserve_thread   = 1'b0;
    ring_reset       = '0;
    finish           = '0;
    status           = {NUM_THREADS{ST_OK}};
    rec_ready        = 1'b0;
    rec_done         = 1'b0;
    rec_resp         = RESP_OKAY;
    cq_size_0        = RING_SIZE_W'(2);
    cq_size_1        = RING_SIZE_W'(3);
    irq_count_0      = RING_SIZE_W'(1);
    irq_count_1      = RING_SIZE_W'(2);
    irq_timer_0      = 24'd12;
    irq_timer_1      = 24'd0;
    cq_head_wr       = 1'b0;
    cq_head_q        = '0;
    cq_head_val      = '0;
    rst_n            = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    while (cyc < CYCLES) begin
      @(posedge clk);
      if (cyc % RESET_EVERY == RESET_EVERY - 1) begin
        @(negedge clk) rst_n = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk) rst_n = 1'b1;
      end
    end
    $display("records %0d, write failures %0d, ring resets %0d", records, failures, ring_resets);
    $display(
        "early acknowledgements: %0d of issued records, %0d in the response cycle, %0d of failed records",
        early_issued, early_same_cycle, early_failed);
    $display(
        "interrupt cycles by count %0d, by timer %0d, reservations after an early acknowledgement %0d",
        count_irqs, timer_irqs, ahead_room);
    check(records > 1000, "too few records");
    check(early_issued > 100, "too few early acknowledgements of issued records");
    check(early_same_cycle > 10, "too few early acknowledgements in the response cycle");
    check(early_failed > 5, "too few early acknowledgements of failed records");
    check(count_irqs > 100, "too few interrupt cycles by count");
    check(timer_irqs > 100, "too few interrupt cycles by timer");
    check(ahead_room > 10, "too few reservations after an early acknowledgement");
    check(ring_resets > 10, "too few ring resets");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "harness not exercised");
    $finish;
  end

endmodule
