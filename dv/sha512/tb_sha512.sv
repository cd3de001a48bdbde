// =============================================================================
// tb_sha512.sv : SHA-512 core bench, two cores on modelled lane ports
// =============================================================================

module tb_sha512;

  import ipk_pkg::*;
  import ipk_sha_pkg::*;

  localparam int unsigned CORES = 2;
  localparam int unsigned MEM_WORDS = 4096;
  localparam int unsigned MAX_CASES = 8;
  localparam int unsigned CASE_TIMEOUT = 40_000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and cores
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic     [CORES-1:0] cmd_valid;
  logic     [CORES-1:0] cmd_ready;
  sha_cmd_t [CORES-1:0] cmd;
  logic     [CORES-1:0] idle;
  logic     [CORES-1:0] rd_busy;
  logic     [CORES-1:0] wr_valid;
  opaddr_t  [CORES-1:0] wr_addr;
  logic     [CORES-1:0] mem_rd_valid;
  opaddr_t  [CORES-1:0] mem_rd_addr;
  logic     [CORES-1:0] mem_rd_grant;
  word_t    [CORES-1:0] mem_rd_data;
  logic     [CORES-1:0] mem_wr_valid;
  opaddr_t  [CORES-1:0] mem_wr_addr;
  word_t    [CORES-1:0] mem_wr_data;
  logic     [CORES-1:0] mem_wr_grant;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    ipk_sha512 u_sha (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_cmd_valid   (cmd_valid[core]),
        .o_cmd_ready   (cmd_ready[core]),
        .i_cmd         (cmd[core]),
        .o_idle        (idle[core]),
        .o_rd_busy     (rd_busy[core]),
        .o_wr_valid    (wr_valid[core]),
        .o_wr_addr     (wr_addr[core]),
        .o_mem_rd_valid(mem_rd_valid[core]),
        .o_mem_rd_addr (mem_rd_addr[core]),
        .i_mem_rd_grant(mem_rd_grant[core]),
        .i_mem_rd_data (mem_rd_data[core]),
        .o_mem_wr_valid(mem_wr_valid[core]),
        .o_mem_wr_addr (mem_wr_addr[core]),
        .o_mem_wr_data (mem_wr_data[core]),
        .i_mem_wr_grant(mem_wr_grant[core])
    );
  end

  // ---------------------------------------------------------------------------
  // Lane port models
  // ---------------------------------------------------------------------------
  // A grant is a random draw of the cycle ANDed with the request, and read
  // data appear two cycles after the grant. Data of other cycles are random.
  word_t       mem          [CORES] [MEM_WORDS];
  int unsigned refuse_pct   [CORES];
  logic        rd_allow     [CORES];
  logic        wr_allow     [CORES];
  logic        rd_grant_d1  [CORES];
  word_t       rd_data_d1   [CORES];
  logic        rd_grant_d2  [CORES];
  word_t       rd_data_d2   [CORES];
  int unsigned write_count  [CORES];
  int unsigned stray_writes [CORES];
  int unsigned strobe_count [CORES];
  int unsigned reads_refused[CORES];
  opaddr_t     expect_wr    [CORES];
  int unsigned next_pattern [CORES];
  int unsigned pattern      [CORES];
  int unsigned draw;
  longint      cycle;

  function automatic int unsigned xorshift(int unsigned value);
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    return value ^ (value << 5);
  endfunction

  for (genvar core = 0; core < CORES; core++) begin : g_port
    assign mem_rd_grant[core] = mem_rd_valid[core] && rd_allow[core];
    assign mem_wr_grant[core] = mem_wr_valid[core] && wr_allow[core];
    assign mem_rd_data[core]  = rd_data_d2[core];
  end

  initial begin
    cycle = 0;
    for (int core = 0; core < CORES; core++) begin
      refuse_pct[core]    = 0;
      next_pattern[core]  = 0;
      pattern[core]       = 0;
      rd_allow[core]      = 1'b1;
      wr_allow[core]      = 1'b1;
      rd_grant_d1[core]   = 1'b0;
      rd_grant_d2[core]   = 1'b0;
      write_count[core]   = 0;
      stray_writes[core]  = 0;
      strobe_count[core]  = 0;
      reads_refused[core] = 0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int core = 0; core < CORES; core++) begin
      rd_grant_d1[core] <= mem_rd_grant[core];
      rd_data_d1[core]  <= mem_rd_grant[core] ? mem[core][mem_rd_addr[core]] : {$urandom, $urandom};
      rd_grant_d2[core] <= rd_grant_d1[core];
      rd_data_d2[core]  <= rd_grant_d1[core] ? rd_data_d1[core] : {$urandom, $urandom};
      if (mem_rd_valid[core] && !rd_allow[core]) begin
        reads_refused[core] <= reads_refused[core] + 1;
      end
      if (mem_wr_grant[core]) begin
        mem[core][mem_wr_addr[core]] <= mem_wr_data[core];
        if (mem_wr_addr[core] != expect_wr[core]) begin
          stray_writes[core] <= stray_writes[core] + 1;
        end
        expect_wr[core]   <= mem_wr_addr[core] + 1'b1;
        write_count[core] <= write_count[core] + 1;
      end
      if (wr_valid[core]) begin
        strobe_count[core] <= strobe_count[core] + 1;
      end
      // A case with a grant pattern draws from its own generator, seeded in
      // the handshake cycle, so equal commands see equal grants.
      draw = (cmd_valid[core] && cmd_ready[core]) ? next_pattern[core] : pattern[core];
      if (draw != 0) begin
        draw = xorshift(draw);
        rd_allow[core] <= draw % 100 >= refuse_pct[core];
        draw = xorshift(draw);
        wr_allow[core] <= draw % 100 >= refuse_pct[core];
        pattern[core]  <= draw;
      end else begin
        rd_allow[core] <= $urandom_range(99) >= refuse_pct[core];
        wr_allow[core] <= $urandom_range(99) >= refuse_pct[core];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic report(input string name, input int unsigned errors, input longint cycles);
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d cycles)", name, cycles);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  typedef struct {
    string       name;
    int unsigned core;
    int unsigned refuse;
    sha_cmd_t    cmd;
    int          cycles;
    int unsigned pattern;
    string       match;
    word_t       digest[SHA_DIGEST_WORDS];
  } case_t;

  case_t  group_cases[MAX_CASES];
  longint case_cycles[string];

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // The command is offered until taken, and the case ends when the core is
  // idle again. Cycles count from the handshake to the first idle cycle.
  task automatic run_case(input case_t test, output int unsigned errors, output longint cycles);
    int unsigned core;
    longint      start;
    int unsigned timeout;
    word_t       value;

    core   = test.core;
    errors = 0;
    refuse_pct[core]   <= test.refuse;
    next_pattern[core] <= test.pattern;
    cmd_valid[core]    <= 1'b1;
    cmd[core]          <= test.cmd;
    @(posedge clk);
    timeout = 0;
    while (!cmd_ready[core] && timeout < CASE_TIMEOUT) begin
      @(posedge clk);
      timeout++;
    end
    start = cycle;
    cmd_valid[core]    <= 1'b0;
    write_count[core]  <= 0;
    strobe_count[core] <= 0;
    stray_writes[core] <= 0;
    expect_wr[core]    <= test.cmd.dst_base;
    @(posedge clk);
    timeout = 0;
    while (!idle[core] && timeout < CASE_TIMEOUT) begin
      @(posedge clk);
      timeout++;
    end
    cycles = cycle - start;
    if (!idle[core]) begin
      $display("%s: no idle after %0d cycles", test.name, CASE_TIMEOUT);
      errors++;
    end
    for (int i = 0; i < SHA_DIGEST_WORDS; i++) begin
      value = mem[core][test.cmd.dst_base+opaddr_t'(i)];
      if (value !== test.digest[i]) begin
        $display("%s: digest word %0d is %h, expected %h", test.name, i, value, test.digest[i]);
        errors++;
      end
    end
    if (write_count[core] != SHA_DIGEST_WORDS || strobe_count[core] != SHA_DIGEST_WORDS ||
        stray_writes[core] != 0) begin
      $display("%s: %0d writes, %0d strobes, %0d out of order", test.name, write_count[core],
               strobe_count[core], stray_writes[core]);
      errors++;
    end
    if (test.cycles >= 0 && cycles != longint'(test.cycles)) begin
      $display("%s: %0d cycles, expected %0d", test.name, cycles, test.cycles);
      errors++;
    end
    if (test.match != "-") begin
      if (!case_cycles.exists(test.match)) begin
        $display("%s: no case %s to compare with", test.name, test.match);
        errors++;
      end else if (cycles != case_cycles[test.match]) begin
        $display("%s: %0d cycles, %s took %0d", test.name, cycles, test.match,
                 case_cycles[test.match]);
        errors++;
      end
    end
    case_cycles[test.name] = cycles;
    refuse_pct[core]   <= 0;
    next_pattern[core] <= 0;
  endtask

  // Cases of one core run back to back, both cores side by side
  task automatic run_core(input int unsigned core, input int unsigned count);
    int unsigned errors;
    longint      cycles;
    for (int index = 0; index < count; index++) begin
      if (group_cases[index].core == core) begin
        run_case(group_cases[index], errors, cycles);
        report(group_cases[index].name, errors, cycles);
      end
    end
  endtask

  // The first case is cut by reset, which must leave exactly the given
  // number of digest words written, and the second is offered in the first
  // cycle after reset.
  task automatic run_reset_group(input int unsigned cut, input int unsigned writes);
    case_t       test;
    int unsigned errors;
    longint      cycles;

    test   = group_cases[0];
    errors = 0;
    cmd_valid[0] <= 1'b1;
    cmd[0]       <= test.cmd;
    @(posedge clk);
    while (!cmd_ready[0]) @(posedge clk);
    cmd_valid[0]   <= 1'b0;
    write_count[0] <= 0;
    wait_cycles(cut);
    rst_n        <= 1'b0;
    cmd_valid[0] <= 1'b1;
    cmd[0]       <= group_cases[1].cmd;
    @(posedge clk);
    repeat (RESET_CYCLES) begin
      if (cmd_ready != '0 || mem_rd_valid != '0 || mem_wr_valid != '0 || idle != '0) begin
        $display("%s: ports active in reset", test.name);
        errors++;
      end
      @(posedge clk);
    end
    rst_n <= 1'b1;
    if (write_count[0] != writes) begin
      $display("%s: %0d digest words written before reset, expected %0d", test.name,
               write_count[0], writes);
      errors++;
    end
    for (int i = 0; i < SHA_DIGEST_WORDS; i++) begin
      if ((mem[0][test.cmd.dst_base+opaddr_t'(i)] === test.digest[i]) != (i < writes)) begin
        $display("%s: digest word %0d is %h", test.name, i, mem[0][test.cmd.dst_base+opaddr_t'(i)]);
        errors++;
      end
    end
    report(test.name, errors, longint'(cut));
    run_case(group_cases[1], errors, cycles);
    report(group_cases[1].name, errors, cycles);
  endtask

  task automatic read_words(input int file, input int unsigned count, output word_t words[$]);
    word_t value;
    int    code;
    words = {};
    for (int i = 0; i < count; i++) begin
      code = $fscanf(file, "%h", value);
      if (code != 1) $fatal(1, "short word list");
      words.push_back(value);
    end
  endtask

  task automatic run_vectors(input string path);
    int          file;
    int          code;
    string       keyword;
    string       group_name;
    int unsigned cut;
    int unsigned writes;
    int unsigned count;
    int unsigned core;
    int unsigned refuse;
    int unsigned s0_base;
    int unsigned s0_words;
    int unsigned s1_base;
    int unsigned s1_words;
    int unsigned msg_base;
    int unsigned msg_bytes;
    int unsigned dst_base;
    int unsigned addr;
    int          cycles;
    int unsigned grant_pattern;
    string       match;
    int unsigned case_count;
    word_t       words         [$];

    file = $fopen(path, "r");
    if (file == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "cannot open vector file %s", path);
    end
    case_count = 0;
    forever begin
      code = $fscanf(file, "%s", keyword);
      if (code != 1) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "vector file ends without the done line");
      end
      if (keyword == "done") break;

      if (keyword == "group") begin
        code = $fscanf(file, "%s %d %d %d", group_name, cut, writes, count);
        if (code != 4 || count > MAX_CASES) $fatal(1, "bad group line");
        case_count = 0;
      end else if (keyword == "case") begin
        code = $fscanf(
            file,
            "%s %d %d %d %d %d %d %d %d %d %d %d %s",
            group_cases[case_count].name,
            core,
            refuse,
            s0_base,
            s0_words,
            s1_base,
            s1_words,
            msg_base,
            msg_bytes,
            dst_base,
            cycles,
            grant_pattern,
            match
        );
        if (code != 13 || core >= CORES) $fatal(1, "bad case line in %s", group_name);
        group_cases[case_count].pattern          = grant_pattern;
        group_cases[case_count].match            = match;
        group_cases[case_count].core             = core;
        group_cases[case_count].refuse           = refuse;
        group_cases[case_count].cycles           = cycles;
        group_cases[case_count].cmd.seg[0].base  = opaddr_t'(s0_base);
        group_cases[case_count].cmd.seg[0].words = seg_words_t'(s0_words);
        group_cases[case_count].cmd.seg[1].base  = opaddr_t'(s1_base);
        group_cases[case_count].cmd.seg[1].words = seg_words_t'(s1_words);
        group_cases[case_count].cmd.msg_base     = opaddr_t'(msg_base);
        group_cases[case_count].cmd.msg_bytes    = msg_bytes_t'(msg_bytes);
        group_cases[case_count].cmd.dst_base     = opaddr_t'(dst_base);
      end else if (keyword == "load") begin
        code = $fscanf(file, "%d %d", addr, count);
        if (code != 2) $fatal(1, "bad load line in %s", group_name);
        read_words(file, count, words);
        core = group_cases[case_count].core;
        for (int i = 0; i < count; i++) mem[core][opaddr_t'(addr+i)] = words[i];
      end else if (keyword == "digest") begin
        read_words(file, SHA_DIGEST_WORDS, words);
        for (int i = 0; i < SHA_DIGEST_WORDS; i++) group_cases[case_count].digest[i] = words[i];
        // Digest words start as random, so a missing write is seen
        core = group_cases[case_count].core;
        for (int i = 0; i < SHA_DIGEST_WORDS; i++) begin
          mem[core][group_cases[case_count].cmd.dst_base+opaddr_t'(i)] = {$urandom, $urandom};
        end
        case_count++;
      end else if (keyword == "endgroup") begin
        if (cut != 0) begin
          run_reset_group(cut, writes);
        end else begin
          fork
            run_core(0, case_count);
            run_core(1, case_count);
          join
        end
      end else begin
        $fatal(1, "unknown keyword %s", keyword);
      end
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  string path;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: the bench ran %0d cycles", WATCHDOG_CYCLES);
    end
  end

  initial begin
    cmd_valid = '0;
    cmd       = '0;
    for (int core = 0; core < CORES; core++) begin
      for (int addr = 0; addr < MEM_WORDS; addr++) mem[core][addr] = {$urandom, $urandom};
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("0 passed, 1 failed");
      $fatal(1, "no +vectors= file given");
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_vectors(path);
    $display("reads refused: %0d on core 0, %0d on core 1", reads_refused[0], reads_refused[1]);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("SHA-512 bench failed");
    end
    $finish;
  end

endmodule
