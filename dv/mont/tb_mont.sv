// =============================================================================
// tb_mont.sv : Montgomery array testbench
// =============================================================================

module tb_mont;

  import ipk_pkg::*;

  localparam int unsigned NT = NUM_THREADS;
  localparam int unsigned NUM_PE = 16;
  localparam int unsigned W = 64;
  localparam int unsigned PART_WORDS = 4096;
  localparam int unsigned TARGET_2048 = 240;
  localparam int unsigned TARGET_PAIR = 110;
  localparam int unsigned TARGET_LANES = 18;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 4_000_000;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic        [NT-1:0]               issue_valid;
  logic        [NT-1:0]               issue_ready;
  mont_issue_t [NT-1:0]               issue;
  logic        [NT-1:0]               idle;
  logic        [NT-1:0]               src_done;
  logic        [NT-1:0][  1:0]        rd_valid;
  opaddr_t     [NT-1:0][  1:0]        rd_addr;
  logic        [NT-1:0][  1:0][W-1:0] rd_data;
  logic        [NT-1:0]               wr_valid;
  opaddr_t     [NT-1:0]               wr_addr;
  logic        [NT-1:0][W-1:0]        wr_data;
  logic        [NT-1:0]               clear;
  logic        [NT-1:0]               clear_busy;
  logic        [NT-1:0][  5:0]        lane_valid;
  opaddr_t     [NT-1:0][  5:0]        lane_addr;
  logic        [NT-1:0]               wq_overflow;

  ipk_mont_array #(
      .WORD_W(W),
      .NUM_PE(NUM_PE)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_issue_valid(issue_valid),
      .o_issue_ready(issue_ready),
      .i_issue      (issue),
      .o_idle       (idle),
      .o_src_done   (src_done),
      .o_rd_valid   (rd_valid),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .o_wr_valid   (wr_valid),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .i_lane_valid (lane_valid),
      .i_lane_addr  (lane_addr),
      .i_clear      (clear),
      .o_clear_busy (clear_busy),
      .o_wq_overflow(wq_overflow)
  );

  // ---------------------------------------------------------------------------
  // ALU lane requests
  // ---------------------------------------------------------------------------
  // While a group turns the lane on, each of the six ports asks for a bank
  // with odds of one half, from a fixed xorshift sequence per thread.
  logic [NT-1:0] lane_on = '0;
  localparam logic [63:0] LANE_SEED[NT] = '{64'h9e3779b97f4a7c15, 64'hd1b54a32d192ed03};
  logic [63:0] lane_state[NT] = LANE_SEED;
  always @(negedge clk) begin
    for (int t = 0; t < NT; t++) begin
      lane_state[t] = lane_state[t] ^ (lane_state[t] << 13);
      lane_state[t] = lane_state[t] ^ (lane_state[t] >> 7);
      lane_state[t] = lane_state[t] ^ (lane_state[t] << 17);
      lane_valid[t] = lane_on[t] ? lane_state[t][5:0] : '0;
      for (int port = 0; port < 6; port++) begin
        lane_addr[t][port] = opaddr_t'(lane_state[t][16+OPMEM_BANK_W*port+:OPMEM_BANK_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand memory partitions, two-cycle read latency
  // ---------------------------------------------------------------------------
  logic [W-1:0] mem[NT][PART_WORDS];
  logic [W-1:0] rd_stage_r[NT][2];
  int passed = 0;
  int failed = 0;
  int bank_errors = 0;

  always @(posedge clk) begin
    for (int t = 0; t < NT; t++) begin
      for (int port = 0; port < 2; port++) begin
        rd_stage_r[t][port] <= rd_valid[t][port] ? mem[t][rd_addr[t][port]] : 'x;
        rd_data[t][port]    <= rd_stage_r[t][port];
      end
      if (wr_valid[t]) begin
        mem[t][wr_addr[t]] <= wr_data[t];
      end
    end
  end

  // Bank rule of the partition: the accesses of one cycle use distinct banks
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NT; t++) begin
        logic [OPMEM_BANKS-1:0] used;
        logic                   clash;
        used  = '0;
        clash = 1'b0;
        for (int port = 0; port < 2; port++) begin
          if (rd_valid[t][port]) begin
            clash = clash || used[rd_addr[t][port][OPMEM_BANK_W-1:0]];
            used[rd_addr[t][port][OPMEM_BANK_W-1:0]] = 1'b1;
          end
        end
        if (wr_valid[t]) begin
          clash = clash || used[wr_addr[t][OPMEM_BANK_W-1:0]];
        end
        if (clash) begin
          bank_errors++;
          if (bank_errors <= 5) begin
            $error("thread %0d: two accesses to one bank in cycle %0d", t, cycle);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  typedef struct {
    byte          kind;
    logic [W-1:0] v[19];
  } cmd_t;

  cmd_t  cmds         [NT]                 [$];
  string case_names   [ $];
  string case_families[ $];
  int    issues       [NT] = '{default: 0};

  task automatic read_commands(string path);
    int    fd;
    string line;
    int    count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      cmd_t  cmd;
      int    t;
      string name;
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      cmd.kind = line[0];
      case (line[0])
        "P", "E", "V":
        count = $sscanf(line.substr(2, line.len() - 1), "%d %h %h", t, cmd.v[0], cmd.v[1]);
        "C", "W":
        count = $sscanf(line.substr(2, line.len() - 1), "%d %h %d", t, cmd.v[0], cmd.v[1]);
        "K": begin
          string family;
          count =
              $sscanf(line.substr(2, line.len() - 1), "%d %s %s %d", t, family, name, cmd.v[1]) - 1;
          cmd.v[0] = case_names.size();
          case_names.push_back(name);
          case_families.push_back(family);
        end
        "S": count = $sscanf(line.substr(2, line.len() - 1), "%d", t) + 2;
        "A": count = $sscanf(line.substr(2, line.len() - 1), "%d %h", t, cmd.v[0]) + 1;
        "G", "L": count = $sscanf(line.substr(2, line.len() - 1), "%d %d", t, cmd.v[0]) + 1;
        "I":
        count = $sscanf(
            line.substr(
                2, line.len() - 1
            ),
            "%d %d %d %d %d %d %d %h %h %h %h %h %h %h %h %h %h %h %h",
            t,
            cmd.v[0],
            cmd.v[1],
            cmd.v[2],
            cmd.v[3],
            cmd.v[4],
            cmd.v[5],
            cmd.v[6],
            cmd.v[7],
            cmd.v[8],
            cmd.v[9],
            cmd.v[10],
            cmd.v[11],
            cmd.v[12],
            cmd.v[13],
            cmd.v[14],
            cmd.v[15],
            cmd.v[16],
            cmd.v[17]
        ) - 16;
        default: count = 0;
      endcase
      if (count != 3 || t < 0 || t >= NT) begin
        $fatal(1, "unparsed command line: %s", line);
      end
      cmds[t].push_back(cmd);
      issues[t] += int'(cmd.kind == "I");
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Issue-time input bounds
  // ---------------------------------------------------------------------------
  logic [W-1:0] modulus[NT][4][$];

  // Compares the s+3 word register at base with the modulus, returns 1 if below
  function automatic bit below_modulus(int t, int sel, int base, int words);
    for (int i = words + 2; i >= 0; i--) begin
      logic [W-1:0] value;
      logic [W-1:0] limit;
      value = mem[t][(base+i)%PART_WORDS];
      limit = (i < modulus[t][sel].size()) ? modulus[t][sel][i] : '0;
      if (value != limit) begin
        return value < limit;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_bounds(int t, mont_issue_t req);
    int words = int'(req.words);
    // A chained train takes the previous result, which is below X by the
    // bound of MM, and the operand memory may not hold it yet
    if (req.b_chain) begin
      return;
    end
    if (req.op == MONT_MLOAD) begin
      modulus[t][req.mod_sel[0]].delete();
      for (int i = 0; i < words; i++) begin
        modulus[t][req.mod_sel[0]].push_back(mem[t][(int'(req.a_base[0])+i)%PART_WORDS]);
      end
      return;
    end
    for (int m = 0; m <= int'(req.count_m1); m++) begin
      if (req.op == MONT_MM) begin
        // X = 2^(64(s+2)+16): the top word of each s+3 word input holds 16 bits
        if ((mem[t][(int'(req.a_base[m])+words+2)%PART_WORDS] >> 16) != 0
            || (mem[t][(int'(req.b_base[m])+words+2)%PART_WORDS] >> 16) != 0) begin
          failed++;
          $error("thread %0d: MM input not below X at issue", t);
        end
      end
      if (req.op == MONT_MMX) begin
        if (!below_modulus(t, int'(req.mod_sel[m]), int'(req.b_base[m]), words)) begin
          failed++;
          $error("thread %0d: MMX input B not below N at issue", t);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Last write cycle of every word, for issue on partly written sources
  // ---------------------------------------------------------------------------
  longint unsigned written_at[NT] [PART_WORDS];
  longint unsigned issued_at [NT];

  always @(posedge clk) begin
    for (int t = 0; t < NT; t++) begin
      if (wr_valid[t]) begin
        written_at[t][wr_addr[t]] <= cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result registers and write queue
  // ---------------------------------------------------------------------------
  // Every issue gives each of its destinations a register number, and each
  // word address keeps the (register, word) pairs that will write it in issue
  // order. A write takes the oldest pair of its address, because the result
  // writes of a thread's trains do not overlap. A word is keyed as register
  // times REG_SPAN plus its index, which covers the 132 words of the largest
  // MUL result.
  localparam int unsigned REG_SPAN = 256;

  int          reg_next      [NT];
  int          reg_words     [NT]     [int];
  int          reg_count     [NT]     [int];
  bit          reg_word_done [NT]     [longint];
  longint      addr_regs     [NT]     [PART_WORDS] [$];
  int          reg_at_base   [NT]     [PART_WORDS];
  int          order_errors  [NT];
  int          release_errors[NT];
  int          wq_passes     [NT];
  int unsigned overflows     [NT];
  int unsigned wq_most       [NT];

  // Count checks, keyed as register times REG_SPAN plus count
  longint      release_watch [NT]     [         $];

  // Named cases, judged by family at the end of the run
  int          case_on       [NT];
  int          case_errors   [NT];
  int          case_most     [NT];
  int          case_passes   [NT];
  string       family_order  [ $];
  bit          family_asks   [string];
  int          family_errors [NT]     [string];
  int          family_passes [NT]     [string];
  int          family_most   [NT]     [string];

  function automatic void map_train(int t, mont_issue_t req);
    if (req.op == MONT_MLOAD) begin
      return;
    end
    for (int m = 0; m <= int'(req.count_m1); m++) begin
      int id;
      int width;
      id = reg_next[t]++;
      width = (req.op == MONT_MUL) ? int'(req.rows) + int'(req.words) : int'(req.words) + 3;
      reg_words[t][id] = width;
      reg_count[t][id] = 0;
      reg_at_base[t][int'(req.d_base[m])] = id;
      for (int j = 0; j < width; j++) begin
        addr_regs[t][(int'(req.d_base[m])+j)%PART_WORDS].push_back(longint'(id) * REG_SPAN + j);
      end
    end
  endfunction

  function automatic void register_fault(int t, string text);
    if (case_on[t] != 0) begin
      case_errors[t]++;
      if (case_errors[t] <= 10) begin
        $display("thread %0d case %s: %s", t, case_names[case_on[t]-1], text);
      end
    end else begin
      order_errors[t]++;
      if (order_errors[t] <= 10) begin
        $error("thread %0d: %s", t, text);
      end
    end
  endfunction

  function automatic void registers_reset();
    for (int t = 0; t < NT; t++) begin
      for (int i = 0; i < PART_WORDS; i++) begin
        addr_regs[t][i].delete();
      end
      reg_word_done[t].delete();
      release_watch[t].delete();
      case_on[t] = 0;
    end
  endfunction

  for (genvar t = 0; t < NT; t++) begin : g_registers
    always @(posedge clk) begin
      if (rst_n) begin
        int queued;

        // Occupancy and dropped words
        queued = $countones(dut.g_thread[t].u_out.u_wq.valid_r);
        if (queued > wq_most[t]) wq_most[t] = queued;
        if (case_on[t] != 0 && queued > case_most[t]) case_most[t] = queued;
        if (wq_overflow[t]) begin
          if (case_on[t] != 0) begin
            register_fault(t, $sformatf("result word dropped in cycle %0d", cycle));
          end else begin
            overflows[t]++;
          end
        end

        if (wr_valid[t]) begin
          longint key;
          int     id;
          int     word;

          // A write that leaves the oldest queued word of another register behind
          if (dut.g_thread[t].u_out.u_wq.valid_r[0]
              && (dut.g_thread[t].u_out.u_wq.addr_r[0] != wr_addr[t])
              && (addr_regs[t][dut.g_thread[t].u_out.u_wq.addr_r[0]].size() != 0)
              && (addr_regs[t][wr_addr[t]].size() != 0)
              && (addr_regs[t][dut.g_thread[t].u_out.u_wq.addr_r[0]][0] / REG_SPAN
                  != addr_regs[t][wr_addr[t]][0] / REG_SPAN)) begin
            wq_passes[t]++;
            if (case_on[t] != 0) case_passes[t]++;
          end

          // Low word first within the register
          if (addr_regs[t][wr_addr[t]].size() == 0) begin
            register_fault(t, $sformatf(
                           "write to %03h in cycle %0d outside every destination", wr_addr[t], cycle
                           ));
          end else begin
            key  = addr_regs[t][wr_addr[t]].pop_front();
            id   = int'(key / REG_SPAN);
            word = int'(key % REG_SPAN);
            for (int j = 0; j < word; j++) begin
              if (!reg_word_done[t].exists(longint'(id) * REG_SPAN + j)) begin
                register_fault(t, $sformatf(
                               "word %0d of the register at %03h written in cycle %0d before word %0d",
                               word,
                               wr_addr[t] - opaddr_t'(word),
                               cycle,
                               j
                               ));
                break;
              end
            end
            reg_word_done[t][key] = 1'b1;
            reg_count[t][id]++;

            // Consumers released on the word count of this register
            for (int k = release_watch[t].size() - 1; k >= 0; k--) begin
              if (release_watch[t][k] == longint'(id) * REG_SPAN + reg_count[t][id]) begin
                for (int j = 0; j < reg_count[t][id]; j++) begin
                  if (!reg_word_done[t].exists(longint'(id) * REG_SPAN + j)) begin
                    register_fault(t, $sformatf(
                                   "count %0d of the register at %03h reached in cycle %0d without word %0d",
                                   reg_count[t][id],
                                   wr_addr[t] - opaddr_t'(word),
                                   cycle,
                                   j
                                   ));
                    if (case_on[t] == 0) release_errors[t]++;
                    break;
                  end
                end
                release_watch[t].delete(k);
              end
            end
            if (reg_count[t][id] == reg_words[t][id]) begin
              for (int j = 0; j < reg_words[t][id]; j++) begin
                reg_word_done[t].delete(longint'(id) * REG_SPAN + j);
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Access trace, compared between runs by the make target
  // ---------------------------------------------------------------------------
  int trace_fd = 0;
  bit trace_on = 1'b1;

  always @(posedge clk) begin
    if (trace_fd != 0 && trace_on && rst_n) begin
      for (int t = 0; t < NT; t++) begin
        if (issue_valid[t] && issue_ready[t]) begin
          $fdisplay(trace_fd, "%0d %0d issue", t, cycle);
        end
        for (int port = 0; port < 2; port++) begin
          if (rd_valid[t][port]) begin
            $fdisplay(trace_fd, "%0d %0d read %03h", t, cycle, rd_addr[t][port]);
          end
        end
        if (wr_valid[t]) begin
          $fdisplay(trace_fd, "%0d %0d write %03h", t, cycle, wr_addr[t]);
        end
        if (src_done[t]) begin
          $fdisplay(trace_fd, "%0d %0d sources read", t, cycle);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source reads ended
  // ---------------------------------------------------------------------------
  // Every issued train gets the list of reads its row 0 must make. A read is
  // matched to the oldest open train that still expects its address, and the
  // report of a train must find its list empty. A read that no open train
  // expects came after the report of its train.
  int              src_need        [NT] [longint];
  int              src_left        [NT] [longint];
  longint          src_oldest      [NT];
  longint          src_next        [NT];
  longint          src_streams     [NT];
  opaddr_t         src_prev_d      [NT] [TRAIN_MAX];
  mont_issue_t     src_issue       [NT] [longint];
  longint unsigned src_last_done   [NT];
  longint          src_fed_order   [NT] [        $];
  longint          src_feeding     [NT];
  int              src_errors = 0;
  int              src_reports = 0;

  function automatic void src_expect(int t, longint train, opaddr_t addr);
    longint key;
    key = train * PART_WORDS + longint'(addr);
    if (src_need[t].exists(key)) begin
      src_need[t][key]++;
    end else begin
      src_need[t][key] = 1;
    end
    src_left[t][train]++;
  endfunction

  function automatic void src_fail(string text);
    src_errors++;
    if (src_errors <= 10) begin
      $error("%s", text);
    end
  endfunction

  // Reads of row 0 that do not depend on the link
  function automatic void src_plan(int t, longint train, mont_issue_t req);
    int words = int'(req.words);
    int pre = (req.op == MONT_MM) ? 1 : ((req.op == MONT_MMX) ? 6 : 0);
    int bwords = (req.op == MONT_MM) ? words + 3 : words;
    src_left[t][train]  = 0;
    src_issue[t][train] = req;
    if (req.op == MONT_MLOAD) begin
      for (int j = 0; j < words; j++) begin
        src_expect(t, train, req.a_base[0] + opaddr_t'(j));
      end
      src_expect(t, train, req.b_base[0]);
      return;
    end
    for (int m = 0; m <= int'(req.count_m1); m++) begin
      bit square;
      square = req.b_chain && (req.a_base[m] == req.b_base[m]);
      if (!req.b_chain) begin
        for (int j = 0; j < pre; j++) begin
          src_expect(t, train, req.b_base[m]);
        end
        for (int j = 0; j < bwords; j++) begin
          src_expect(t, train, req.b_base[m] + opaddr_t'(j));
        end
      end
      if (!square) begin
        for (int x = 0; x < int'(req.rows); x++) begin
          src_expect(t, train, req.a_base[m] + opaddr_t'(x));
        end
      end
    end
    for (int m = 0; m < TRAIN_MAX; m++) begin
      src_prev_d[t][m] = req.d_base[m];
    end
  endfunction

  // A chained train that misses the link reads the previous result instead
  function automatic void src_plan_memory(int t, longint train, mont_issue_t req,
                                          opaddr_t prev_d[TRAIN_MAX]);
    int words = int'(req.words);
    for (int m = 0; m <= int'(req.count_m1); m++) begin
      src_expect(t, train, prev_d[m]);
      for (int j = 0; j < words + 3; j++) begin
        src_expect(t, train, prev_d[m] + opaddr_t'(j));
      end
      if (req.a_base[m] == req.b_base[m]) begin
        for (int x = 0; x < int'(req.rows); x++) begin
          src_expect(t, train, prev_d[m] + opaddr_t'(x));
        end
      end
    end
  endfunction

  function automatic void src_reset();
    for (int t = 0; t < NT; t++) begin
      src_need[t].delete();
      src_left[t].delete();
      src_issue[t].delete();
      src_oldest[t]    = 0;
      src_next[t]      = 0;
      src_streams[t]   = 0;
      src_last_done[t] = 0;
      src_feeding[t]   = 0;
      src_fed_order[t].delete();
    end
  endfunction

  opaddr_t src_chain_d[NT][longint][TRAIN_MAX];

  for (genvar t = 0; t < NT; t++) begin : g_src
    always @(posedge clk) begin
      if (rst_n) begin
        // Report, ahead of the accesses of the same cycle
        if (src_done[t]) begin
          src_reports++;
          if (src_last_done[t] != 0 && cycle - src_last_done[t] < 2) begin
            src_fail($sformatf("thread %0d: two reports in one slot", t));
          end
          src_last_done[t] = cycle;
          if (src_oldest[t] >= src_next[t]) begin
            src_fail($sformatf("thread %0d: report in cycle %0d without an open train", t, cycle));
          end else if (src_oldest[t] >= src_streams[t]) begin
            src_fail($sformatf("thread %0d: report in cycle %0d before the stream started", t, cycle
                     ));
          end else begin
            if (src_left[t][src_oldest[t]] != 0) begin
              src_fail($sformatf(
                       "thread %0d: report in cycle %0d with %0d reads to come",
                       t,
                       cycle,
                       src_left[t][src_oldest[t]]
                       ));
            end
            src_left[t].delete(src_oldest[t]);
            src_issue[t].delete(src_oldest[t]);
            src_chain_d[t].delete(src_oldest[t]);
            src_oldest[t]++;
          end
        end

        // Issue
        if (issue_valid[t] && issue_ready[t]) begin
          for (int m = 0; m < TRAIN_MAX; m++) begin
            src_chain_d[t][src_next[t]][m] = src_prev_d[t][m];
          end
          src_plan(t, src_next[t], issue[t]);
          src_next[t]++;
        end

        // Link or memory, as the array decides at the stream start
        if (dut.g_thread[t].u_feed.stream_start) begin
          longint train;
          train = src_streams[t];
          if (train >= src_next[t]) begin
            src_fail($sformatf("thread %0d: train stream without an issue", t));
          end else if (src_issue[t][train].b_chain && !dut.g_thread[t].u_feed.queued_chain_r) begin
            opaddr_t prev_d[TRAIN_MAX];
            for (int m = 0; m < TRAIN_MAX; m++) begin
              prev_d[m] = src_chain_d[t][train][m];
            end
            src_plan_memory(t, train, src_issue[t][train], prev_d);
          end
          if (train < src_next[t] && src_issue[t][train].op != MONT_MLOAD) begin
            src_fed_order[t].push_back(train);
          end
          src_streams[t]++;
        end

        // Row 0 items, each taken by a PE before the report of its train,
        // which covers the link words of a chained train
        if (dut.feed_valid[t] != '0 && (dut.phase_r == t[0])) begin
          if (dut.feed_valid[t][0] && dut.feed_ctrl[t][0].seg == '0 && dut.feed_ctrl[t][0].idx == '0
              && (dut.feed_ctrl[t][0].pre || dut.feed_ctrl[t][0].op == MONT_MUL)) begin
            if (src_fed_order[t].size() == 0) begin
              src_fail($sformatf("thread %0d: row 0 item without a started train", t));
            end else begin
              src_feeding[t] = src_fed_order[t].pop_front();
            end
          end
          if (src_feeding[t] < src_oldest[t]) begin
            src_fail($sformatf(
                     "thread %0d: row 0 item in cycle %0d after the report of its train", t, cycle
                     ));
          end
        end

        // Reads, matched to the oldest open train
        for (int port = 0; port < 2; port++) begin
          if (rd_valid[t][port]) begin
            bit found;
            found = 1'b0;
            for (longint train = src_oldest[t]; train < src_next[t] && !found; train++) begin
              longint key;
              key = train * PART_WORDS + longint'(rd_addr[t][port]);
              if (src_need[t].exists(key) && src_need[t][key] > 0) begin
                src_need[t][key]--;
                src_left[t][train]--;
                found = 1'b1;
              end
            end
            if (!found) begin
              src_fail($sformatf(
                       "thread %0d: read %03h in cycle %0d belongs to no open train",
                       t,
                       rd_addr[t][port],
                       cycle
                       ));
            end
          end
        end

      end
    end
  end

  // ---------------------------------------------------------------------------
  // Measured streams
  // ---------------------------------------------------------------------------
  int              group_id   [NT];
  opaddr_t         watch_addr [NT] [$];
  longint unsigned done_cycle [NT] [$];
  longint unsigned start_cycle[NT] [$];

  task automatic judge(string name, bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  always @(posedge clk) begin
    for (int t = 0; t < NT; t++) begin
      if (wr_valid[t] && watch_addr[t].size() != 0 && wr_addr[t] == watch_addr[t][0]) begin
        void'(watch_addr[t].pop_front());
        done_cycle[t].push_back(cycle);
      end
    end
  end

  task automatic report_group(int t, int id);
    longint unsigned gap;
    longint unsigned worst;
    longint unsigned total;
    longint unsigned mean;
    int              n;
    string           name;
    worst = 0;
    total = 0;
    n     = done_cycle[t].size();
    if (id == 5) begin
      for (int i = 0; i < n; i++) begin
        gap = done_cycle[t][i] - start_cycle[t][i];
        if (gap > worst) worst = gap;
      end
      $display("PERF thread %0d: single 256-bit MM (s = 4) on an idle thread, latency %0d cycles",
               t, worst);
      passed++;
      done_cycle[t].delete();
      start_cycle[t].delete();
      return;
    end
    if (n < 3) begin
      failed++;
      $error("thread %0d group %0d: only %0d completions seen", t, id, n);
      return;
    end
    for (int i = 2; i < n; i++) begin
      gap   = done_cycle[t][i] - done_cycle[t][i-1];
      total = total + gap;
      if (gap > worst) worst = gap;
    end
    mean = total / (longint'(n) - longint'(2));
    if (id == 1) begin
      $display(
          "PERF thread %0d: independent 2048-bit MM, %0d completions, steady period mean %0d max %0d cycles (limit %0d)",
          t, n, mean, worst, TARGET_2048);
      judge($sformatf("2048-bit MM period within %0d cycles", TARGET_2048),
            worst <= longint'(TARGET_2048));
    end else if (id == 2) begin
      $display(
          "PERF thread %0d: dependent 2048-bit MM chain, issued after the drain, period mean %0d max %0d cycles",
          t, mean, worst);
    end else if (id == 3) begin
      $display(
          "PERF thread %0d: dependent 2048-bit MM chain, issued once word 1 is written, period mean %0d max %0d cycles",
          t, mean, worst);
    end else if (id == 4) begin
      $display(
          "PERF thread %0d: dependent 1024-bit MM pair chain, chained trains, period mean %0d max %0d cycles (limit %0d)",
          t, mean, worst, TARGET_PAIR);
      judge($sformatf("1024-bit MM pair chain period within %0d cycles", TARGET_PAIR),
            worst <= longint'(TARGET_PAIR));
    end else if (id == 6) begin
      $display(
          "PERF thread %0d: dependent 1024-bit MM pair chain, chained trains, two modulus entries, period mean %0d max %0d cycles (limit %0d)",
          t, mean, worst, TARGET_PAIR);
      name =
          $sformatf("1024-bit MM pair chain with two moduli period within %0d cycles", TARGET_PAIR);
      judge(name, worst <= longint'(TARGET_PAIR));
    end else if (id == 9) begin
      $display(
          "PERF thread %0d: dependent 1024-bit MM pair chain, five chained squarings and one chained multiply taking only B from the link, period mean %0d max %0d cycles (limit %0d)",
          t, mean, worst, TARGET_PAIR);
      name =
          $sformatf("1024-bit MM pair chain with multiplies period within %0d cycles", TARGET_PAIR);
      judge(name, worst <= longint'(TARGET_PAIR));
    end else if (id == 10 || id == 11) begin
      int              products;
      longint unsigned tenths;
      // The rate of a stream is judged on the mean period, because the write
      // queue shifts single completions by a cycle or two
      products = (id == 10) ? 2 : 4;
      tenths   = (total * 20) / (longint'(products) * (longint'(n) - longint'(2)));
      $display(
          "PERF thread %0d: independent 256-bit MM (s = 4), %0d-operation trains on two lanes, period mean %0d max %0d cycles, %0d.%0d cycles per two products (limit %0d)",
          t, products, mean, worst, tenths / 10, tenths % 10, TARGET_LANES);
      name = $sformatf(
          "two-lane %0d-operation trains at s = 4 within %0d cycles per two products",
          products,
          TARGET_LANES
      );
      judge(name, tenths <= longint'(TARGET_LANES * 10));
    end else if (id == 7) begin
      $display(
          "PERF thread %0d: dependent 2048-bit MM chain, chained trains, period mean %0d max %0d cycles",
          t, mean, worst);
    end else begin
      $display(
          "PERF thread %0d: dependent 1024-bit MM pair chain, issued once word 1 is written, period mean %0d max %0d cycles",
          t, mean, worst);
    end
    done_cycle[t].delete();
    start_cycle[t].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Result words per slot and lane activity
  // ---------------------------------------------------------------------------
  logic [NUM_PE-1:0] emit_valid_probe;
  logic [NUM_PE-1:0] emit_thread_probe;
  int emit_most = 0;
  int lane_trains[NT];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NT; t++) begin
        int count;
        count = 0;
        for (int p = 0; p < NUM_PE; p++) begin
          count += int'(emit_valid_probe[p] && (emit_thread_probe[p] == t[0]));
        end
        if (count > emit_most) begin
          emit_most = count;
        end
        if (count > 2) begin
          failed++;
          $error("thread %0d: %0d result words in cycle %0d", t, count, cycle);
        end
      end
    end
  end


  for (genvar p = 0; p < NUM_PE; p++) begin : g_emit_probe
    assign emit_valid_probe[p]  = dut.g_pe[p].u_pe.o_emit_valid;
    assign emit_thread_probe[p] = dut.g_pe[p].u_pe.o_emit_thread;
  end

  for (genvar t = 0; t < NT; t++) begin : g_lane_count
    always @(posedge clk) begin
      if (rst_n && dut.g_thread[t].u_feed.stream_start && dut.g_thread[t].u_feed.queued_two_r) begin
        lane_trains[t]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row spacing of thread 0, from the PE issue points
  // ---------------------------------------------------------------------------
  longint unsigned row_start;
  int              row_last = -1;
  int              spacing_min = 1 << 30;
  int              spacing_max = 0;

  for (genvar p = 0; p < NUM_PE; p++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && dut.g_pe[p].u_pe.issue && (dut.g_pe[p].u_pe.thread == 1'b0)
          && dut.g_pe[p].u_pe.item_ctrl.pre && (dut.g_pe[p].u_pe.item_ctrl.idx == '0)
          && (dut.g_pe[p].u_pe.item_ctrl.seg == '0) && (group_id[0] == 1)) begin
        if ((row_last >= 0) && (int'(dut.g_pe[p].u_pe.item_ctrl.row) == row_last + 1)) begin
          int distance;
          distance = int'(cycle - row_start);
          if (distance < spacing_min) spacing_min = distance;
          if (distance > spacing_max) spacing_max = distance;
        end
        row_start = cycle;
        row_last  = int'(dut.g_pe[p].u_pe.item_ctrl.row);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chained trains on the link and through the memory
  // ---------------------------------------------------------------------------
  int chain_issued[NT];
  int chain_link  [NT];
  int chain_memory[NT];

  for (genvar t = 0; t < NT; t++) begin : g_chain_count
    always @(posedge clk) begin
      if (rst_n && dut.g_thread[t].u_feed.stream_start
          && dut.g_thread[t].u_feed.queued_issue_r.b_chain) begin
        if (dut.g_thread[t].u_feed.queued_chain_r) begin
          chain_link[t]++;
        end else begin
          chain_memory[t]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command players, one per thread
  // ---------------------------------------------------------------------------
  task automatic play(int t);
    foreach (cmds[t][i]) begin
      cmd_t cmd;
      cmd = cmds[t][i];
      case (cmd.kind)
        "P":     mem[t][cmd.v[0][11:0]] = cmd.v[1];
        "E", "V": begin
          if (mem[t][cmd.v[0][11:0]] === cmd.v[1]) begin
            passed++;
          end else if (case_on[t] != 0) begin
            register_fault(
                t, $sformatf(
                "word %03h: got %016h expected %016h", cmd.v[0], mem[t][cmd.v[0][11:0]], cmd.v[1]));
          end else begin
            failed++;
            if (failed <= 20) begin
              $error("thread %0d word %03h: got %016h expected %016h", t, cmd.v[0],
                     mem[t][cmd.v[0][11:0]], cmd.v[1]);
            end
          end
        end
        "C": begin
          int id;
          id = reg_at_base[t][cmd.v[0][11:0]];
          if (reg_count[t][id] >= int'(cmd.v[1])) begin
            register_fault(t, $sformatf(
                           "count of the register at %03h already reached when armed", cmd.v[0]));
          end else begin
            release_watch[t].push_back(longint'(id) * REG_SPAN + longint'(cmd.v[1]));
          end
        end
        "W": begin
          int id;
          id = reg_at_base[t][cmd.v[0][11:0]];
          while (reg_count[t][id] < int'(cmd.v[1])) @(negedge clk);
        end
        "K": begin
          string name;
          string family;
          name = case_names[int'(cmd.v[0])];
          if (name != "-") begin
            family = case_families[int'(cmd.v[0])];
            if (!family_asks.exists(family)) begin
              family_order.push_back(family);
            end
            family_asks[family] = cmd.v[1][0];
            case_on[t]          = int'(cmd.v[0]) + 1;
            case_errors[t]      = 0;
            case_most[t]        = 0;
            case_passes[t]      = 0;
            // Each case sees the same ALU lane requests in every pass
            lane_state[t]       = LANE_SEED[t];
          end else if (case_on[t] != 0) begin
            name   = case_names[case_on[t]-1];
            family = case_families[case_on[t]-1];
            $display(
                "PERF thread %0d case %s: write queue holds at most %0d words, %0d writes pass an older word of another register, %0d faults",
                t, name, case_most[t], case_passes[t], case_errors[t]);
            if (!family_errors[t].exists(family)) begin
              family_errors[t][family] = 0;
              family_passes[t][family] = 0;
              family_most[t][family]   = 0;
            end
            family_errors[t][family] += case_errors[t];
            family_passes[t][family] += case_passes[t];
            if (case_most[t] > family_most[t][family]) family_most[t][family] = case_most[t];
            case_on[t] = 0;
          end
        end
        "A": begin
          while (written_at[t][cmd.v[0][11:0]] <= issued_at[t]) @(negedge clk);
        end
        "S": begin
          @(negedge clk);
          @(negedge clk);
          while (!idle[t]) @(negedge clk);
        end
        "L":     lane_on[t] = cmd.v[0][0];
        "G": begin
          if (cmd.v[0] == 0) begin
            report_group(t, group_id[t]);
          end
          group_id[t] = int'(cmd.v[0]);
        end
        "I": begin
          mont_issue_t req;
          req.op       = mont_op_e'(cmd.v[0][1:0]);
          req.mod_sel  = cmd.v[1][2*TRAIN_MAX-1:0];
          req.words    = wcount_t'(cmd.v[2]);
          req.rows     = wcount_t'(cmd.v[3]);
          req.count_m1 = cmd.v[4][1:0];
          req.b_chain  = cmd.v[5][0];
          for (int m = 0; m < TRAIN_MAX; m++) begin
            req.a_base[m] = opaddr_t'(cmd.v[6+m]);
            req.b_base[m] = opaddr_t'(cmd.v[10+m]);
            req.d_base[m] = opaddr_t'(cmd.v[14+m]);
          end
          @(negedge clk);
          issue_valid[t] = 1'b1;
          issue[t]       = req;
          while (!issue_ready[t]) @(negedge clk);
          issued_at[t] = cycle;
          chain_issued[t] += int'(req.b_chain);
          check_bounds(t, req);
          map_train(t, req);
          if (group_id[t] != 0 && req.op == MONT_MM) begin
            watch_addr[t].push_back(req.d_base[req.count_m1] + opaddr_t'(req.words) + opaddr_t'(2));
            start_cycle[t].push_back(cycle);
          end
          @(negedge clk);
          issue_valid[t] = 1'b0;
        end
        default: $fatal(1, "unknown command");
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  int reset_after = 30000;
  bit lanes_cut = 1'b0;

  // The modulus buffers are swept after reset, and the bench forgets the
  // writes and measurements of the traffic before it.
  task automatic release_reset();
    for (int t = 0; t < NT; t++) begin
      group_id[t]  = 0;
      issued_at[t] = cycle;
      watch_addr[t].delete();
      done_cycle[t].delete();
      start_cycle[t].delete();
    end
    row_last = -1;
    src_reset();
    registers_reset();
    rst_n = 1'b1;
    @(negedge clk);
    if (!clear_busy[0] || !clear_busy[1] || issue_ready != '0) begin
      failed++;
      $error("modulus buffer sweep not running after reset");
    end else begin
      passed++;
    end
    while (clear_busy != '0) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "missing +vectors=FILE");
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("trace=%s", path)) begin
      trace_fd = $fopen(path, "w");
      if (trace_fd == 0) begin
        $fatal(1, "cannot write %s", path);
      end
    end
    void'($value$plusargs("vectors=%s", path));
    read_commands(path);
    issue_valid    = '0;
    issue          = '0;
    clear          = '0;
    group_id       = '{default: 0};
    chain_issued   = '{default: 0};
    chain_link     = '{default: 0};
    chain_memory   = '{default: 0};
    lane_trains    = '{default: 0};
    reg_next       = '{default: 0};
    order_errors   = '{default: 0};
    release_errors = '{default: 0};
    wq_passes      = '{default: 0};
    overflows      = '{default: 0};
    wq_most        = '{default: 0};
    case_on        = '{default: 0};
    issued_at      = '{default: 0};
    for (int t = 0; t < NT; t++) begin
      for (int i = 0; i < PART_WORDS; i++) begin
        written_at[t][i] = 0;
      end
    end
    void'($value$plusargs("reset_after=%d", reset_after));
    repeat (4) @(negedge clk);
    release_reset();
    fork
      play(0);
      play(1);
    join
    trace_on = 1'b0;

    // The commands again, cut by a reset while both threads are busy
    fork
      begin
        fork
          play(0);
          play(1);
        join
      end
      begin
        repeat (reset_after) @(negedge clk);
        while ((idle[0] && issues[0] != 0) || (idle[1] && issues[1] != 0)) begin
          @(negedge clk);
        end
        // Cut where every thread with trains feeds a two-lane train
        while (!((dut.g_thread[0].u_feed.stage3_r[1].valid || issues[0] == 0)
                 && (dut.g_thread[1].u_feed.stage3_r[1].valid || issues[1] == 0))) begin
          @(negedge clk);
        end
        lanes_cut = 1'b1;
      end
    join_any
    disable fork;
    judge("reset cuts two-lane trains on every busy thread", lanes_cut);
    issue_valid = '0;
    rst_n       = 1'b0;
    @(negedge clk);
    repeat (3) begin
      @(negedge clk);
      if (issue_ready != '0 || rd_valid != '0 || wr_valid != '0) begin
        failed++;
        $error("ready or valid output high during reset");
      end
    end
    release_reset();
    fork
      play(0);
      play(1);
    join

    // A clear pulse empties the modulus buffer and blocks issue while it runs
    @(negedge clk);
    clear = 2'b11;
    @(negedge clk);
    clear = 2'b00;
    if (issue_ready != '0 || clear_busy != 2'b11) begin
      failed++;
      $error("clear did not hold off issue");
    end else begin
      passed++;
    end
    while (clear_busy != '0) @(negedge clk);

    if (bank_errors != 0) begin
      failed++;
    end else begin
      passed++;
    end
    for (int t = 0; t < NT; t++) begin
      judge($sformatf("thread %0d reports every train once, in issue order, after its reads", t),
            src_errors == 0 && src_oldest[t] == src_next[t]);
    end
    judge("source reads ended reported", src_reports != 0);
    $display("PERF source reads ended reported for %0d trains", src_reports);
    for (int t = 0; t < NT; t++) begin
      $display("PERF thread %0d: %0d trains on two lanes", t, lane_trains[t]);
    end
    $display("PERF at most %0d result words of one thread in one cycle", emit_most);
    $display("PERF write queue holds at most %0d and %0d words", wq_most[0], wq_most[1]);
    judge("no result word dropped by a full write queue", overflows[0] == 0 && overflows[1] == 0);
    for (int t = 0; t < NT; t++) begin
      $display("PERF thread %0d: %0d writes pass an older word of another register", t,
               wq_passes[t]);
      judge($sformatf("thread %0d writes every register low word first", t), order_errors[t] == 0);
      judge($sformatf("thread %0d consumers released on a word count find those words written", t),
            release_errors[t] == 0);
    end
    foreach (family_order[k]) begin
      for (int t = 0; t < NT; t++) begin
        string family;
        family = family_order[k];
        if (family_errors[t].exists(family)) begin
          $display(
              "PERF thread %0d cases %s: write queue holds at most %0d words, %0d writes pass an older word of another register",
              t, family, family_most[t][family], family_passes[t][family]);
          judge($sformatf("thread %0d cases %s", t, family), family_errors[t][family] == 0);
          if (family_asks[family]) begin
            judge($sformatf("thread %0d cases %s pass a waiting register", t, family),
                  family_passes[t][family] != 0);
          end
        end
      end
    end
    judge("two-lane trains run", lane_trains[0] != 0);
    for (int t = 0; t < NT; t++) begin
      if (chain_issued[t] != 0) begin
        $display("PERF thread %0d: %0d chained trains on the link, %0d through the memory", t,
                 chain_link[t], chain_memory[t]);
        judge($sformatf("thread %0d chained trains take both paths", t),
              chain_link[t] != 0 && chain_memory[t] != 0);
      end
    end
    if (spacing_max != 0) begin
      $display("PERF thread 0: 2048-bit MM row starts %0d to %0d cycles apart", spacing_min,
               spacing_max);
    end
    if (trace_fd != 0) begin
      $fclose(trace_fd);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "Montgomery array test failed");
    end
    $finish;
  end

endmodule
