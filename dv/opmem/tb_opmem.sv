// =============================================================================
// tb_opmem.sv : operand memory partition bench with a reference model
// =============================================================================

module tb_opmem;

  import ipk_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned CLEAR_CYCLES = OPMEM_WORDS / OPMEM_BANKS;
  localparam int unsigned ROW_W = OPMEM_AW - OPMEM_BANK_W;
  localparam int unsigned CELL_W = WORD_W + 1;

  // Requesters in priority order, as the model sees them
  localparam int unsigned M_ARR_WR = 0;
  localparam int unsigned M_ARR_RD = 1;
  localparam int unsigned M_HELD = M_ARR_RD + ARR_RD_PORTS;
  localparam int unsigned M_ALU_WR = M_HELD + ALU_WR_PORTS;
  localparam int unsigned M_ALU_RD = M_ALU_WR + ALU_WR_PORTS;
  localparam int unsigned M_TP = M_ALU_RD + ALU_RD_PORTS;
  localparam int unsigned M_REQS = M_TP + 1;

  // Read ports of the model: array, ALU, thread
  localparam int unsigned P_ARR = 0;
  localparam int unsigned P_ALU = P_ARR + ARR_RD_PORTS;
  localparam int unsigned P_TP = P_ALU + ALU_RD_PORTS;
  localparam int unsigned P_PORTS = P_TP + 1;

  typedef logic [CELL_W-1:0] cell_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                           clear;
  logic                           clear_busy;
  logic        [ARR_RD_PORTS-1:0] arr_rd_valid;
  opaddr_t     [ARR_RD_PORTS-1:0] arr_rd_addr;
  word_t       [ARR_RD_PORTS-1:0] arr_rd_data;
  logic                           arr_wr_valid;
  opaddr_t                        arr_wr_addr;
  word_t                          arr_wr_data;
  logic        [ALU_RD_PORTS-1:0] alu_rd_valid;
  opaddr_t     [ALU_RD_PORTS-1:0] alu_rd_addr;
  logic        [ALU_RD_PORTS-1:0] alu_rd_grant;
  word_t       [ALU_RD_PORTS-1:0] alu_rd_data;
  logic        [ALU_WR_PORTS-1:0] alu_wr_valid;
  opaddr_t     [ALU_WR_PORTS-1:0] alu_wr_addr;
  word_t       [ALU_WR_PORTS-1:0] alu_wr_data;
  logic        [ALU_WR_PORTS-1:0] alu_wr_grant;
  logic                           tp_valid;
  logic                           tp_ready;
  logic                           tp_we;
  opaddr_t                        tp_addr;
  word_t                          tp_wdata;
  logic                           tp_rvalid;
  word_t                          tp_rdata;
  logic                           perr;
  opmem_perr_t                    perr_port;

  ipk_opmem u_opmem (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .o_clear_busy  (clear_busy),
      .i_arr_rd_valid(arr_rd_valid),
      .i_arr_rd_addr (arr_rd_addr),
      .o_arr_rd_data (arr_rd_data),
      .i_arr_wr_valid(arr_wr_valid),
      .i_arr_wr_addr (arr_wr_addr),
      .i_arr_wr_data (arr_wr_data),
      .i_alu_rd_valid(alu_rd_valid),
      .i_alu_rd_addr (alu_rd_addr),
      .o_alu_rd_grant(alu_rd_grant),
      .o_alu_rd_data (alu_rd_data),
      .i_alu_wr_valid(alu_wr_valid),
      .i_alu_wr_addr (alu_wr_addr),
      .i_alu_wr_data (alu_wr_data),
      .o_alu_wr_grant(alu_wr_grant),
      .i_tp_valid    (tp_valid),
      .o_tp_ready    (tp_ready),
      .i_tp_we       (tp_we),
      .i_tp_addr     (tp_addr),
      .i_tp_wdata    (tp_wdata),
      .o_tp_rvalid   (tp_rvalid),
      .o_tp_rdata    (tp_rdata),
      .o_perr        (perr),
      .o_perr_port   (perr_port)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  int unsigned grant_count[M_REQS];
  int unsigned conflict_count[M_REQS];
  int unsigned perr_seen = 0;
  int unsigned held_takes = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: bench did not finish in %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic void report(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Holds every word with its injected bit flips, predicts each grant from
  // the priority order, and checks read data, parity reports and the sweep.
  word_t       shadow             [OPMEM_WORDS];
  cell_t       flips              [OPMEM_WORDS];
  int unsigned clear_left = 0;
  logic        model_on = 1'b0;

  logic        pipe1_valid        [    P_PORTS];
  word_t       pipe1_data         [    P_PORTS];
  logic        pipe1_bad          [    P_PORTS];
  logic        pipe2_valid        [    P_PORTS];
  word_t       pipe2_data         [    P_PORTS];
  logic        pipe2_bad          [    P_PORTS];
  logic        perr_due = 1'b0;
  logic        held_valid         [ALU_WR_PORTS] = '{default: 1'b0};
  word_t       held_flip          [ALU_WR_PORTS] = '{default: '0};
  opaddr_t     held_addr          [ALU_WR_PORTS];
  opmem_perr_t perr_port_due = '0;

  function automatic logic [OPMEM_BANK_W-1:0] bank_of(input opaddr_t addr);
    return addr[OPMEM_BANK_W-1:0];
  endfunction

  always @(posedge clk) begin
    logic        valid    [     M_REQS];
    logic        we       [     M_REQS];
    opaddr_t     addr     [     M_REQS];
    word_t       data     [     M_REQS];
    logic        grant    [     M_REQS];
    logic        taken    [OPMEM_BANKS];
    logic        taken_other[OPMEM_BANKS];
    logic        take     [ALU_WR_PORTS];
    logic        blocked;
    logic        busy;
    int          port;
    logic        any_bad;
    opmem_perr_t bad_port;

    for (int req = 0; req < M_REQS; req++) begin
      valid[req] = 1'b0;
      we[req]    = 1'b0;
      addr[req]  = '0;
      data[req]  = '0;
    end
    valid[M_ARR_WR] = arr_wr_valid;
    we[M_ARR_WR]    = 1'b1;
    addr[M_ARR_WR]  = arr_wr_addr;
    data[M_ARR_WR]  = arr_wr_data;
    for (int index = 0; index < ARR_RD_PORTS; index++) begin
      valid[M_ARR_RD+index] = arr_rd_valid[index];
      addr[M_ARR_RD+index]  = arr_rd_addr[index];
    end
    for (int index = 0; index < ALU_WR_PORTS; index++) begin
      valid[M_HELD+index] = held_valid[index];
      we[M_HELD+index]    = 1'b1;
      addr[M_HELD+index]  = held_addr[index];
    end
    for (int index = 0; index < ALU_WR_PORTS; index++) begin
      valid[M_ALU_WR+index] = alu_wr_valid[index];
      we[M_ALU_WR+index]    = 1'b1;
      addr[M_ALU_WR+index]  = alu_wr_addr[index];
      data[M_ALU_WR+index]  = alu_wr_data[index];
    end
    for (int index = 0; index < ALU_RD_PORTS; index++) begin
      valid[M_ALU_RD+index] = alu_rd_valid[index];
      addr[M_ALU_RD+index]  = alu_rd_addr[index];
    end
    valid[M_TP] = tp_valid;
    we[M_TP]    = tp_we;
    addr[M_TP]  = tp_addr;
    data[M_TP]  = tp_wdata;

    busy = !rst_n || clear_left != 0;
    for (int bank = 0; bank < OPMEM_BANKS; bank++) begin
      taken[bank]       = busy;
      taken_other[bank] = busy;
    end

    // ALU reads of one word share their bank's read
    for (int req = 0; req < M_REQS; req++) begin
      blocked = taken[bank_of(addr[req])];
      if (req >= M_ALU_RD && req < M_TP) begin
        blocked = taken_other[bank_of(addr[req])];
        for (int other = M_ALU_RD; other < req; other++) begin
          if (valid[other] && bank_of(addr[other]) == bank_of(addr[req]) &&
              addr[other] != addr[req]) begin
            blocked = 1'b1;
          end
        end
      end
      grant[req] = valid[req] && !blocked;
      if (valid[req] && blocked && !busy) conflict_count[req]++;
      if (req == M_TP && model_on && tp_ready !== !blocked) begin
        report($sformatf("thread ready %0d, model %0d", tp_ready, !blocked));
      end
      if (valid[req]) begin
        taken[bank_of(addr[req])] = 1'b1;
        if (req < M_ALU_RD || req >= M_TP) taken_other[bank_of(addr[req])] = 1'b1;
      end
      if (grant[req]) grant_count[req]++;
    end

    // An ALU write refused its bank goes to its port's holding register
    for (int index = 0; index < ALU_WR_PORTS; index++) begin
      take[index] = valid[M_ALU_WR+index] && !grant[M_ALU_WR+index] && !held_valid[index] && !busy;
      for (int other = 0; other < ALU_WR_PORTS; other++) begin
        if (other != index && held_valid[other] &&
            bank_of(held_addr[other]) == bank_of(addr[M_ALU_WR+index])) begin
          take[index] = 1'b0;
        end
      end
    end

    if (model_on) begin
      if (clear_busy !== busy) report($sformatf("clear busy %0d, model %0d", clear_busy, busy));
      for (int index = 0; index < ALU_RD_PORTS; index++) begin
        if (alu_rd_grant[index] !== grant[M_ALU_RD+index]) begin
          report(
              $sformatf(
              "ALU read %0d grant %0d, model %0d", index, alu_rd_grant[index], grant[M_ALU_RD+index]
              ));
        end
      end
      for (int index = 0; index < ALU_WR_PORTS; index++) begin
        if (alu_wr_grant[index] !== (grant[M_ALU_WR+index] || take[index])) begin
          report($sformatf(
                 "ALU write %0d grant %0d, model %0d",
                 index,
                 alu_wr_grant[index],
                 grant[M_ALU_WR+index] || take[index]
                 ));
        end
      end

      // Read data returned this cycle
      for (int index = 0; index < ARR_RD_PORTS; index++) begin
        if (pipe2_valid[P_ARR+index] && arr_rd_data[index] !== pipe2_data[P_ARR+index]) begin
          report(
              $sformatf(
              "array read %0d data %h, model %h", index, arr_rd_data[index], pipe2_data[P_ARR+index]
              ));
        end
      end
      for (int index = 0; index < ALU_RD_PORTS; index++) begin
        if (pipe2_valid[P_ALU+index] && alu_rd_data[index] !== pipe2_data[P_ALU+index]) begin
          report(
              $sformatf(
              "ALU read %0d data %h, model %h", index, alu_rd_data[index], pipe2_data[P_ALU+index]
              ));
        end
      end
      if (tp_rvalid !== pipe2_valid[P_TP]) begin
        report($sformatf("thread rvalid %0d, model %0d", tp_rvalid, pipe2_valid[P_TP]));
      end
      if (pipe2_valid[P_TP] && tp_rdata !== pipe2_data[P_TP]) begin
        report($sformatf("thread read data %h, model %h", tp_rdata, pipe2_data[P_TP]));
      end
      if (perr !== perr_due || (perr_due && perr_port !== perr_port_due)) begin
        report($sformatf(
               "parity report %0d/%b, model %0d/%b", perr, perr_port, perr_due, perr_port_due));
      end
    end
    if (perr) perr_seen++;

    // Parity report for the data shown this cycle
    any_bad  = 1'b0;
    bad_port = '0;
    for (port = 0; port < P_PORTS; port++) begin
      if (pipe2_valid[port] && pipe2_bad[port]) begin
        any_bad = 1'b1;
        if (port < P_ALU) bad_port.array = 1'b1;
        else if (port < P_TP) bad_port.alu = 1'b1;
        else bad_port.thread = 1'b1;
      end
    end
    // A held word changed by the bench is caught as it is written back
    for (int index = 0; index < ALU_WR_PORTS; index++) begin
      if (grant[M_HELD+index] && ^held_flip[index]) begin
        any_bad      = 1'b1;
        bad_port.alu = 1'b1;
      end
    end
    perr_due      = rst_n && any_bad;
    perr_port_due = rst_n ? bad_port : '0;

    // Advance the read pipeline
    for (port = 0; port < P_PORTS; port++) begin
      pipe2_valid[port] = rst_n && pipe1_valid[port];
      pipe2_data[port]  = pipe1_data[port];
      pipe2_bad[port]   = pipe1_bad[port];
      pipe1_valid[port] = 1'b0;
    end
    for (int req = 0; req < M_REQS; req++) begin
      if (grant[req] && !we[req]) begin
        if (req == M_TP) port = P_TP;
        else if (req >= M_ALU_RD) port = P_ALU + req - M_ALU_RD;
        else port = P_ARR + req - M_ARR_RD;
        pipe1_valid[port] = rst_n;
        pipe1_data[port]  = shadow[addr[req]] ^ flips[addr[req]][WORD_W-1:0];
        pipe1_bad[port]   = ^flips[addr[req]];
      end
    end
    // A held word counts as written when it is taken
    for (int req = 0; req < M_REQS; req++) begin
      if (grant[req] && we[req] && !(req >= M_HELD && req < M_ALU_WR)) begin
        shadow[addr[req]] = data[req];
        flips[addr[req]]  = '0;
      end
    end
    for (int index = 0; index < ALU_WR_PORTS; index++) begin
      if (take[index]) begin
        held_takes++;
        shadow[addr[M_ALU_WR+index]] = data[M_ALU_WR+index];
        flips[addr[M_ALU_WR+index]]  = '0;
        held_valid[index]            = 1'b1;
        held_addr[index]             = addr[M_ALU_WR+index];
      end else if (grant[M_HELD+index] ||
                   (valid[M_ARR_WR] && addr[M_ARR_WR] == held_addr[index])) begin
        // The word keeps the parity it had at the ALU port
        if (grant[M_HELD+index]) flips[held_addr[index]] = {1'b0, held_flip[index]};
        held_valid[index] = 1'b0;
        held_flip[index]  = '0;
      end
      if (!rst_n || clear) held_valid[index] = 1'b0;
    end

    // Sweep
    if (!rst_n || clear) begin
      clear_left = CLEAR_CYCLES;
      for (int word = 0; word < OPMEM_WORDS; word++) begin
        shadow[word] = '0;
        flips[word]  = '0;
      end
    end else if (clear_left != 0) begin
      clear_left--;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned traffic_level = 0;
  int unsigned hot_banks = OPMEM_BANKS;

  function automatic opaddr_t random_addr();
    logic [ROW_W-1:0] row;
    logic [OPMEM_BANK_W-1:0] bank;
    row  = ROW_W'($urandom);
    bank = OPMEM_BANK_W'($urandom_range(hot_banks - 1));
    return {row, bank};
  endfunction

  task automatic idle_ports();
    arr_rd_valid = '0;
    arr_wr_valid = 1'b0;
    alu_rd_valid = '0;
    alu_wr_valid = '0;
    tp_valid     = 1'b0;
    tp_we        = 1'b0;
  endtask

  // Random requests on every port; the array's accesses keep distinct banks
  // and stop while a sweep runs, as the array unit guarantees.
  always @(negedge clk) begin
    if (traffic_level != 0) begin
      idle_ports();
      for (int index = 0; index < ARR_RD_PORTS; index++) begin
        arr_rd_addr[index]  = random_addr();
        arr_rd_valid[index] = !clear_busy && $urandom_range(99) < traffic_level;
      end
      if (arr_rd_valid[1] && bank_of(
              arr_rd_addr[1]
          ) == bank_of(
              arr_rd_addr[0]
          ) && arr_rd_valid[0]) begin
        arr_rd_valid[1] = 1'b0;
      end
      arr_wr_addr  = random_addr();
      arr_wr_data  = {$urandom, $urandom};
      arr_wr_valid = !clear_busy && $urandom_range(99) < traffic_level;
      for (int index = 0; index < ARR_RD_PORTS; index++) begin
        if (arr_rd_valid[index] && bank_of(arr_rd_addr[index]) == bank_of(arr_wr_addr)) begin
          arr_wr_valid = 1'b0;
        end
      end
      for (int index = 0; index < ALU_RD_PORTS; index++) begin
        alu_rd_addr[index]  = random_addr();
        alu_rd_valid[index] = $urandom_range(99) < traffic_level;
      end
      alu_wr_addr[0]  = random_addr();
      alu_wr_addr[1]  = {ROW_W'($urandom), bank_of(alu_wr_addr[0]) + 1'b1};
      alu_wr_data     = {$urandom, $urandom, $urandom, $urandom};
      alu_wr_valid[0] = $urandom_range(99) < traffic_level;
      alu_wr_valid[1] = $urandom_range(99) < traffic_level;
      tp_addr         = random_addr();
      tp_wdata        = {$urandom, $urandom};
      tp_we           = 1'($urandom_range(1));
      tp_valid        = $urandom_range(99) < traffic_level;
    end
  end

  // ---------------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------------
  task automatic check_case(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic wait_sweep();
    int unsigned start;
    start = cycle;
    @(posedge clk);
    while (clear_busy) @(posedge clk);
  endtask

  task automatic tp_access(input logic write, input opaddr_t addr, input word_t data);
    @(negedge clk);
    tp_valid = 1'b1;
    tp_we    = write;
    tp_addr  = addr;
    tp_wdata = data;
    do @(posedge clk); while (!tp_ready);
    @(negedge clk);
    tp_valid = 1'b0;
    tp_we    = 1'b0;
  endtask

  // One stored bit of one word is inverted through the RAM's own array.
  // With the macro mapping, bit 64 lies in the wrapper's register column.
  event        flip_event;
  opaddr_t     flip_addr;
  int unsigned flip_index;

`ifdef IPK_RAM_MACROS
`define TB_OPMEM_DATA(bank) u_opmem.g_bank[bank].u_ram.g_macro_128.g_col[0].u_macro.mem
`define TB_OPMEM_SIDE(bank) u_opmem.g_bank[bank].u_ram.g_macro_128.g_flops.flop_mem
`else
`define TB_OPMEM_DATA(bank) u_opmem.g_bank[bank].u_ram.mem
`define TB_OPMEM_SIDE(bank) u_opmem.g_bank[bank].u_ram.mem
`endif

  for (genvar bank = 0; bank < OPMEM_BANKS; bank++) begin : g_flip
    always @(flip_event) begin
      logic        [ROW_W-1:0] row;
      int unsigned             side_index;
      row = flip_addr[OPMEM_AW-1:OPMEM_BANK_W];
`ifdef IPK_RAM_MACROS
      side_index = flip_index - WORD_W;
`else
      side_index = flip_index;
`endif
      if (bank_of(flip_addr) == bank) begin
        if (flip_index < WORD_W) begin
          `TB_OPMEM_DATA(bank)[row][flip_index] = ~`TB_OPMEM_DATA(bank)[row][flip_index];
        end else begin
          `TB_OPMEM_SIDE(bank)[row][side_index] = ~`TB_OPMEM_SIDE(bank)[row][side_index];
        end
      end
    end
  end

  // The macro mapping writes the register column a cycle after the request,
  // so a flip waits a cycle to land after the last write of the word.
  task automatic flip_bit(input opaddr_t addr, input int unsigned bit_index);
    @(negedge clk);
    flip_addr  = addr;
    flip_index = bit_index;
    ->flip_event;
    #0;
    flips[addr][bit_index] = ~flips[addr][bit_index];
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_sweep();
    int unsigned errors_before;
    int unsigned busy_cycles;
    errors_before = errors;
    @(negedge clk);
    rst_n = 1'b1;
    busy_cycles = 0;
    @(posedge clk);
    while (clear_busy) begin
      busy_cycles++;
      @(posedge clk);
    end
    if (busy_cycles != CLEAR_CYCLES) report($sformatf("sweep took %0d cycles", busy_cycles));
    check_case("reset_sweep_length", errors_before);
  endtask

  // First access after the sweep, then every address read back as zero
  task automatic test_first_access();
    int unsigned errors_before;
    errors_before = errors;
    tp_access(1'b1, 12'h5A5, 64'h0123_4567_89AB_CDEF);
    tp_access(1'b0, 12'h5A5, '0);
    for (int word = 0; word < OPMEM_WORDS; word++) begin
      if (word != 32'h5A5) tp_access(1'b0, opaddr_t'(word), '0);
    end
    repeat (4) @(posedge clk);
    check_case("first_access_and_zero_fill", errors_before);
  endtask

  task automatic test_traffic(input string name, input int unsigned level, input int unsigned banks,
                              input int unsigned cycles);
    int unsigned errors_before;
    errors_before = errors;
    hot_banks = banks;
    traffic_level = level;
    repeat (cycles) @(posedge clk);
    traffic_level = 0;
    @(negedge clk);
    idle_ports();
    repeat (4) @(posedge clk);
    check_case(name, errors_before);
  endtask

  // Every requester against every lower-priority one on a single bank
  task automatic test_priority_pairs();
    int unsigned errors_before;
    errors_before = errors;
    for (int high = 0; high < M_REQS; high++) begin
      for (int low = high + 1; low < M_REQS; low++) begin
        // The array and the lane never put two of their own writes, or two
        // array accesses, on one bank.
        if (low < M_ALU_WR) continue;
        if (high >= M_HELD && high < M_ALU_WR) continue;
        if (high >= M_ALU_WR && low < M_ALU_RD) continue;
        @(negedge clk);
        idle_ports();
        drive_request(high, 12'h013);
        drive_request(low, 12'h0F3);
        @(posedge clk);
      end
    end
    @(negedge clk);
    idle_ports();
    repeat (4) @(posedge clk);
    check_case("priority_pairs", errors_before);
  endtask

  task automatic drive_request(input int unsigned req, input opaddr_t addr);
    word_t data;
    data = {$urandom, $urandom};
    if (req == M_ARR_WR) begin
      arr_wr_valid = 1'b1;
      arr_wr_addr  = addr;
      arr_wr_data  = data;
    end else if (req < M_ALU_WR) begin
      arr_rd_valid[req-M_ARR_RD] = 1'b1;
      arr_rd_addr[req-M_ARR_RD]  = addr;
    end else if (req < M_ALU_RD) begin
      alu_wr_valid[req-M_ALU_WR] = 1'b1;
      alu_wr_addr[req-M_ALU_WR]  = addr;
      alu_wr_data[req-M_ALU_WR]  = data;
    end else if (req < M_TP) begin
      alu_rd_valid[req-M_ALU_RD] = 1'b1;
      alu_rd_addr[req-M_ALU_RD]  = addr;
    end else begin
      tp_valid = 1'b1;
      tp_we    = 1'($urandom_range(1));
      tp_addr  = addr;
      tp_wdata = data;
    end
  endtask

  task automatic test_clear(input string name, input logic restart);
    int unsigned errors_before;
    int unsigned busy_cycles;
    errors_before = errors;
    hot_banks = OPMEM_BANKS;
    traffic_level = 60;
    repeat (200) @(posedge clk);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    if (restart) begin
      repeat (100) @(posedge clk);
      @(negedge clk);
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
    end
    busy_cycles = 0;
    while (clear_busy) begin
      @(posedge clk);
      if (clear_busy) busy_cycles++;
    end
    if (busy_cycles != CLEAR_CYCLES) report($sformatf("clear took %0d cycles", busy_cycles));
    repeat (300) @(posedge clk);
    traffic_level = 0;
    @(negedge clk);
    idle_ports();
    repeat (4) @(posedge clk);
    check_case(name, errors_before);
  endtask

  // Flip one bit, read the word from each port kind, then heal it by a write
  task automatic test_parity();
    int unsigned errors_before;
    int unsigned seen_before;
    opaddr_t     addr;
    errors_before = errors;
    for (int trial = 0; trial < 12; trial++) begin
      addr = opaddr_t'($urandom);
      tp_access(1'b1, addr, {$urandom, $urandom});
      flip_bit(addr, (trial == 11) ? WORD_W : $urandom_range(WORD_W - 1));
      seen_before = perr_seen;
      @(negedge clk);
      case (trial % 3)
        0: begin
          arr_rd_valid[trial%2] = 1'b1;
          arr_rd_addr[trial%2]  = addr;
        end
        1: begin
          alu_rd_valid[trial%4] = 1'b1;
          alu_rd_addr[trial%4]  = addr;
        end
        default: begin
          tp_valid = 1'b1;
          tp_we    = 1'b0;
          tp_addr  = addr;
        end
      endcase
      @(negedge clk);
      idle_ports();
      repeat (5) @(posedge clk);
      if (perr_seen != seen_before + 1)
        report($sformatf("flip at %0d gave %0d reports", addr, perr_seen - seen_before));
      tp_access(1'b1, addr, {$urandom, $urandom});
      seen_before = perr_seen;
      tp_access(1'b0, addr, '0);
      repeat (5) @(posedge clk);
      if (perr_seen != seen_before) report("healed word still reports a parity error");
    end
    check_case("parity_injection", errors_before);
  endtask

  // Flip a bit of a word held for its bank, then read the word back
  task automatic test_held_parity();
    int unsigned errors_before;
    int unsigned seen_before;
    opaddr_t     addr;
    opaddr_t     other;
    int unsigned bit_index;
    errors_before = errors;
    // The flip breaks the rule that a held word stays unchanged
    $assertoff(0, u_opmem.g_held_checks[0].held_kept, u_opmem.g_held_checks[1].held_kept);
    for (int trial = 0; trial < 4; trial++) begin
      addr        = opaddr_t'($urandom);
      other       = addr ^ opaddr_t'((1 + trial) << OPMEM_BANK_W);
      bit_index   = $urandom_range(WORD_W - 1);
      seen_before = perr_seen;

      // The array write takes the bank, so the ALU write is held
      @(negedge clk);
      arr_wr_valid             = 1'b1;
      arr_wr_addr              = other;
      arr_wr_data              = {$urandom, $urandom};
      alu_wr_valid[trial%2]    = 1'b1;
      alu_wr_addr[trial%2]     = addr;
      alu_wr_data[trial%2]     = {$urandom, $urandom};
      @(negedge clk);
      idle_ports();
      arr_rd_valid[0] = 1'b1;
      arr_rd_addr[0]  = other;
      @(negedge clk);
      u_opmem.held_data_r[trial%2][bit_index] = ~u_opmem.held_data_r[trial%2][bit_index];
      held_flip[trial%2][bit_index] = 1'b1;
      @(negedge clk);
      idle_ports();
      repeat (5) @(posedge clk);
      if (perr_seen != seen_before + 1)
        report($sformatf("held flip at %0d gave %0d reports", addr, perr_seen - seen_before));

      // The written word keeps the wrong parity until it is written again
      seen_before = perr_seen;
      tp_access(1'b0, addr, '0);
      repeat (5) @(posedge clk);
      if (perr_seen != seen_before + 1)
        report($sformatf("held flip at %0d not seen when read", addr));
      tp_access(1'b1, addr, {$urandom, $urandom});
    end
    $asserton(0, u_opmem.g_held_checks[0].held_kept, u_opmem.g_held_checks[1].held_kept);
    check_case("held_parity", errors_before);
  endtask

  task automatic test_reset_in_traffic();
    int unsigned errors_before;
    errors_before = errors;
    hot_banks = 8;
    traffic_level = 70;
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (600) @(posedge clk);
    traffic_level = 0;
    @(negedge clk);
    idle_ports();
    repeat (4) @(posedge clk);
    check_case("reset_in_traffic", errors_before);
  endtask

  // Every pair of requesters on each bank, on two rows or on one word. Two
  // idle cycles follow each pair, in which a held word is written.
  task automatic test_priority_every_bank();
    int unsigned errors_before;
    int unsigned pair;
    opaddr_t     high_addr;
    opaddr_t     low_addr;
    errors_before = errors;
    pair = 0;
    for (int bank = 0; bank < OPMEM_BANKS; bank++) begin
      for (int high = 0; high < M_REQS; high++) begin
        for (int low = high + 1; low < M_REQS; low++) begin
          if (low < M_ALU_WR) continue;
          if (high >= M_HELD && high < M_ALU_WR) continue;
          if (high >= M_ALU_WR && low < M_ALU_RD) continue;
          high_addr = {ROW_W'($urandom), OPMEM_BANK_W'(bank)};
          low_addr  = high_addr;
          if (pair % 2 != 0) low_addr[OPMEM_AW-1:OPMEM_BANK_W] += 1'b1;
          @(negedge clk);
          idle_ports();
          drive_request(high, high_addr);
          drive_request(low, low_addr);
          @(negedge clk);
          idle_ports();
          repeat (2) @(posedge clk);
          pair++;
        end
      end
    end
    repeat (4) @(posedge clk);
    check_case("priority_pairs_every_bank", errors_before);
  endtask

  // One access per cycle to one word, each from a random port
  task automatic test_one_word();
    int unsigned errors_before;
    int unsigned req;
    opaddr_t     addr;
    errors_before = errors;
    for (int trial = 0; trial < 4; trial++) begin
      addr = opaddr_t'($urandom);
      if (trial == 0) addr[OPMEM_BANK_W-1:0] = '0;
      if (trial == 1) addr[OPMEM_BANK_W-1:0] = '1;
      for (int step = 0; step < 500; step++) begin
        req = $urandom_range(M_REQS - 1);
        if (req >= M_HELD && req < M_ALU_WR) req = M_TP;
        @(negedge clk);
        idle_ports();
        drive_request(req, addr);
      end
      @(negedge clk);
      idle_ports();
      repeat (4) @(posedge clk);
    end
    check_case("one_word_back_to_back", errors_before);
  endtask

  // A bit of a stored word or its parity bit flipped, then read on each port
  task automatic test_parity_each_port();
    int unsigned errors_before;
    int unsigned seen_before;
    opaddr_t     addr;
    errors_before = errors;
    for (int port = 0; port < P_PORTS; port++) begin
      for (int parity_bit = 0; parity_bit < 2; parity_bit++) begin
        addr = opaddr_t'($urandom);
        tp_access(1'b1, addr, {$urandom, $urandom});
        flip_bit(addr, (parity_bit != 0) ? WORD_W : $urandom_range(WORD_W - 1));
        seen_before = perr_seen;
        @(negedge clk);
        if (port < P_ALU) begin
          arr_rd_valid[port-P_ARR] = 1'b1;
          arr_rd_addr[port-P_ARR]  = addr;
        end else if (port < P_TP) begin
          alu_rd_valid[port-P_ALU] = 1'b1;
          alu_rd_addr[port-P_ALU]  = addr;
        end else begin
          tp_valid = 1'b1;
          tp_we    = 1'b0;
          tp_addr  = addr;
        end
        @(negedge clk);
        idle_ports();
        repeat (5) @(posedge clk);
        if (perr_seen != seen_before + 1) begin
          report(
              $sformatf(
              "flip at %0d read on port %0d gave %0d reports", addr, port, perr_seen - seen_before
              ));
        end
        tp_access(1'b1, addr, {$urandom, $urandom});
      end
    end
    check_case("parity_each_port", errors_before);
  endtask

  // An ALU write held behind the array, then each other kind of request on its
  // bank. Refused ALU and thread requests are repeated until they are served.
  localparam int unsigned HELD_KINDS = 9;

  task automatic test_held_writes();
    int unsigned                    errors_before;
    int unsigned                    takes_before;
    int unsigned                    trials;
    int unsigned                    port;
    opaddr_t                        held;
    opaddr_t                        other;
    logic        [ALU_RD_PORTS-1:0] rd_served;
    logic        [ALU_WR_PORTS-1:0] wr_served;
    logic                           tp_served;
    errors_before = errors;
    takes_before  = held_takes;
    trials        = 0;
    for (int bank = 0; bank < OPMEM_BANKS; bank += 6) begin
      for (int kind = 0; kind < HELD_KINDS; kind++) begin
        port  = (kind + bank) % ALU_WR_PORTS;
        held  = {ROW_W'($urandom), OPMEM_BANK_W'(bank)};
        other = held ^ opaddr_t'(1 << OPMEM_BANK_W);

        // The array write takes the bank, so the ALU write is held
        @(negedge clk);
        idle_ports();
        arr_wr_valid       = 1'b1;
        arr_wr_addr        = other;
        arr_wr_data        = {$urandom, $urandom};
        alu_wr_valid[port] = 1'b1;
        alu_wr_addr[port]  = held;
        alu_wr_data[port]  = {$urandom, $urandom};

        // The request under test, beside an array read that keeps the word held
        @(negedge clk);
        idle_ports();
        if (kind > 2) begin
          arr_rd_valid[0] = 1'b1;
          arr_rd_addr[0]  = other;
        end
        case (kind)
          0: drive_request(M_ARR_WR, other ^ opaddr_t'(2 << OPMEM_BANK_W));
          1: drive_request(M_ARR_RD + 1, held);
          2: drive_request(M_ARR_WR, held);
          3: drive_request(M_ALU_WR + port, other);
          4: drive_request(M_ALU_WR + 1 - port, other);
          5: drive_request(M_ALU_WR + 1 - port, held + 1'b1);
          6: drive_request(M_ALU_RD + kind % ALU_RD_PORTS, held);
          7: begin
            drive_request(M_TP, held);
            tp_we = 1'b0;
          end
          default: begin
            drive_request(M_TP, held);
            tp_we = 1'b1;
          end
        endcase

        for (int step = 0; step < 8; step++) begin
          @(posedge clk);
          rd_served = alu_rd_valid & alu_rd_grant;
          wr_served = alu_wr_valid & alu_wr_grant;
          tp_served = tp_valid && tp_ready;
          @(negedge clk);
          arr_rd_valid = '0;
          arr_wr_valid = 1'b0;
          alu_rd_valid &= ~rd_served;
          alu_wr_valid &= ~wr_served;
          if (tp_served) tp_valid = 1'b0;
        end
        if (alu_rd_valid != '0 || alu_wr_valid != '0 || tp_valid) begin
          report($sformatf("held word case %0d on bank %0d left a request unserved", kind, bank));
        end
        idle_ports();
        tp_access(1'b0, held, '0);
        trials++;
      end
    end
    repeat (4) @(posedge clk);
    if (held_takes - takes_before < trials) begin
      report($sformatf("%0d words held in %0d cases", held_takes - takes_before, trials));
    end
    check_case("held_writes", errors_before);
  endtask

  // Reset in mid-traffic, with thread and ALU requests from the first cycle
  // after it. Every one must wait for the sweep and be served in the cycle
  // after it.
  task automatic test_reset_first_access();
    int unsigned errors_before;
    int unsigned busy_cycles;
    opaddr_t     addr;
    word_t       data;
    errors_before = errors;
    for (int trial = 0; trial < 4; trial++) begin
      hot_banks = (trial % 2 == 0) ? OPMEM_BANKS : 2;
      traffic_level = 70;
      repeat (100 + 37 * trial) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (1 + 2 * trial) @(posedge clk);
      traffic_level = 0;

      @(negedge clk);
      idle_ports();
      rst_n           = 1'b1;
      addr            = opaddr_t'($urandom);
      data            = {$urandom, $urandom};
      tp_valid        = 1'b1;
      tp_we           = 1'b1;
      tp_addr         = addr;
      tp_wdata        = data;
      alu_rd_valid[0] = 1'b1;
      alu_rd_addr[0]  = addr + 1'b1;
      alu_wr_valid[1] = 1'b1;
      alu_wr_addr[1]  = addr + 2'd2;
      alu_wr_data[1]  = {$urandom, $urandom};
      busy_cycles     = 0;
      @(posedge clk);
      while (!tp_ready) begin
        busy_cycles++;
        if (busy_cycles > 2 * CLEAR_CYCLES) break;
        @(posedge clk);
      end
      if (busy_cycles != CLEAR_CYCLES) begin
        report($sformatf("first request after reset taken after %0d cycles", busy_cycles));
      end
      if (!alu_rd_grant[0] || !alu_wr_grant[1]) begin
        report("ALU requests not served with the first thread request after reset");
      end
      @(negedge clk);
      idle_ports();
      tp_access(1'b0, addr, '0);
      tp_access(1'b0, addr + 2'd2, '0);
      repeat (4) @(posedge clk);
    end
    check_case("reset_first_access", errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned long_run;
    int unsigned random_cycles;

    for (int req = 0; req < M_REQS; req++) begin
      grant_count[req]    = 0;
      conflict_count[req] = 0;
    end
    for (int port = 0; port < P_PORTS; port++) begin
      pipe1_valid[port] = 1'b0;
      pipe2_valid[port] = 1'b0;
    end
    arr_rd_addr = '0;
    arr_wr_addr = '0;
    arr_wr_data = '0;
    alu_rd_addr = '0;
    alu_wr_addr = '0;
    alu_wr_data = '0;
    tp_addr     = '0;
    tp_wdata    = '0;
    clear       = 1'b0;
    idle_ports();
    if (!$value$plusargs("long=%d", long_run)) long_run = 0;
    random_cycles = (long_run != 0) ? 200_000 : 20_000;

    repeat (3) @(posedge clk);
    model_on = 1'b1;
    test_reset_sweep();
    test_first_access();
    test_priority_pairs();
    test_traffic("random_all_banks", 60, OPMEM_BANKS, random_cycles);
    test_traffic("random_four_banks", 80, 4, random_cycles);
    test_traffic("random_one_bank", 90, 1, random_cycles / 4);
    test_clear("clear_in_traffic", 1'b0);
    test_clear("clear_restart", 1'b1);
    test_parity();
    test_held_parity();
    test_reset_in_traffic();
    test_priority_every_bank();
    test_one_word();
    test_parity_each_port();
    test_held_writes();
    test_reset_first_access();

    for (int req = 0; req < M_REQS; req++) begin
      $display("requester %0d: %0d grants, %0d lost to a higher priority", req, grant_count[req],
               conflict_count[req]);
      if (req < M_HELD && conflict_count[req] != 0) begin
        report($sformatf("array requester %0d lost a bank", req));
      end
      if (req >= M_ALU_WR && conflict_count[req] == 0) begin
        report($sformatf("requester %0d never lost a bank", req));
      end
    end
    if (errors != 0 && failed == 0) failed++;

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "operand memory bench failed");
    $finish;
  end

endmodule
