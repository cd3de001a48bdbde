// =============================================================================
// tb_fv_qmgr.sv : random run of the queue-manager ordering harness
// =============================================================================

module tb_fv_qmgr;
  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned CYCLES = 120_000;
  localparam int unsigned WATCHDOG = CYCLES + 100;
  localparam int unsigned RESET_EVERY = 30_000;
  localparam int unsigned QUEUES = 2;

  logic                        clk;
  logic                        rst_n;
  int                          cyc;
  int                          passed;
  int                          failed;

  logic                        hold_decisions;
  logic      [NUM_THREADS-1:0] req;
  logic      [NUM_THREADS-1:0] finish;
  status_e   [NUM_THREADS-1:0] status;
  logic      [RING_SIZE_W-1:0] sq_size_0;
  logic      [RING_SIZE_W-1:0] sq_size_1;
  logic      [RING_SIZE_W-1:0] cq_size_0;
  logic      [RING_SIZE_W-1:0] cq_size_1;
  logic      [            7:0] weight_0;
  logic      [            7:0] weight_1;
  logic                        enable_wr;
  queue_id_t                   enable_q;
  logic                        enable_val;
  logic                        sq_tail_wr;
  queue_id_t                   sq_tail_q;
  ring_idx_t                   sq_tail_val;
  logic                        tag_wr;
  queue_id_t                   tag_q;
  logic                        cq_head_wr;
  queue_id_t                   cq_head_q;
  ring_idx_t                   cq_head_val;
  logic                        rec_ready;
  logic                        rec_done;
  logic      [            1:0] rec_resp;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ipk_qmgr_formal u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hold_decisions(hold_decisions),
      .i_req           (req),
      .i_finish        (finish),
      .i_status        (status),
      .i_sq_size_0     (sq_size_0),
      .i_sq_size_1     (sq_size_1),
      .i_cq_size_0     (cq_size_0),
      .i_cq_size_1     (cq_size_1),
      .i_weight_0      (weight_0),
      .i_weight_1      (weight_1),
      .i_enable_wr     (enable_wr),
      .i_enable_q      (enable_q),
      .i_enable_val    (enable_val),
      .i_sq_tail_wr    (sq_tail_wr),
      .i_sq_tail_q     (sq_tail_q),
      .i_sq_tail_val   (sq_tail_val),
      .i_tag_wr        (tag_wr),
      .i_tag_q         (tag_q),
      .i_cq_head_wr    (cq_head_wr),
      .i_cq_head_q     (cq_head_q),
      .i_cq_head_val   (cq_head_val),
      .i_rec_ready     (rec_ready),
      .i_rec_done      (rec_done),
      .i_rec_resp      (rec_resp)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge, from the state of the rising edge
  // before, so every rule of the harness holds at the next rising edge.
  // Writes that depend on an idle queue are kept out of cycles with an enable
  // write, which could end the idle state at that edge.
  function automatic status_e pick_status();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 70) return ST_OK;
    if (roll < 85) return ST_OPERAND_RANGE;
    if (roll < 93) return ST_FAULT;
    if (roll < 97) return ST_MALFORMED;
    return ST_DMA_ERROR;
  endfunction

  // A thread asks again only some cycles after its last job was handed
  // over, as the real thread does while it clears its partition.
  int unsigned quiet[NUM_THREADS];

  always @(negedge clk) begin
    int unsigned action;
    int unsigned queue;
    int unsigned unread;

    hold_decisions <= $urandom_range(19) == 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!rst_n || u_harness.holding_r[t]) begin
        quiet[t] = 4;
      end else if (quiet[t] != 0) begin
        quiet[t]--;
      end
      req[t]    <= (quiet[t] == 0) && ($urandom_range(3) != 0);
      finish[t] <= $urandom_range(4) == 0;
      status[t] <= pick_status();
    end

    // Queue setup, one kind of write a cycle
    enable_wr <= 1'b0;
    tag_wr    <= 1'b0;
    action = $urandom_range(99);
    queue  = $urandom_range(QUEUES - 1);
    if (action < 4) begin
      enable_wr  <= 1'b1;
      enable_q   <= queue_id_t'(queue);
      enable_val <= $urandom_range(3) != 0;
    end else if (action < 14 && u_harness.q_idle == 2'b11) begin
      sq_size_0 <= RING_SIZE_W'($urandom_range(4, 2));
      sq_size_1 <= RING_SIZE_W'($urandom_range(4, 2));
      cq_size_0 <= RING_SIZE_W'($urandom_range(4, 2));
      cq_size_1 <= RING_SIZE_W'($urandom_range(4, 2));
      weight_0  <= 8'($urandom_range(3, 1));
      weight_1  <= 8'($urandom_range(3, 1));
    end else if (action < 16 && u_harness.q_idle[queue]) begin
      tag_wr <= 1'b1;
      tag_q  <= queue_id_t'(queue);
    end

    // Ring pointers, against the sizes in force. The host acknowledges only
    // records it has received, so the CQ head moves towards the tail.
    queue = $urandom_range(QUEUES - 1);
    sq_tail_wr  <= (action >= 14) && ($urandom_range(5) == 0);
    sq_tail_q   <= queue_id_t'(queue);
    sq_tail_val <= ring_idx_t'($urandom_range(int'(u_harness.sq_size[queue]) - 1));
    queue = $urandom_range(QUEUES - 1);
    unread = (int'(u_harness.cq_tail[queue]) + int'(u_harness.cq_size[queue])
              - int'(u_harness.cq_head[queue])) % int'(u_harness.cq_size[queue]);
    cq_head_wr <= (action >= 14) && ($urandom_range(5) == 0);
    cq_head_q <= queue_id_t'(queue);
    cq_head_val <= ring_idx_t'((int'(u_harness.cq_head[queue]) + $urandom_range(
        unread
    )) % int'(u_harness.cq_size[queue]));

    // Record channel
    rec_ready <= $urandom_range(2) != 0;
    rec_done <= u_harness.rec_out_r && ($urandom_range(2) == 0);
    rec_resp <= ($urandom_range(24) == 0) ? 2'b10 : 2'b00;
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int grants;
  int records;
  int full;
  int queue_errors;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      if (u_harness.reserve_valid) grants <= grants + 1;
      if (u_harness.rec_valid && rec_ready) records <= records + 1;
      if (u_harness.count_r[0] == 3'd2 || u_harness.count_r[1] == 3'd2) full <= full + 1;
      if (u_harness.q_state[0] == QS_ERROR || u_harness.q_state[1] == QS_ERROR) begin
        queue_errors <= queue_errors + 1;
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
    cyc            = 0;
    passed         = 0;
    failed         = 0;
    grants         = 0;
    records        = 0;
    full           = 0;
    queue_errors   = 0;
    hold_decisions = 1'b0;
    req            = '0;
    finish         = '0;
    status         = {NUM_THREADS{ST_OK}};
    sq_size_0      = RING_SIZE_W'(4);
    sq_size_1      = RING_SIZE_W'(3);
    cq_size_0      = RING_SIZE_W'(2);
    cq_size_1      = RING_SIZE_W'(4);
    weight_0       = 8'd2;
    weight_1       = 8'd1;
    enable_wr      = 1'b0;
    enable_q       = '0;
    enable_val     = 1'b0;
    sq_tail_wr     = 1'b0;
    sq_tail_q      = '0;
    sq_tail_val    = '0;
    tag_wr         = 1'b0;
    tag_q          = '0;
    cq_head_wr     = 1'b0;
    cq_head_q      = '0;
    cq_head_val    = '0;
    rec_ready      = 1'b0;
    rec_done       = 1'b0;
    rec_resp       = 2'b00;
    rst_n          = 1'b0;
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
    $display("grants %0d, records %0d, cycles with a full buffer %0d, with a queue error %0d",
             grants, records, full, queue_errors);
    check(grants > 100, "too few grants");
    check(records > 100, "too few records");
    check(full != 0, "no completion buffer was full");
    check(queue_errors != 0, "no queue error");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "harness not exercised");
    $finish;
  end

endmodule
