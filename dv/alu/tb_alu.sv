// =============================================================================
// tb_alu.sv : ALU lane bench on one operand memory partition
// =============================================================================

module tb_alu;

  import ipk_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam int unsigned OP_TIMEOUT = 20_000;
  localparam opaddr_t FLAG_ZERO_ADDR = 12'd4090;
  localparam opaddr_t FLAG_ONE_ADDR = 12'd4091;
  localparam int unsigned SCRATCH_RD_ROW = 125;
  localparam int unsigned SCRATCH_WR_ROW = 126;
  localparam int unsigned MAX_GROUPS = 512;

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
  logic        [ALU_RD_PORTS-1:0] mem_rd_valid;
  opaddr_t     [ALU_RD_PORTS-1:0] mem_rd_addr;
  logic        [ALU_RD_PORTS-1:0] mem_rd_grant;
  word_t       [ALU_RD_PORTS-1:0] mem_rd_data;
  logic        [ALU_WR_PORTS-1:0] mem_wr_valid;
  opaddr_t     [ALU_WR_PORTS-1:0] mem_wr_addr;
  word_t       [ALU_WR_PORTS-1:0] mem_wr_data;
  logic        [ALU_WR_PORTS-1:0] mem_wr_grant;
  logic                           tp_valid;
  logic                           tp_ready;
  logic                           tp_we;
  opaddr_t                        tp_addr;
  word_t                          tp_wdata;
  logic                           tp_rvalid;
  word_t                          tp_rdata;
  logic                           perr;
  opmem_perr_t                    perr_port;

  logic                           issue_valid;
  logic                           issue_ready;
  alu_issue_t                     issue;
  logic                           idle;
  logic                           flag;
  logic        [  ALU_XVAL_W-1:0] xval;
  logic        [ALU_WR_PORTS-1:0] wr_valid;
  opaddr_t     [ALU_WR_PORTS-1:0] wr_addr;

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
      .i_alu_rd_valid(mem_rd_valid),
      .i_alu_rd_addr (mem_rd_addr),
      .o_alu_rd_grant(mem_rd_grant),
      .o_alu_rd_data (mem_rd_data),
      .i_alu_wr_valid(mem_wr_valid),
      .i_alu_wr_addr (mem_wr_addr),
      .i_alu_wr_data (mem_wr_data),
      .o_alu_wr_grant(mem_wr_grant),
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

  ipk_alu u_alu (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_issue_valid (issue_valid),
      .o_issue_ready (issue_ready),
      .i_issue       (issue),
      .o_idle        (idle),
      .o_flag        (flag),
      .o_xval        (xval),
      .o_wr_valid    (wr_valid),
      .o_wr_addr     (wr_addr),
      .o_mem_rd_valid(mem_rd_valid),
      .o_mem_rd_addr (mem_rd_addr),
      .i_mem_rd_grant(mem_rd_grant),
      .i_mem_rd_data (mem_rd_data),
      .o_mem_wr_valid(mem_wr_valid),
      .o_mem_wr_addr (mem_wr_addr),
      .o_mem_wr_data (mem_wr_data),
      .i_mem_wr_grant(mem_wr_grant)
  );

  // ---------------------------------------------------------------------------
  // Cycle counter and watchdog
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: bench did not finish in %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  word_t       read_queue          [$];
  logic        watch_writes = 1'b0;
  int unsigned write_count;
  opaddr_t     write_low;
  opaddr_t     write_high;
  int unsigned write_stray;
  int unsigned perr_count = 0;

  always @(posedge clk) begin
    if (tp_rvalid) begin
      read_queue.push_back(tp_rdata);
    end
    if (perr) begin
      perr_count <= perr_count + 1;
    end
    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      if (wr_valid[port]) begin
        if (!watch_writes) begin
          write_stray <= write_stray + 1;
        end else begin
          write_count = write_count + 1;
          if (wr_addr[port] < write_low || wr_addr[port] > write_high) begin
            write_stray <= write_stray + 1;
          end
        end
        if (!mem_wr_valid[port] || mem_wr_addr[port] != wr_addr[port]) begin
          write_stray <= write_stray + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Thread port
  // ---------------------------------------------------------------------------
  task automatic tp_write(input opaddr_t addr, input word_t data);
    @(negedge clk);
    tp_valid = 1'b1;
    tp_we    = 1'b1;
    tp_addr  = addr;
    tp_wdata = data;
    do @(posedge clk); while (!tp_ready);
  endtask

  task automatic tp_release();
    @(negedge clk);
    tp_valid = 1'b0;
    tp_we    = 1'b0;
  endtask

  // Reads a run of words, one request per cycle
  task automatic tp_read_block(input opaddr_t addr, input int unsigned count,
                               output word_t data[$]);
    data = {};
    read_queue = {};
    for (int unsigned index = 0; index < count; index++) begin
      @(negedge clk);
      tp_valid = 1'b1;
      tp_we    = 1'b0;
      tp_addr  = addr + opaddr_t'(index);
      do @(posedge clk); while (!tp_ready);
    end
    tp_release();
    while (read_queue.size() < count) @(posedge clk);
    data = read_queue;
  endtask

  // ---------------------------------------------------------------------------
  // Lane handshake
  // ---------------------------------------------------------------------------
  int unsigned fire_cycle;
  logic        traffic_want = 1'b0;
  logic        traffic_on = 1'b0;
  int unsigned traffic_start;

  task automatic alu_issue(input alu_issue_t op);
    @(negedge clk);
    issue_valid = 1'b1;
    issue       = op;
    do @(posedge clk); while (!issue_ready);
    fire_cycle = cycle;
    if (traffic_want) begin
      traffic_start = fire_cycle + 1;
      traffic_on    = 1'b1;
    end
    @(negedge clk);
    issue_valid = 1'b0;
    issue       = '0;
  endtask

  task automatic alu_wait_idle(output int unsigned cycles);
    int unsigned start;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > OP_TIMEOUT) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "lane did not return to idle within %0d cycles", OP_TIMEOUT);
      end
    end while (!(idle && cycle > fire_cycle));
    cycles = cycle - fire_cycle;
  endtask

  task automatic set_flag(input logic value);
    alu_issue_t  op;
    int unsigned cycles;
    op        = '0;
    op.op     = ALU_ISZERO;
    op.words  = wcount_t'(1);
    op.a_base = value ? FLAG_ZERO_ADDR : FLAG_ONE_ADDR;
    alu_issue(op);
    alu_wait_idle(cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Array traffic
  // ---------------------------------------------------------------------------
  // Array reads and writes driven relative to the issue cycle, so that a
  // repeat sees the same traffic. Pattern 1 walks the lane's own banks,
  // pattern 2 is a dense pseudo-random pattern seeded by the case group, and
  // pattern 3 holds the banks of D's first two words for three cycles,
  // pattern 4 holds the banks of C's first two words in the third cycle, and
  // pattern 5 holds the banks of the last beat of D while the first pass
  // writes it and the second pass reads up to it.
  opaddr_t     traffic_base   [ 3];
  int unsigned traffic_mode;
  int unsigned traffic_group;
  int unsigned traffic_beats;
  word_t       scratch_shadow [OPMEM_BANKS];
  logic        scratch_written[OPMEM_BANKS] = '{default: 1'b0};

  function automatic opaddr_t scratch_addr(input int unsigned row, input int unsigned bank);
    return opaddr_t'(row * OPMEM_BANKS + bank);
  endfunction

  function automatic logic [31:0] mix(input int unsigned group, input int unsigned step);
    logic [31:0] value;
    value = 32'(group) * 32'h9E37_79B1 ^ 32'(step) * 32'h85EB_CA6B;
    value = value ^ (value >> 15);
    value = value * 32'h2C1B_3C6D;
    value = value ^ (value >> 12);
    return value;
  endfunction

  always @(negedge clk) begin
    int unsigned        step;
    int unsigned        bank0;
    int unsigned        bank1;
    int unsigned        bank2;
    logic        [31:0] random;
    logic               want0;
    logic               want1;
    logic               want2;
    arr_rd_valid = '0;
    arr_wr_valid = 1'b0;
    if (traffic_on && cycle >= traffic_start) begin
      step = cycle - traffic_start;
      if (traffic_mode == 1) begin
        bank0 = (32'(traffic_base[0]) + 2 * step) % OPMEM_BANKS;
        bank1 = (32'(traffic_base[1]) + 2 * step + 9) % OPMEM_BANKS;
        bank2 = (32'(traffic_base[2]) + 2 * step + 1) % OPMEM_BANKS;
        want0 = step % 3 != 2;
        want1 = step % 4 == 1;
        want2 = step % 5 == 0;
      end else if (traffic_mode == 5) begin
        bank0 = (32'(traffic_base[1]) + 2 * traffic_beats - 2) % OPMEM_BANKS;
        bank1 = (32'(traffic_base[1]) + 2 * traffic_beats - 1) % OPMEM_BANKS;
        bank2 = 0;
        want0 = step >= traffic_beats + 2 && step < 3 * traffic_beats + 2;
        want1 = want0;
        want2 = 1'b0;
      end else if (traffic_mode == 4) begin
        bank0 = (32'(traffic_base[2]) + 0) % OPMEM_BANKS;
        bank1 = (32'(traffic_base[2]) + 1) % OPMEM_BANKS;
        bank2 = 0;
        want0 = step == 2;
        want1 = want0;
        want2 = 1'b0;
      end else if (traffic_mode == 3) begin
        bank0 = (32'(traffic_base[1]) + 0) % OPMEM_BANKS;
        bank1 = (32'(traffic_base[1]) + 1) % OPMEM_BANKS;
        bank2 = 0;
        want0 = step >= 4 && step <= 6;
        want1 = want0;
        want2 = 1'b0;
      end else begin
        random = mix(traffic_group, step);
        bank0  = 32'(random[4:0]);
        bank1  = 32'(random[9:5]);
        bank2  = 32'(random[14:10]);
        want0  = random[16:15] != 2'b00;
        want1  = random[18:17] == 2'b11;
        want2  = random[20:19] == 2'b11;
      end
      if (want0) begin
        arr_rd_valid[0] = 1'b1;
        arr_rd_addr[0]  = scratch_addr(SCRATCH_RD_ROW, bank0);
      end
      if (want1 && !(arr_rd_valid[0] && bank1 == bank0)) begin
        arr_rd_valid[1] = 1'b1;
        arr_rd_addr[1]  = scratch_addr(SCRATCH_RD_ROW, bank1);
      end
      if (want2 && !(arr_rd_valid[0] && bank2 == bank0) &&
          !(arr_rd_valid[1] && bank2 == bank1)) begin
        arr_wr_valid           = 1'b1;
        arr_wr_addr            = scratch_addr(SCRATCH_WR_ROW, bank2);
        arr_wr_data            = {32'(step), 32'hA5A5_0000 | 32'(bank2)};
        scratch_shadow[bank2]  = arr_wr_data;
        scratch_written[bank2] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vector runner
  // ---------------------------------------------------------------------------
  int          group_cycles       [MAX_GROUPS];
  int unsigned random_stalled = 0;
  int unsigned random_cases = 0;

  task automatic check(input logic ok, input string name, input string what);
    if (ok !== 1'b1) begin
      failed++;
      $display("FAIL %s: %s", name, what);
    end
  endtask

  // One operation of a vector, with its expected memory window
  typedef struct {
    string       name;
    alu_issue_t  op;
    int unsigned flag_in;
    int unsigned stall;
    int unsigned group;
    int unsigned expect_addr;
    word_t       expect_words[$];
    int unsigned expect_flag;
    int          expect_xval;
    int          expect_cycles;
    int unsigned expect_writes;
  } vector_t;

  task automatic check_memory(input vector_t vec);
    word_t got_words[$];
    tp_read_block(opaddr_t'(vec.expect_addr), vec.expect_words.size(), got_words);
    for (int index = 0; index < vec.expect_words.size(); index++) begin
      check(got_words[index] == vec.expect_words[index], vec.name, $sformatf(
            "word at %0d is %h, expected %h",
            vec.expect_addr + index,
            got_words[index],
            vec.expect_words[index]
            ));
    end
  endtask

  task automatic check_result(input vector_t vec, input logic [ALU_XVAL_W-1:0] xval_before);
    check(flag == vec.expect_flag[0], vec.name, $sformatf(
          "flag %0d, expected %0d", flag, vec.expect_flag));
    if (vec.expect_xval < 0) begin
      check(xval == xval_before, vec.name, "xval changed");
    end else begin
      check(xval == ALU_XVAL_W'(vec.expect_xval), vec.name, $sformatf(
            "xval %0d, expected %0d", xval, vec.expect_xval));
    end
  endtask

  // A single operation, issued on an idle lane
  task automatic run_single(input vector_t vec);
    logic [ALU_XVAL_W-1:0] xval_before;
    int unsigned cycles;

    set_flag(vec.flag_in[0]);
    write_count  = 0;
    write_low    = vec.op.d_base;
    write_high   = vec.op.d_base + opaddr_t'(vec.op.op == ALU_N0 ? 1 : 32'(vec.op.words) - 1);
    watch_writes = 1'b1;
    if (vec.stall != 0) begin
      traffic_base[0] = vec.op.a_base;
      traffic_base[1] = vec.op.d_base;
      traffic_beats   = (32'(vec.op.words) + 1) / 2;
      traffic_base[2] = vec.op.c_base;
      traffic_mode    = vec.stall;
      traffic_group   = vec.group;
      traffic_want    = 1'b1;
    end
    xval_before = xval;
    alu_issue(vec.op);
    alu_wait_idle(cycles);
    traffic_want = 1'b0;
    traffic_on   = 1'b0;
    @(posedge clk);
    watch_writes = 1'b0;

    check_result(vec, xval_before);
    check(write_count == vec.expect_writes, vec.name, $sformatf(
          "%0d write strobes, expected %0d", write_count, vec.expect_writes));
    if (vec.stall == 0) begin
      check(cycles == vec.expect_cycles, vec.name, $sformatf(
            "%0d cycles, expected %0d", cycles, vec.expect_cycles));
    end else begin
      $display("stall case %s: %0d cycles, %0d without array traffic", vec.name, cycles,
               vec.expect_cycles);
      if (vec.stall != 2 && vec.stall != 5) begin
        check(cycles > vec.expect_cycles, vec.name, "aimed array traffic caused no stall");
      end else begin
        check(cycles >= vec.expect_cycles, vec.name, "faster than without array traffic");
        if (cycles > vec.expect_cycles) random_stalled++;
        random_cases++;
      end
      if (group_cycles[vec.group] == 0) begin
        group_cycles[vec.group] = cycles;
      end else begin
        check(cycles == group_cycles[vec.group], vec.name, $sformatf(
              "%0d cycles, earlier run of the same addresses took %0d",
              cycles,
              group_cycles[vec.group]
              ));
      end
    end
    check_memory(vec);
  endtask

  // Operations issued back to back, one handshake per cycle while ready
  task automatic run_sequence(input string name, input vector_t vecs[$], input int expect_total);
    logic [ALU_XVAL_W-1:0] xval_before;
    int unsigned first_fire;
    int unsigned index;
    int unsigned cycles;
    int unsigned writes;

    set_flag(vecs[0].flag_in[0]);
    writes = 0;
    foreach (vecs[op_index]) writes += vecs[op_index].expect_writes;
    write_count  = 0;
    write_low    = '0;
    write_high   = '1;
    watch_writes = 1'b1;
    xval_before  = xval;

    index = 0;
    @(negedge clk);
    issue_valid = 1'b1;
    issue       = vecs[0].op;
    while (index < vecs.size()) begin
      @(posedge clk);
      if (issue_ready) begin
        if (index == 0) first_fire = cycle;
        index++;
      end
      @(negedge clk);
      if (index < vecs.size()) issue = vecs[index].op;
      else issue_valid = 1'b0;
    end
    fire_cycle = first_fire;
    alu_wait_idle(cycles);
    @(posedge clk);
    watch_writes = 1'b0;

    check_result(vecs[vecs.size()-1], xval_before);
    check(write_count == writes, name, $sformatf(
          "%0d write strobes, expected %0d", write_count, writes));
    check(cycles == expect_total, name, $sformatf(
          "%0d cycles for the sequence, expected %0d", cycles, expect_total));
    foreach (vecs[op_index]) check_memory(vecs[op_index]);
  endtask

  // ---------------------------------------------------------------------------
  // Doubling chains
  // ---------------------------------------------------------------------------
  // Every operation of a chain waits for the one before it to go idle, as the
  // sequencer holds a reader until its source is written.
  typedef struct {
    opaddr_t addr;
    word_t   value;
  } image_word_t;

  string       chain_name;
  int unsigned chain_words;
  int unsigned chain_count;
  int unsigned chain_lanes;
  int unsigned chain_reset_at;
  int unsigned chain_cycles;
  opaddr_t     chain_reg      [2];
  opaddr_t     chain_mod      [2];
  image_word_t chain_image    [$];
  vector_t     chain_expect   [$];

  task automatic chain_load();
    foreach (chain_image[index]) tp_write(chain_image[index].addr, chain_image[index].value);
    tp_release();
  endtask

  task automatic chain_op(input alu_op_e code, input int unsigned lane, input logic first,
                          input logic timed);
    alu_issue_t  op;
    int unsigned cycles;
    op           = '0;
    op.op        = code;
    op.words     = wcount_t'(chain_words);
    op.a_base    = chain_reg[lane];
    op.d_base    = chain_reg[lane];
    op.c_base    = chain_mod[lane];
    op.imm       = 13'(lane | (first ? 2 : 0));
    write_count  = 0;
    write_low    = chain_reg[lane];
    write_high   = chain_reg[lane] + opaddr_t'(chain_words - 1);
    watch_writes = 1'b1;
    alu_issue(op);
    if (!timed) return;
    alu_wait_idle(cycles);
    @(posedge clk);
    watch_writes = 1'b0;
    check(cycles == chain_cycles, chain_name, $sformatf(
          "%0d cycles for a chain operation, expected %0d", cycles, chain_cycles));
    check(write_count == chain_words, chain_name, $sformatf(
          "%0d write strobes, expected %0d", write_count, chain_words));
  endtask

  // A reset in the step given by the vector clears the borrow that chain 0
  // holds, so DBLEND then leaves the reloaded start value as it is.
  task automatic chain_reset();
    word_t got_words[$];
    word_t start[opaddr_t];
    foreach (chain_image[index]) start[chain_image[index].addr] = chain_image[index].value;
    chain_op(ALU_DBLSTEP, 0, 1'b0, 1'b0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    watch_writes = 1'b0;
    while (clear_busy) @(posedge clk);
    for (int bank = 0; bank < OPMEM_BANKS; bank++) scratch_written[bank] = 1'b0;
    tp_write(FLAG_ONE_ADDR, word_t'(1));
    chain_load();
    chain_op(ALU_DBLEND, 0, 1'b0, 1'b1);
    tp_read_block(chain_reg[0], chain_words, got_words);
    foreach (got_words[index]) begin
      check(got_words[index] == start[chain_reg[0]+opaddr_t'(index)], chain_name, $sformatf(
            "word %0d is %h after DBLEND, start value %h",
            index,
            got_words[index],
            start[chain_reg[0]+opaddr_t'(index)]
            ));
    end
  endtask

  task automatic run_chain();
    int unsigned step;
    logic        was_reset;
    chain_load();
    was_reset = 1'b0;
    step = 0;
    while (step < chain_count) begin
      if (chain_reset_at != 0 && step == chain_reset_at && !was_reset) begin
        chain_reset();
        chain_load();
        was_reset = 1'b1;
        step = 0;
      end
      for (int unsigned lane = 0; lane < chain_lanes; lane++) begin
        chain_op(ALU_DBLSTEP, lane, step == 0, 1'b1);
      end
      step++;
    end
    for (int unsigned lane = 0; lane < chain_lanes; lane++) begin
      chain_op(ALU_DBLEND, lane, 1'b0, 1'b1);
    end
    foreach (chain_expect[index]) check_memory(chain_expect[index]);
  endtask

  task automatic run_vectors(input string path);
    int          file;
    int          code;
    string       keyword;
    string       seq_name;
    int unsigned op_code;
    int unsigned words;
    int unsigned base_a;
    int unsigned base_b;
    int unsigned base_c;
    int unsigned base_d;
    int unsigned imm;
    int unsigned width;
    int unsigned addr;
    int unsigned count;
    int          seq_total;
    logic        in_seq;
    logic        in_chain;
    word_t       value;
    vector_t     vec;
    vector_t     seq_vecs      [$];
    int unsigned errors_before;

    file = $fopen(path, "r");
    if (file == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "cannot open vector file %s", path);
    end
    in_seq   = 1'b0;
    in_chain = 1'b0;

    forever begin
      code = $fscanf(file, "%s", keyword);
      if (code != 1) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "vector file ends without the done line");
      end
      if (keyword == "done") break;

      if (keyword == "reset_hash") begin
        word_t digest[8];
        for (int index = 0; index < 8; index++) begin
          code = $fscanf(file, "%h", digest[index]);
          if (code != 1) $fatal(1, "bad reset_hash line");
        end
        tp_release();
        test_reset_mid_hash(digest);
        continue;
      end

      if (keyword == "seq") begin
        code = $fscanf(file, "%s %d %d", seq_name, count, seq_total);
        if (code != 3) $fatal(1, "bad seq line");
        seq_vecs = {};
        in_seq = 1'b1;
        errors_before = failed;
      end else if (keyword == "chain") begin
        code = $fscanf(
            file,
            "%s %d %d %d %d %d",
            chain_name,
            chain_words,
            chain_count,
            chain_lanes,
            chain_reset_at,
            chain_cycles
        );
        if (code != 6 || chain_lanes < 1 || chain_lanes > 2) $fatal(1, "bad chain line");
        for (int unsigned lane = 0; lane < chain_lanes; lane++) begin
          code = $fscanf(file, "%d %d", base_a, base_c);
          chain_reg[lane] = opaddr_t'(base_a);
          chain_mod[lane] = opaddr_t'(base_c);
        end
        chain_image   = {};
        chain_expect  = {};
        in_chain      = 1'b1;
        errors_before = failed;
      end else if (keyword == "endchain") begin
        run_chain();
        in_chain = 1'b0;
        if (failed == errors_before) passed++;
      end else if (keyword == "endseq") begin
        tp_release();
        run_sequence(seq_name, seq_vecs, seq_total);
        in_seq = 1'b0;
        if (failed == errors_before) passed++;
      end else if (keyword == "case") begin
        code = $fscanf(
            file,
            "%s %d %d %d %d %d %d %d %d %d %d %d",
            vec.name,
            op_code,
            words,
            base_a,
            base_b,
            base_c,
            base_d,
            imm,
            width,
            vec.flag_in,
            vec.stall,
            vec.group
        );
        if (code != 12) $fatal(1, "bad case line after %s", vec.name);
        vec.op           = '0;
        vec.op.op        = alu_op_e'(op_code);
        vec.op.words     = wcount_t'(words);
        vec.op.a_base    = opaddr_t'(base_a);
        vec.op.b_base    = opaddr_t'(base_b);
        vec.op.c_base    = opaddr_t'(base_c);
        vec.op.d_base    = opaddr_t'(base_d);
        vec.op.imm       = 13'(imm);
        vec.op.width     = 3'(width);
        vec.expect_words = {};
        if (!in_seq) errors_before = failed;
      end else if (keyword == "load") begin
        code = $fscanf(file, "%d %d", addr, count);
        for (int unsigned index = 0; index < count; index++) begin
          code = $fscanf(file, "%h", value);
          if (in_chain) begin
            chain_image.push_back('{addr: opaddr_t'(addr + index), value: value});
          end else begin
            tp_write(opaddr_t'(addr + index), value);
          end
        end
      end else if (keyword == "expect_d") begin
        if (in_chain) begin
          vec.name = chain_name;
          vec.expect_words = {};
        end
        code = $fscanf(file, "%d %d", vec.expect_addr, count);
        for (int unsigned index = 0; index < count; index++) begin
          code = $fscanf(file, "%h", value);
          vec.expect_words.push_back(value);
        end
        if (in_chain) chain_expect.push_back(vec);
      end else if (keyword == "expect") begin
        code = $fscanf(
            file,
            "%d %d %d %d",
            vec.expect_flag,
            vec.expect_xval,
            vec.expect_cycles,
            vec.expect_writes
        );
        if (code != 4) $fatal(1, "bad expect line in %s", vec.name);
      end else if (keyword == "end") begin
        if (in_seq) begin
          seq_vecs.push_back(vec);
        end else begin
          tp_release();
          run_single(vec);
          if (failed == errors_before) passed++;
        end
      end else begin
        $fatal(1, "unknown vector keyword %s", keyword);
      end
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-operation
  // ---------------------------------------------------------------------------
  // A long MODADD is cut by reset. An operation offered in the first cycle
  // after reset must be taken and must wait for the sweep, and the lane must
  // then run normally.
  task automatic test_reset_mid_op();
    alu_issue_t  op;
    int unsigned errors_before;
    int unsigned cycles;
    word_t       got_words     [$];
    word_t       value;

    errors_before = failed;
    op            = '0;
    op.op         = ALU_MODADD;
    op.words      = wcount_t'(67);
    op.a_base     = 12'd0;
    op.b_base     = 12'd200;
    op.c_base     = 12'd400;
    op.d_base     = 12'd600;
    write_low     = '0;
    write_high    = '1;
    watch_writes  = 1'b1;
    alu_issue(op);
    repeat (30) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!issue_ready && !idle && wr_valid == '0 && mem_wr_grant == '0, "reset_mid_op",
            "lane active in reset");
    end

    op        = '0;
    op.op     = ALU_COPY;
    op.words  = wcount_t'(5);
    op.a_base = 12'd1000;
    op.d_base = 12'd1100;
    @(negedge clk);
    rst_n       = 1'b1;
    issue_valid = 1'b1;
    issue       = op;
    @(posedge clk);
    check(issue_ready, "reset_mid_op", "issue not taken in the first cycle after reset");
    fire_cycle = cycle;
    @(negedge clk);
    issue_valid = 1'b0;
    alu_wait_idle(cycles);
    check(!flag && xval == '0, "reset_mid_op", "flag or xval not cleared by reset");
    check(!clear_busy, "reset_mid_op", "lane finished before the sweep");
    tp_read_block(12'd1100, 5, got_words);
    foreach (got_words[index]) begin
      check(got_words[index] == '0, "reset_mid_op", "copy during the sweep not zero");
    end

    for (int index = 0; index < 5; index++) begin
      value = {32'(index), 32'hC0DE_0000};
      tp_write(opaddr_t'(1000 + index), value);
    end
    tp_release();
    alu_issue(op);
    alu_wait_idle(cycles);
    check(cycles == 8, "reset_mid_op", $sformatf("%0d cycles after reset, expected 8", cycles));
    tp_read_block(12'd1100, 5, got_words);
    foreach (got_words[index]) begin
      check(got_words[index] == {32'(index), 32'hC0DE_0000}, "reset_mid_op",
            "copy after reset wrong");
    end
    watch_writes = 1'b0;
    tp_write(FLAG_ONE_ADDR, word_t'(1));
    tp_release();
    if (failed == errors_before) passed++;
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-hash
  // ---------------------------------------------------------------------------
  // A hash of two segments and 1,000 message bytes is cut by reset in its
  // second block. An HSEG offered in the first cycle after reset must be
  // taken, and the HASH after it, which names one segment, must leave the
  // digest of that segment and the message, both cleared by the sweep. The
  // cut hash must write nothing.
  localparam opaddr_t CUT_DIGEST = 12'd600;
  localparam opaddr_t NEW_DIGEST = 12'd700;

  // HSEG takes words and A. HASH takes the number of segments it names in
  // words 3:2, their bases in A and B, and its byte count.
  function automatic alu_issue_t hash_op(input alu_op_e code, input int unsigned words,
                                         input opaddr_t a_base, input opaddr_t b_base,
                                         input opaddr_t c_base, input opaddr_t d_base,
                                         input int unsigned count);
    alu_issue_t op;
    op        = '0;
    op.op     = code;
    op.words  = wcount_t'(code == ALU_HASH ? (words << 2) | (count >> 13) : words);
    op.a_base = a_base;
    op.b_base = b_base;
    op.c_base = c_base;
    op.d_base = d_base;
    op.imm    = 13'(code == ALU_HASH ? count : 0);
    return op;
  endfunction

  task automatic test_reset_mid_hash(input word_t expect_digest[8]);
    int unsigned errors_before;
    int unsigned cycles;
    word_t       got_words     [$];

    errors_before = failed;
    write_low     = '0;
    write_high    = '1;
    watch_writes  = 1'b1;
    alu_issue(hash_op(ALU_HSEG, 4, 12'd100, '0, '0, '0, 0));
    alu_issue(hash_op(ALU_HSEG, 4, 12'd200, '0, '0, '0, 0));
    alu_issue(hash_op(ALU_HASH, 2, 12'd100, 12'd200, 12'd1000, CUT_DIGEST, 1000));
    repeat (200) @(posedge clk);
    check(!idle, "reset_mid_hash", "hash ended before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    for (int step = 0; step < 3; step++) begin
      @(posedge clk);
      check(!issue_ready && !idle && wr_valid == '0 && mem_wr_grant == '0, "reset_mid_hash",
            "lane active in reset");
      if (step > 0) begin
        check(mem_rd_valid == '0 && mem_wr_valid == '0, "reset_mid_hash",
              "memory request in reset");
      end
    end

    @(negedge clk);
    rst_n       = 1'b1;
    issue_valid = 1'b1;
    issue       = hash_op(ALU_HSEG, 2, 12'd300, '0, '0, '0, 0);
    @(posedge clk);
    check(issue_ready, "reset_mid_hash", "HSEG not taken in the first cycle after reset");
    @(negedge clk);
    issue_valid = 1'b0;
    issue       = '0;
    alu_issue(hash_op(ALU_HASH, 1, 12'd300, '0, 12'd400, NEW_DIGEST, 20));
    alu_wait_idle(cycles);
    watch_writes = 1'b0;
    check(!clear_busy, "reset_mid_hash", "hash finished before the sweep");

    tp_read_block(NEW_DIGEST - 1, 10, got_words);
    for (int index = 0; index < 8; index++) begin
      check(got_words[index+1] == expect_digest[index], "reset_mid_hash", $sformatf(
            "digest word %0d is %h, expected %h", index, got_words[index+1],
            expect_digest[index]));
    end
    check(got_words[0] == '0 && got_words[9] == '0, "reset_mid_hash",
          "word beside the digest written");
    tp_read_block(CUT_DIGEST, 8, got_words);
    foreach (got_words[index]) begin
      check(got_words[index] == '0, "reset_mid_hash", "cut hash wrote its digest");
    end

    for (int bank = 0; bank < 16; bank++) scratch_written[bank] = 1'b0;
    tp_write(FLAG_ONE_ADDR, word_t'(1));
    tp_release();
    if (failed == errors_before) passed++;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    word_t scratch[$];

    clear       = 1'b0;
    tp_valid    = 1'b0;
    tp_we       = 1'b0;
    tp_addr     = '0;
    tp_wdata    = '0;
    issue_valid = 1'b0;
    issue       = '0;
    write_stray = 0;
    write_count = 0;
    for (int index = 0; index < MAX_GROUPS; index++) group_cycles[index] = 0;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("0 passed, 1 failed");
      $fatal(1, "no +vectors= file given");
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (clear_busy) @(posedge clk);
    check(idle, "reset", "lane not idle after reset");
    tp_write(FLAG_ONE_ADDR, word_t'(1));
    tp_release();

    run_vectors(path);

    // Array writes made during stall cases
    tp_read_block(scratch_addr(SCRATCH_WR_ROW, 0), OPMEM_BANKS, scratch);
    for (int bank = 0; bank < OPMEM_BANKS; bank++) begin
      if (scratch_written[bank]) begin
        check(scratch[bank] == scratch_shadow[bank], "array_writes", $sformatf(
              "bank %0d holds %h, expected %h", bank, scratch[bank], scratch_shadow[bank]));
      end
    end
    test_reset_mid_op();
    $display("%0d of %0d cases under random array traffic were stalled", random_stalled,
             random_cases);
    check(random_stalled * 2 > random_cases, "random_traffic",
          "random array traffic stalled too few cases");
    check(write_stray == 0, "strobes", $sformatf("%0d stray write strobes", write_stray));
    check(perr_count == 0, "parity", $sformatf("%0d parity errors", perr_count));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ALU lane bench failed");
    end
    $finish;
  end

endmodule
