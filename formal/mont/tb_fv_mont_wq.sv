// =============================================================================
// tb_fv_mont_wq.sv : random run of the write queue stream harness
// =============================================================================

module tb_fv_mont_wq;
  import ipk_pkg::OPMEM_BANK_W;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned RUN_MIN = 4;
  localparam int unsigned SEG_MIN = 5;
  localparam int unsigned STAY_MAX = 6;
  localparam int unsigned ADDR_W = OPMEM_BANK_W + 4;

  typedef logic [OPMEM_BANK_W-1:0] bank_t;

  logic clk;
  int   cyc;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus, legal by the harness rules
  // ---------------------------------------------------------------------------
  // Each harness gets its own inputs, chosen from its own stream state so that
  // no rule of the harness is broken.
  typedef struct {
    logic [1:0]             push_lane;
    logic [1:0]             push_jump;
    bank_t [1:0]            push_bank;
    logic [1:0]             rd_on;
    logic                   rd_stay;
    logic                   rd_jump;
    bank_t [1:0]            rd_bank;
    logic [5:0]             lane_valid;
    logic [5:0][ADDR_W-1:0] lane_addr;
    logic                   mark;
  } drive_t;

  drive_t room_in;
  drive_t dest_in;
  logic   [1:0] room_started;
  logic   [1:0] dest_started;
  logic         room_pushed;
  logic         dest_pushed;

  // A pair reads nothing before its first segment starts, and the first word
  // of lane 0 starts a register, so that no bank is unknown.
  `define FV_DRIVE(HARNESS, IN, STARTED, PUSHED) \
    begin \
      logic pair; \
      pair = HARNESS.phase_r; \
      IN.rd_on = 2'($urandom); \
      IN.rd_bank[0] = bank_t'($urandom); \
      IN.rd_bank[1] = bank_t'($urandom); \
      IN.rd_jump = ($urandom_range(5) == 0) && HARNESS.rd_jump_legal; \
      IN.rd_stay = !IN.rd_jump && HARNESS.rd_stay_legal \
                && (HARNESS.rd_stay_needed || ($urandom_range(1) == 0)); \
      IN.push_lane[0] = ($urandom_range(3) != 0); \
      IN.push_lane[1] = ($urandom_range(1) == 0); \
      IN.push_jump[0] = ($urandom_range(4) == 0) && (HARNESS.push_run_r >= 4'(RUN_MIN)); \
      IN.push_jump[1] = 1'b0; \
      if (!HARNESS.rst_n) begin \
        STARTED = '0; \
        PUSHED = 1'b0; \
      end \
      if (!STARTED[pair]) begin \
        IN.rd_jump = HARNESS.rd_jump_legal; \
        IN.rd_stay = 1'b0; \
        if (!IN.rd_jump) begin \
          IN.rd_on = '0; \
        end \
        STARTED[pair] = IN.rd_jump && HARNESS.rst_n; \
      end \
      if (!PUSHED) begin \
        IN.push_jump[0] = 1'b1; \
        PUSHED = IN.push_lane[0] && HARNESS.rst_n && !HARNESS.push_last_r; \
      end \
      IN.push_bank[0] = bank_t'($urandom); \
      IN.push_bank[1] = bank_t'($urandom); \
      if (IN.push_bank[1] == HARNESS.push_bank_r[0]) begin \
        IN.push_bank[1] = IN.push_bank[1] + bank_t'(1); \
      end \
      IN.lane_valid = 6'($urandom); \
      for (int port = 0; port < 6; port++) begin \
        IN.lane_addr[port] = ADDR_W'($urandom); \
      end \
      IN.mark = ($urandom_range(7) == 0); \
    end

  // ---------------------------------------------------------------------------
  // Harnesses
  // ---------------------------------------------------------------------------
  `define FV_HARNESS(NAME, CHECK, IN) \
    fv_mont_wq_room #( \
        .FV_CHECK   (CHECK), \
        .FV_ADDR_W  (ADDR_W), \
        .FV_RUN_MIN (RUN_MIN), \
        .FV_SEG_MIN (SEG_MIN), \
        .FV_STAY_MAX(STAY_MAX) \
    ) NAME ( \
        .i_clk         (clk), \
        .i_push_any    (1'b0), \
        .i_push_addr   ('0), \
        .i_rd_any_valid('0), \
        .i_rd_any_addr ('0), \
        .i_push_lane   (IN.push_lane), \
        .i_push_jump   (IN.push_jump), \
        .i_push_bank   (IN.push_bank), \
        .i_rd_on       (IN.rd_on), \
        .i_rd_stay     (IN.rd_stay), \
        .i_rd_jump     (IN.rd_jump), \
        .i_rd_bank     (IN.rd_bank), \
        .i_lane_valid  (IN.lane_valid), \
        .i_lane_addr   (IN.lane_addr), \
        .i_watch       ('0), \
        .i_mark        (IN.mark) \
    );

  `FV_HARNESS(u_room, 1, room_in)
  `FV_HARNESS(u_dest, 3, dest_in)

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int room_peak;
  int room_over;
  int dest_writes;
  int dest_wrong;

  always @(negedge clk) begin
    `FV_DRIVE(u_room, room_in, room_started, room_pushed)
    `FV_DRIVE(u_dest, dest_in, dest_started, dest_pushed)
    // A word that would find the order queue full is held back, as the
    // harness assumes
    if (u_dest.u_wq.valid_r[7] && !u_dest.wr_valid) begin
      dest_in.push_lane[0] = 1'b0;
    end
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (u_room.rst_n) begin
      if (u_room.occupancy > room_peak) begin
        room_peak <= u_room.occupancy;
      end
      if (u_room.overflow) begin
        room_over <= room_over + 1;
      end
    end
    if (u_dest.rst_n && u_dest.dest_write) begin
      dest_writes <= dest_writes + 1;
      if (u_dest.wr_data[2:0] != u_dest.dest_out_r[2:0]) begin
        dest_wrong <= dest_wrong + 1;
      end
    end
  end

  task automatic report(string name, bit ok, string detail);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    $display("  %s", detail);
  endtask

  initial begin
    cyc         = 0;
    passed      = 0;
    failed      = 0;
    room_peak   = 0;
    room_over   = 0;
    dest_writes = 0;
    dest_wrong  = 0;
    wait (cyc == CYCLES);
    report("room", (room_over == 0) && (dest_writes != 0), $sformatf("largest occupancy %0d, overflows %0d",
                                                                  room_peak, room_over));
    report("dest_order", dest_wrong == 0, $sformatf("%0d words of followed registers, %0d out of order",
                                                    dest_writes, dest_wrong));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
