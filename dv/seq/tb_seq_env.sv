// =============================================================================
// tb_seq_env.sv : one sequencer with unit, memory and thread models
// =============================================================================

module tb_seq_env
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
#(
    parameter int unsigned COPY = 0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic        [UC_AW-1:0] o_rom_addr,
    input  uc_instr_t               i_rom_data,
    input  logic                    i_go,
    output logic                    o_loaded,
    output logic                    o_done,
    output logic                    o_eof,
    output logic                    o_pass,
    output int unsigned             o_exec_cycles,
    output logic        [      7:0] o_status,
    output logic        [      7:0] o_opcode,
    output int unsigned             o_n_bytes,
    output int unsigned             o_e_bytes
);

  // ---------------------------------------------------------------------------
  // Model timing
  // ---------------------------------------------------------------------------
  localparam longint ARRAY_START = 2;
  localparam longint ARRAY_PIPE = 24;
  localparam longint ARRAY_WORD = 2;
  localparam longint REPORT_LAT = 1;
  localparam longint ALU_LAT = 3;
  localparam longint N0_CYCLES = 130;
  localparam longint SYS_LAT = 8;
  localparam int MAX_OPERANDS = 12;
  localparam int OPERAND_WORDS = 144;
  localparam int WIDE_WORDS = 72;
  localparam int WIDE = WIDE_WORDS * 64;
  localparam int MONT_WORDS = 72;
  localparam int FIFO_DEPTH = 1024;
  localparam int PREP_BASE = 192;
  localparam int PREP_WORDS = 64;
  localparam logic [7:0] RELEASE_JOB = 8'h27;
  localparam logic [12:0] RELEASE_MARK = 13'd1445;

  typedef logic [WIDE-1:0] wide_t;
  typedef logic [63:0] word64_t;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic start;
  job_params_t params;
  job_params_t job_params;
  logic params_noise;
  logic sys_valid, sys_ready, sys_done;
  sys_req_t sys;
  logic mont_valid, mont_ready, mont_idle, mont_src_done;
  mont_issue_t mont;
  logic arr_wr_valid;
  opaddr_t arr_wr_addr;
  logic alu_valid, alu_ready, alu_idle, alu_flag;
  alu_issue_t alu;
  logic [12:0] alu_xval;
  logic [1:0] alu_wr_valid;
  opaddr_t [1:0] alu_wr_addr;
  logic idle_ack;
  logic abort;
  logic aborting;

  ipk_seq #(
      .THREAD_ID(COPY)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_rom_addr     (o_rom_addr),
      .i_rom_data     (i_rom_data),
      .i_start        (start),
      .i_params       (params),
      .i_abort        (abort),
      .o_idle_ack     (idle_ack),
      .o_sys_valid    (sys_valid),
      .i_sys_ready    (sys_ready),
      .o_sys          (sys),
      .i_sys_done     (sys_done),
      .o_mont_valid   (mont_valid),
      .i_mont_ready   (mont_ready),
      .o_mont         (mont),
      .i_mont_idle    (mont_idle),
      .i_mont_src_done(mont_src_done),
      .i_arr_wr_valid (arr_wr_valid),
      .i_arr_wr_addr  (arr_wr_addr),
      .o_alu_valid    (alu_valid),
      .i_alu_ready    (alu_ready),
      .o_alu          (alu),
      .i_alu_idle     (alu_idle),
      .i_alu_flag     (alu_flag),
      .i_alu_xval     (alu_xval),
      .i_alu_wr_valid (alu_wr_valid),
      .i_alu_wr_addr  (alu_wr_addr)
  );

  // ---------------------------------------------------------------------------
  // Job data
  // ---------------------------------------------------------------------------
  logic trace;
  initial trace = $test$plusargs("trace");

  word64_t mem[4096];
  longint last_write[4096];
  int operand_count;
  string operand_kind[MAX_OPERANDS];
  int operand_words[MAX_OPERANDS];
  word64_t operand_data[MAX_OPERANDS][OPERAND_WORDS];
  int rand_count;
  word64_t rand_data[64];
  int result_words;
  word64_t result_data[OPERAND_WORDS];
  logic [7:0] expect_status;
  int abort_at;
  int fault_at;
  int report_delay;
  int release_probes;
  int reader_overlaps;
  int array_writes;
  logic n0_fault;
  int n0_fault_at;
  int n0_count;
  int next_operand;
  int next_rand;
  word64_t stored[OPERAND_WORDS];
  int stored_words;
  logic [7:0] job_flags;
  slot_type_e job_slot_type;
  int unsigned job_aux_bits;
  word64_t slot_image[SLOT_WORDS];
  int stored_count;
  longint cycle;
  longint exec_start;
  logic job_active;
  logic [7:0] end_status;
  logic ended;
  logic job_error;
  int errors;
  logic [7:0] job_opcode;
  int unsigned job_n_bytes;
  int unsigned job_e_bytes;
  int unsigned exec_count;

  function automatic void report(string text);
    $display("ERROR: copy %0d: %s", COPY, text);
    job_error = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Wide helpers
  // ---------------------------------------------------------------------------
  function automatic wide_t gather(opaddr_t base, int words);
    wide_t value = '0;
    for (int index = 0; index < words && index < WIDE_WORDS; index++) begin
      value[index*64+:64] = mem[(int'(base)+index)%4096];
    end
    return value;
  endfunction

  function automatic wide_t low_words(wide_t value, int words);
    wide_t mask;
    mask = (words >= WIDE_WORDS) ? '1 : ((wide_t'(1) << (64 * words)) - wide_t'(1));
    return value & mask;
  endfunction

  // ---------------------------------------------------------------------------
  // ALU model
  // ---------------------------------------------------------------------------
  logic alu_busy;
  longint alu_write_at;
  longint alu_end_at;
  int alu_write_index;
  int alu_write_total;
  int alu_words;
  opaddr_t alu_dest;
  wide_t alu_result;
  logic alu_flag_next;
  logic [12:0] alu_xval_next;

  // Curve25519 constants, written from their definitions rather than the
  // lane's table
  function automatic wide_t xconst_value(logic [3:0] index);
    wide_t p;
    wide_t l;
    p = (wide_t'(1) << 255) - wide_t'(19);
    l = (wide_t'(1) << 252) + wide_t'(128'd27742317777372353535851937790883648493);
    case (index)
      4'd0:    return p;
      4'd1:    return p << 131;
      4'd2:    return wide_t'(121665);
      4'd3:    return wide_t'(486662);
      4'd4:    return l << 3;
      4'd5:    return ((p + wide_t'(1)) << 1) - (l << 3);
      4'd6:    return (wide_t'(1) << 255) - wide_t'(8);
      4'd7:    return wide_t'(1) << 254;
      4'd8:    return (wide_t'(1) << 255) - wide_t'(1);
      default: return '0;
    endcase
  endfunction

  // Borrows of the two doubling chains, imm bit 0 picking one and bit 1
  // taking it as clear. A chain value v in [-C, C) is held as v mod 2^(64 words).
  logic [1:0] chain_borrow;

  task automatic alu_accept(input alu_issue_t op);
    wide_t a, b, c, d, sum;
    int words;
    logic flag;
    logic [12:0] xval;
    logic [127:0] inverse, a128;
    longint span;
    words = int'(op.words);
    a = gather(op.a_base, words);
    b = gather(op.b_base, words);
    c = gather(op.c_base, words);
    d = '0;
    flag = alu_flag;
    xval = alu_xval;
    alu_write_total = words;
    case (op.op)
      ALU_COPY: d = a;
      ALU_SETW: d = wide_t'(op.imm);
      ALU_ADD: begin
        sum  = a + b;
        d    = low_words(sum, words);
        flag = sum[64*words];
      end
      ALU_SUB: begin
        d    = low_words(a - b, words);
        flag = a < b;
      end
      ALU_SUBADD: d = low_words(a - b + c, words);
      ALU_MODADD: begin
        if (a >= c || b >= c) report($sformatf("MODADD input not below the modulus"));
        sum = a + b;
        d   = (sum >= c) ? sum - c : sum;
      end
      ALU_MODSUB: begin
        if (a >= c || b >= c) report($sformatf("MODSUB input not below the modulus"));
        d = (a >= b) ? a - b : a + c - b;
      end
      ALU_MODDBL: begin
        if (a >= c) report($sformatf("MODDBL input not below the modulus"));
        sum = a << 1;
        d   = (sum >= c) ? sum - c : sum;
      end
      ALU_HALVE: d = a[0] ? (a + c) >> 1 : a >> 1;
      ALU_CSUB: d = (a >= c) ? a - c : a;
      ALU_CMPLT: begin
        flag = a < b;
        alu_write_total = 0;
      end
      ALU_ISZERO: begin
        flag = (a == '0);
        alu_write_total = 0;
      end
      ALU_BIT: begin
        flag = (int'(op.imm) < 64 * words) ? a[op.imm] : 1'b0;
        alu_write_total = 0;
      end
      ALU_EXT: begin
        xval = 13'((a >> op.imm) & ((wide_t'(1) << (int'(op.width) + 1)) - wide_t'(1)));
        alu_write_total = 0;
      end
      ALU_BITLEN: begin
        xval = '0;
        for (int bit_index = 0; bit_index < 64 * words; bit_index++) begin
          if (a[bit_index]) xval = 13'(bit_index + 1);
        end
        alu_write_total = 0;
      end
      ALU_N0: begin
        a128 = a[127:0];
        inverse = 128'd1;
        for (int step = 0; step < 8; step++) begin
          inverse = inverse * (128'd2 - a128 * inverse);
        end
        d = '0;
        n0_count++;
        if (!n0_fault || (n0_fault_at != 0 && n0_count != n0_fault_at)) d[127:0] = -inverse;
        alu_write_total = 2;
      end
      ALU_SEL: d = alu_flag ? a : b;
      ALU_AND: d = a & b;
      ALU_OR: d = a | b;
      ALU_XOR: d = a ^ b;
      ALU_XCONST: d = xconst_value(op.imm[3:0]);
      ALU_DBLSTEP, ALU_DBLEND: begin
        wide_t magnitude;
        logic  negative;
        negative  = chain_borrow[op.imm[0]] && !op.imm[1];
        magnitude = negative ? (wide_t'(1) << (64 * words)) - a : a;
        if (op.op == ALU_DBLEND) begin
          d = negative ? c - magnitude : a;
          chain_borrow[op.imm[0]] = 1'b0;
        end else if (!negative) begin
          chain_borrow[op.imm[0]] = (magnitude << 1) < c;
          d = low_words((magnitude << 1) - c, words);
        end else begin
          chain_borrow[op.imm[0]] = (magnitude << 1) > c;
          d = low_words(c - (magnitude << 1), words);
        end
      end
      default: report($sformatf("ALU op %0d not modelled", op.op));
    endcase
    alu_result = low_words(d, words > 2 ? words : 2);
    alu_words  = (op.op == ALU_N0) ? 2 : words;
    case (op.op)
      ALU_SUBADD, ALU_MODSUB, ALU_HALVE, ALU_CSUB: alu_write_total = 2 * alu_write_total;
      ALU_MODADD, ALU_MODDBL: alu_write_total = 3 * alu_write_total;
      default: ;
    endcase
    alu_flag_next = flag;
    alu_xval_next = xval;
    alu_dest = op.d_base;
    alu_write_index = 0;
    alu_write_at = cycle + ALU_LAT;
    span = longint'(words);
    if (alu_write_total > words) span = longint'(alu_write_total);
    alu_end_at = (op.op == ALU_N0) ? cycle + N0_CYCLES : cycle + ALU_LAT + (span + 1) / 2;
    if (op.op == ALU_N0) alu_write_at = cycle + N0_CYCLES - 1;
    alu_busy = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Array model
  // ---------------------------------------------------------------------------
  typedef struct {
    mont_issue_t issue;
    longint      start_at;
    longint      read_end;
    longint      report_at;
  } train_t;

  typedef struct {
    opaddr_t addr;
    word64_t data;
    longint  ready_at;
  } write_t;

  train_t train_queue[$];
  train_t report_queue[$];
  write_t write_fifo[$];
  longint rows_free;
  longint feed_free;
  longint last_report;
  int read_pending[4096];
  longint read_report[4096];
  longint last_array_write;
  word64_t modulus[4][MONT_WORDS];
  word64_t modulus_inv[4];
  int modulus_words[4];
  word64_t chain_value[TRAIN_MAX][MONT_WORDS];
  mont_issue_t prev_issue;
  logic prev_issue_vld;

  // Rows start spacing slots apart, bounded by the sixteen PEs for long rows
  function automatic longint rows_cycles(mont_issue_t issue);
    longint spacing, row_len;
    if (issue.op == MONT_MLOAD) return 2 * longint'(issue.words);
    case (issue.op)
      MONT_MM: begin
        spacing = 3;
        row_len = 1;
      end
      MONT_MMX: begin
        spacing = 8;
        row_len = 6;
      end
      default: begin
        spacing = 2;
        row_len = 0;
      end
    endcase
    row_len = (row_len + longint'(issue.words) + 4) * (longint'(issue.count_m1) + 1);
    if ((row_len + 15) / 16 > spacing) spacing = (row_len + 15) / 16;
    return 2 * spacing * longint'(issue.rows);
  endfunction

  function automatic longint first_word_cycles(mont_issue_t issue);
    if (issue.op == MONT_MMX) return rows_cycles(issue) + 32 + 2 * longint'(issue.words);
    return rows_cycles(issue) + ARRAY_PIPE;
  endfunction

  // Row 0 takes one item a slot, operation after operation: B word j and A
  // digit j of operation m in slot m x items + j. MLOAD reads the modulus
  // words as A and the two words of n0' as B.
  function automatic int b_words(mont_issue_t issue);
    case (issue.op)
      MONT_MLOAD: return 2;
      MONT_MUL:   return int'(issue.words);
      default:    return int'(issue.words) + 3;
    endcase
  endfunction

  function automatic int a_words(mont_issue_t issue);
    return (issue.op == MONT_MLOAD) ? int'(issue.words) : int'(issue.rows);
  endfunction

  function automatic int feed_items(mont_issue_t issue);
    int items;
    items = (b_words(issue) > a_words(issue)) ? b_words(issue) : a_words(issue);
    return (issue.op inside {MONT_MM, MONT_MMX}) ? items + 2 : items;
  endfunction

  function automatic longint read_cycle(mont_issue_t issue, longint start_at, int op_index,
                                        int index);
    return start_at + ARRAY_WORD * longint'(op_index * feed_items(issue) + index);
  endfunction

  function automatic longint feed_cycles(mont_issue_t issue);
    return ARRAY_WORD * longint'((int'(issue.count_m1) + 1) * feed_items(issue));
  endfunction

  // Words a train may read from the operand memory, including the results
  // that a chained train takes from the memory when it misses them in the ring
  task automatic count_reads(input mont_issue_t issue, input int delta, input longint reported);
    for (int op_index = 0; op_index <= int'(issue.count_m1); op_index++) begin
      for (int index = 0; index < b_words(issue); index++) begin
        int addr;
        addr = (int'(issue.b_base[op_index]) + index) % 4096;
        read_pending[addr] += delta;
        if (reported != 0) read_report[addr] = reported;
      end
      for (int index = 0; index < a_words(issue); index++) begin
        int addr;
        addr = (int'(issue.a_base[op_index]) + index) % 4096;
        read_pending[addr] += delta;
        if (reported != 0) read_report[addr] = reported;
      end
    end
  endtask

  // An ALU write must not issue while a train that reads its words is
  // unreported. A probe (SETW of RELEASE_MARK in the release job) must issue
  // in the cycle after the report of the last train that reads its words.
  function automatic void check_release(alu_issue_t op);
    int words;
    longint reported;
    if (op.op inside {ALU_CMPLT, ALU_ISZERO, ALU_BIT, ALU_EXT, ALU_BITLEN}) return;
    words = (op.op == ALU_N0) ? 2 : int'(op.words);
    reported = 0;
    for (int index = 0; index < words; index++) begin
      int addr;
      addr = (int'(op.d_base) + index) % 4096;
      if (read_pending[addr] != 0) begin
        report($sformatf("ALU write of word %0d issued before the array reported its reads", addr));
        return;
      end
      if (read_report[addr] > reported) reported = read_report[addr];
    end
    if (job_opcode == RELEASE_JOB && op.op == ALU_SETW && op.imm == RELEASE_MARK) begin
      release_probes++;
      if (cycle != reported + 1) begin
        report($sformatf("released write issued at cycle %0d, report seen at %0d", cycle, reported));
      end
    end
  endfunction

  // Operand words are taken when the array would stream them. A write after
  // that cycle and before the end of the train's reads is an error.
  function automatic void check_read(opaddr_t base, int index, longint read_at, string name);
    int addr;
    addr = (int'(base) + index) % 4096;
    if (last_write[addr] > read_at)
      report($sformatf(
             "array read %s word %0d at %0d before its write at %0d",
             name,
             index,
             read_at,
             last_write[addr]
             ));
  endfunction

  // Word-serial Montgomery product, A digits over rows, M with m_words words
  task automatic montgomery(input word64_t a[MONT_WORDS], input word64_t b[MONT_WORDS],
                            input int rows, input int b_words, input int sel, input logic canonical,
                            input logic scaled, output word64_t result[MONT_WORDS]);
    word64_t t[MONT_WORDS+2];
    logic [129:0] acc;
    logic [63:0] q;
    logic [63:0] minv;
    int m_words, cells;
    logic borrow;
    logic [64:0] diff;
    m_words = modulus_words[sel];
    // The scaled modulus is -1 modulo 2^128, so its quotient digit needs no multiply.
    minv = scaled ? 64'd1 : modulus_inv[sel];
    cells = (b_words > m_words ? b_words : m_words) + 1;
    for (int index = 0; index < MONT_WORDS + 2; index++) t[index] = '0;
    for (int row = 0; row < rows; row++) begin
      acc = 130'(t[0]) + 130'(a[row]) * 130'(b[0]);
      q   = acc[63:0] * minv;
      acc = '0;
      for (int col = 0; col <= cells; col++) begin
        acc = acc + 130'(t[col]) + 130'(a[row]) * 130'(b[col]) + 130'(q) * 130'(modulus[sel][col]);
        t[col] = acc[63:0];
        acc = acc >> 64;
      end
      t[cells+1] = acc[63:0];
      for (int col = 0; col <= cells; col++) t[col] = t[col+1];
      t[cells+1] = '0;
    end
    if (canonical) begin
      // Subtract N once if the result is not below it
      borrow = 1'b0;
      for (int col = cells; col >= 0; col--) begin
        if (t[col] != modulus[sel][col]) begin
          borrow = t[col] < modulus[sel][col];
          break;
        end
      end
      if (!borrow) begin
        diff = '0;
        for (int col = 0; col <= cells; col++) begin
          diff   = 65'(t[col]) - 65'(modulus[sel][col]) - 65'(diff[64]);
          t[col] = diff[63:0];
        end
      end
    end
    for (int index = 0; index < MONT_WORDS; index++) result[index] = t[index];
  endtask

  task automatic array_compute(input mont_issue_t issue, input longint start_at);
    word64_t a[MONT_WORDS], b[MONT_WORDS], d[MONT_WORDS];
    word64_t results[TRAIN_MAX][MONT_WORDS];
    int s, rows, words, written;
    longint first_at;
    int slot;
    s = int'(issue.words);
    rows = int'(issue.rows);
    words = int'(issue.words);
    for (int op_index = 0; op_index <= int'(issue.count_m1); op_index++) begin
      for (int index = 0; index < MONT_WORDS; index++) begin
        a[index] = '0;
        b[index] = '0;
        d[index] = '0;
      end
      case (issue.op)
        MONT_MLOAD: begin
          for (int index = 0; index < words; index++) begin
            check_read(issue.a_base[0], index, read_cycle(issue, start_at, 0, index), "modulus");
          end
          check_read(issue.b_base[0], 0, start_at, "n0");
          check_read(issue.b_base[0], 1, start_at + ARRAY_WORD, "n0");
          for (int index = 0; index < MONT_WORDS; index++) begin
            modulus[issue.mod_sel[0]][index] =
                (index < words) ? mem[(int'(issue.a_base[0]) + index) % 4096] : '0;
          end
          modulus_words[issue.mod_sel[0]] = words;
          modulus_inv[issue.mod_sel[0]]   = mem[int'(issue.b_base[0])];
          return;
        end
        MONT_MUL: begin
          for (int index = 0; index < rows; index++) begin
            a[index] = mem[(int'(issue.a_base[op_index])+index)%4096];
            check_read(issue.a_base[op_index], index, read_cycle(issue, start_at, op_index, index),
                       "A");
          end
          for (int index = 0; index < words; index++) begin
            b[index] = mem[(int'(issue.b_base[op_index])+index)%4096];
            check_read(issue.b_base[op_index], index, read_cycle(issue, start_at, op_index, index),
                       "B");
          end
          for (int row = 0; row < rows; row++) begin
            logic [127:0] acc;
            acc = '0;
            for (int col = 0; col <= words; col++) begin
              acc = acc + 128'(d[row+col]) + 128'(a[row]) * 128'(b[col]);
              d[row+col] = acc[63:0];
              acc = acc >> 64;
            end
          end
          written = rows + words;
        end
        default: begin
          for (int index = 0; index < s + 3; index++) begin
            // A chained train takes B from the previous train's results, and
            // A as well when both name the same address
            if (issue.b_chain && (issue.a_base[op_index] == issue.b_base[op_index])) begin
              a[index] = chain_value[op_index][index];
            end else begin
              a[index] = mem[(int'(issue.a_base[op_index])+index)%4096];
              if (index < rows) begin
                check_read(issue.a_base[op_index], index,
                           read_cycle(issue, start_at, op_index, index), "A");
              end
            end
            if (issue.b_chain) begin
              b[index] = chain_value[op_index][index];
            end else begin
              b[index] = mem[(int'(issue.b_base[op_index])+index)%4096];
              check_read(issue.b_base[op_index], index,
                         read_cycle(issue, start_at, op_index, index), "B");
            end
          end
          check_bounds(issue, int'(issue.mod_sel[op_index]), a, b);
          montgomery(a, b, rows, s + 3, int'(issue.mod_sel[op_index]), issue.op == MONT_MMX,
                     issue.op == MONT_MM, d);
          written = s + 3;
        end
      endcase
      for (int index = 0; index < MONT_WORDS; index++) chain_value[op_index][index] = d[index];
      for (int index = 0; index < MONT_WORDS; index++) results[op_index][index] = d[index];
    end

    // The operations of a train write their words in turn
    first_at = start_at + first_word_cycles(issue);
    if (first_at <= cycle) first_at = cycle + 1;
    for (int index = 0; index < written; index++) begin
      for (int op_index = 0; op_index <= int'(issue.count_m1); op_index++) begin
        write_t entry;
        entry.addr = opaddr_t'(int'(issue.d_base[op_index]) + index);
        entry.data = results[op_index][index];
        slot = index * (int'(issue.count_m1) + 1) + op_index;
        entry.ready_at = first_at + ARRAY_WORD * longint'(slot);
        write_fifo.push_back(entry);
      end
    end
  endtask

  // A chained train repeats the thread's previous MM train, and each of its
  // operations takes as B the result of the same operation there.
  function automatic void check_chain(input mont_issue_t issue);
    logic ok;
    ok = prev_issue_vld && (prev_issue.op == MONT_MM) && (issue.op == MONT_MM) &&
        (prev_issue.words == issue.words) && (prev_issue.rows == issue.rows) &&
        (prev_issue.count_m1 == issue.count_m1);
    for (int op_index = 0; op_index <= int'(issue.count_m1); op_index++) begin
      if (issue.b_base[op_index] != prev_issue.d_base[op_index]) ok = 1'b0;
    end
    if (!ok) report($sformatf("chained train breaks the chaining rule"));
  endfunction

  // MM inputs must stay below X = 2^(64(s+2)+16); MMX needs B below N.
  task automatic check_bounds(input mont_issue_t issue, input int sel, input word64_t a[MONT_WORDS],
                              input word64_t b[MONT_WORDS]);
    int   s;
    logic below;
    s = int'(issue.words);
    if (a[s+2][63:16] != '0 || b[s+2][63:16] != '0)
      report($sformatf("array operand above the redundant bound"));
    if (issue.op == MONT_MMX) begin
      below = 1'b0;
      for (int col = s + 2; col >= 0; col--) begin
        if (b[col] != modulus[sel][col]) begin
          below = b[col] < modulus[sel][col];
          break;
        end
      end
      if (!below) report($sformatf("MMX operand B not below N"));
      if (int'(issue.rows) == s) begin
        for (int col = s; col < s + 3; col++) begin
          if (a[col] != '0) report($sformatf("s-row MMX operand A not canonical"));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Thread model
  // ---------------------------------------------------------------------------
  logic   sys_busy;
  longint sys_done_at;

  function automatic int kind_bytes(len_kind_e kind, int words);
    case (kind)
      LEN_N:    return int'(job_params.n_bytes);
      LEN_E:    return int'(job_params.e_bytes);
      LEN_HALF: return int'(job_params.n_bytes) / 2;
      default:  return 8 * words;
    endcase
  endfunction

  task automatic sys_accept(input sys_req_t request);
    int words;
    sys_busy = 1'b1;
    sys_done_at = cycle + SYS_LAT;
    case (request.op)
      SYS_LOAD: begin
        if (next_operand >= operand_count) begin
          report($sformatf("LOAD beyond the input buffer"));
        end else begin
          words = (kind_bytes(request.len_kind, int'(request.words)) + 7) / 8;
          if (operand_kind[next_operand] != request.len_kind.name().substr(
                  4, 4
              ) || operand_words[next_operand] != words)
            report($sformatf(
                   "LOAD %s of %0d words, input has %s of %0d",
                   request.len_kind.name(),
                   words,
                   operand_kind[next_operand],
                   operand_words[next_operand]
                   ));
          for (int index = 0; index < operand_words[next_operand]; index++) begin
            mem[(int'(request.base)+index)%4096] = operand_data[next_operand][index];
            last_write[(int'(request.base)+index)%4096] = cycle;
          end
          next_operand++;
        end
        sys_done_at = cycle + SYS_LAT + 32;
      end
      SYS_RAND: begin
        for (int index = 0; index < int'(request.words); index++) begin
          mem[(int'(request.base)+index)%4096] = rand_data[next_rand];
          last_write[(int'(request.base)+index)%4096] = cycle;
          next_rand++;
        end
        if (next_rand > rand_count) report($sformatf("entropy beyond the job's words"));
        sys_done_at = cycle + SYS_LAT + 1;
      end
      SYS_STORE: begin
        words = (kind_bytes(request.len_kind, int'(request.words)) + 7) / 8;
        for (int index = 0; index < words; index++) begin
          stored[stored_words+index] = mem[(int'(request.base)+index)%4096];
        end
        stored_words += words;
        stored_count++;
        sys_done_at = cycle + SYS_LAT + longint'(job_params.words);
      end
      SYS_KEY: begin
        for (int index = 0; index < int'(request.words); index++) begin
          mem[(int'(request.base)+index)%4096] =
              slot_image[(int'(request.key_offset)+index)%SLOT_WORDS];
          last_write[(int'(request.base)+index)%4096] = cycle;
        end
        sys_done_at = cycle + SYS_LAT + 2 * longint'(request.words);
      end
      SYS_KPUT: begin
        if (int'(request.key_offset) + int'(request.words) > PREP_WORDS) begin
          report("KPUT beyond the prepared-constants area");
        end
        for (int index = 0; index < int'(request.words); index++) begin
          slot_image[(PREP_BASE+int'(request.key_offset)+index)%SLOT_WORDS] =
              mem[(int'(request.base)+index)%4096];
        end
        sys_done_at = cycle + SYS_LAT + longint'(request.words);
      end
      SYS_EXEC: begin
        exec_start = cycle;
        sys_busy   = 1'b0;
      end
      SYS_END: begin
        exec_count = int'(cycle - exec_start);
        end_status = request.status;
        ended      = 1'b1;
        sys_busy   = 1'b0;
      end
      default: report($sformatf("service %0d not modelled", request.op));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Model clock
  // ---------------------------------------------------------------------------
  // One process owns the memory, so the array, ALU and thread models step in
  // a fixed order each cycle.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
      alu_busy = 1'b0;
      chain_borrow = '0;
      alu_ready <= 1'b0;
      alu_idle <= 1'b1;
      alu_flag <= 1'b0;
      alu_xval <= '0;
      alu_wr_valid <= '0;
      alu_wr_addr <= '0;
      mont_ready <= 1'b0;
      mont_idle <= 1'b1;
      mont_src_done <= 1'b0;
      arr_wr_valid <= 1'b0;
      arr_wr_addr <= '0;
      sys_ready <= 1'b0;
      sys_done <= 1'b0;
      sys_busy = 1'b0;
      rows_free = 0;
      feed_free = 0;
      last_report = 0;
      last_array_write = 0;
      prev_issue_vld = 1'b0;
      train_queue.delete();
      report_queue.delete();
      write_fifo.delete();
      for (int index = 0; index < 4096; index++) begin
        read_pending[index] = 0;
        read_report[index]  = 0;
      end
    end else begin
      cycle <= cycle + 1;

      if (trace) begin
        if (sys_valid && sys_ready)
          $display("%0d c%0d SYS %s base %0d", cycle, COPY, sys.op.name(), sys.base);
        if (alu_valid && alu_ready)
          $display(
              "%0d c%0d ALU %s w%0d a %0d b %0d c %0d d %0d imm %0d width %0d",
              cycle,
              COPY,
              alu.op.name(),
              alu.words,
              alu.a_base,
              alu.b_base,
              alu.c_base,
              alu.d_base,
              alu.imm,
              alu.width
          );
        if (mont_valid && mont_ready)
          $display(
              "%0d c%0d MONT %s w%0d r%0d mod %0d a %0d b %0d d %0d",
              cycle,
              COPY,
              mont.op.name(),
              mont.words,
              mont.rows,
              mont.mod_sel[0],
              mont.a_base[0],
              mont.b_base[0],
              mont.d_base[0]
          );
      end

      // Thread services
      sys_done <= 1'b0;
      if (abort) sys_busy = 1'b0;
      if (sys_valid && sys_ready && !abort) sys_accept(sys);
      if (sys_busy && cycle >= sys_done_at) begin
        sys_busy = 1'b0;
        sys_done <= 1'b1;
      end

      // ALU lane
      alu_wr_valid <= '0;
      if (alu_valid && alu_ready) begin
        check_release(alu);
        alu_accept(alu);
      end
      if (alu_busy && cycle >= alu_write_at && alu_write_index < alu_write_total) begin
        for (int port = 0; port < 2; port++) begin
          if (alu_write_index < alu_write_total) begin
            opaddr_t addr;
            // Passes before the last leave a value that is not the result
            addr = opaddr_t'(int'(alu_dest) + alu_write_index % alu_words);
            mem[addr] = alu_result[(alu_write_index%alu_words)*64+:64];
            if (alu_write_index < alu_write_total - alu_words) mem[addr] = ~mem[addr];
            last_write[addr] = cycle;
            alu_wr_valid[port] <= 1'b1;
            alu_wr_addr[port]  <= addr;
            alu_write_index++;
          end
        end
      end
      if (alu_busy && cycle >= alu_end_at && alu_write_index >= alu_write_total) begin
        alu_busy = 1'b0;
        alu_flag <= alu_flag_next;
        alu_xval <= alu_xval_next;
      end

      // Montgomery array
      arr_wr_valid <= 1'b0;
      mont_src_done <= 1'b0;
      if (mont_valid && mont_ready) begin
        train_t entry;
        if (mont.b_chain) check_chain(mont);
        if (job_opcode == RELEASE_JOB && mont.op != MONT_MLOAD) begin
          for (int op_index = 0; op_index <= int'(mont.count_m1); op_index++) begin
            for (int index = 0; index < int'(mont.words) + 3; index++) begin
              if (read_pending[(int'(mont.d_base[op_index])+index)%4096] != 0) reader_overlaps++;
            end
          end
        end
        count_reads(mont, 1, 0);
        prev_issue = mont;
        prev_issue_vld = 1'b1;
        entry.issue = mont;
        entry.start_at = cycle + ARRAY_START;
        if (rows_free > entry.start_at) entry.start_at = rows_free;
        if (feed_free > entry.start_at) entry.start_at = feed_free;
        rows_free = entry.start_at + rows_cycles(mont);
        entry.read_end = entry.start_at + feed_cycles(mont);
        feed_free = entry.read_end;
        entry.report_at = entry.read_end + REPORT_LAT + longint'(report_delay);
        train_queue.push_back(entry);
      end

      // Operands are taken when the reads end. The reports follow in issue
      // order, at most one every two cycles.
      if (train_queue.size() != 0 && train_queue[0].read_end <= cycle) begin
        array_compute(train_queue[0].issue, train_queue[0].start_at);
        report_queue.push_back(train_queue[0]);
        void'(train_queue.pop_front());
      end
      if (report_queue.size() != 0 && report_queue[0].report_at <= cycle &&
          cycle >= last_report + 2) begin
        mont_src_done <= 1'b1;
        count_reads(report_queue[0].issue, -1, cycle + 1);
        last_report = cycle;
        void'(report_queue.pop_front());
      end
      if (write_fifo.size() != 0 && write_fifo[0].ready_at <= cycle &&
          cycle >= last_array_write + ARRAY_WORD) begin
        mem[write_fifo[0].addr] = write_fifo[0].data;
        array_writes++;
        if (array_writes == fault_at) mem[write_fifo[0].addr][0] = !mem[write_fifo[0].addr][0];
        last_write[write_fifo[0].addr] = cycle;
        arr_wr_valid <= 1'b1;
        arr_wr_addr  <= write_fifo[0].addr;
        last_array_write = cycle;
        void'(write_fifo.pop_front());
      end

      alu_ready  <= !alu_busy && !(alu_valid && alu_ready);
      alu_idle   <= !alu_busy;
      mont_ready <= (rows_free <= cycle + 4);
      mont_idle  <= (train_queue.size() == 0) && (report_queue.size() == 0) &&
          (write_fifo.size() == 0) && (rows_free <= cycle);
      sys_ready  <= !sys_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Parameter noise
  // ---------------------------------------------------------------------------
  // The parameters are sampled with the start pulse, so every other cycle of
  // a job carries random values on the port. The model keeps its own copy.
  function automatic job_params_t random_params();
    logic [$bits(job_params_t)-1:0] value;
    value = '0;
    for (int index = 0; index < $bits(job_params_t); index += 32) begin
      value = (value << 32) | $bits(job_params_t)'($urandom);
    end
    return job_params_t'(value);
  endfunction

  always @(posedge i_clk) begin
    if (params_noise) params <= random_params();
  end

  // ---------------------------------------------------------------------------
  // Job loop
  // ---------------------------------------------------------------------------
  int fd;
  string vector_path;


  function automatic int read_hex(int handle);
    longint unsigned value;
    int code;
    code = $fscanf(handle, "%h", value);
    if (code != 1) $fatal(1, "copy %0d: vector file ends early", COPY);
    return int'(value);
  endfunction

  function automatic word64_t read_word(int handle);
    logic [63:0] value;
    int code;
    code = $fscanf(handle, "%h", value);
    if (code != 1) $fatal(1, "copy %0d: vector file ends early", COPY);
    return value;
  endfunction

  // Reads up to the next job of this copy; returns 0 at the end of the file.
  function automatic logic read_job();
    string tag;
    int code, job_copy, count;
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "eof") return 1'b0;
      if (tag != "job") $fatal(1, "copy %0d: unexpected token %s", COPY, tag);
      job_copy = read_hex(fd);
      job_opcode = 8'(read_hex(fd));
      job_n_bytes = read_hex(fd);
      job_e_bytes = read_hex(fd);
      expect_status = 8'(read_hex(fd));
      operand_count = read_hex(fd);
      rand_count = read_hex(fd);
      abort_at = read_hex(fd);
      // Bit 30 turns the field into an array fault at that result word, bit 28
      // into a zero n0' from that N0 operation, or from every one when the
      // number is 0, and bit 27 into a delay of every array report
      fault_at = 0;
      report_delay = 0;
      n0_fault = 1'b0;
      n0_fault_at = 0;
      if (abort_at[27]) begin
        report_delay = abort_at & 32'h0000_ffff;
        abort_at = 0;
      end else if (abort_at[30]) begin
        fault_at = abort_at & 32'h3fff_ffff;
        abort_at = 0;
      end else if (abort_at[28]) begin
        n0_fault = 1'b1;
        n0_fault_at = abort_at & 32'h0fff_ffff;
        abort_at = 0;
      end
      job_flags = 8'(read_hex(fd));
      job_slot_type = slot_type_e'(read_hex(fd));
      job_aux_bits = read_hex(fd);
      for (int index = 0; index < operand_count; index++) begin
        code = $fscanf(fd, "%s", tag);
        code = $fscanf(fd, "%s", operand_kind[index]);
        operand_words[index] = read_hex(fd);
        for (int word = 0; word < operand_words[index]; word++) begin
          operand_data[index][word] = read_word(fd);
        end
      end
      code = $fscanf(fd, "%s", tag);
      for (int index = 0; index < rand_count; index++) rand_data[index] = read_word(fd);
      code = $fscanf(fd, "%s", tag);
      count = read_hex(fd);
      result_words = count;
      for (int index = 0; index < count; index++) result_data[index] = read_word(fd);

      // A slot image of 0 words keeps the image of the previous job
      code = $fscanf(fd, "%s", tag);
      count = read_hex(fd);
      if (job_copy == int'(COPY) && count != 0) begin
        for (int index = 0; index < SLOT_WORDS; index++) slot_image[index] = '0;
      end
      for (int index = 0; index < count; index++) begin
        word64_t value;
        value = read_word(fd);
        if (job_copy == int'(COPY)) slot_image[index] = value;
      end
      if (job_copy == int'(COPY)) return 1'b1;
    end
  endfunction

  // Abort at a fixed cycle after start, then require the acknowledge within
  // a bound, quiet units and no further issue.
  task automatic run_abort();
    longint start_cycle;
    start_cycle = cycle;
    repeat (abort_at - 1) @(posedge i_clk);
    abort <= 1'b1;
    aborting = 1'b1;
    @(posedge i_clk);
    abort <= 1'b0;
    while (!idle_ack) begin
      @(posedge i_clk);
      if (cycle - start_cycle > longint'(abort_at) + 20000) begin
        report("no acknowledge after abort");
        break;
      end
    end
    exec_count = int'(cycle - start_cycle);
    repeat (4) begin
      @(posedge i_clk);
      if (sys_valid || alu_valid || mont_valid) report("issue after the abort acknowledge");
    end
    if (!alu_idle || !mont_idle) report("units busy after the abort acknowledge");
    aborting = 1'b0;
  endtask

  initial begin
    abort = 1'b0;
    aborting = 1'b0;
    start = 1'b0;
    params = '0;
    job_params = '0;
    params_noise = 1'b0;
    o_loaded = 1'b0;
    o_done = 1'b0;
    o_eof = 1'b0;
    o_pass = 1'b0;
    o_exec_cycles = 0;
    o_status = '0;
    ended = 1'b0;
    job_error = 1'b0;
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "no +vectors= file given");
    fd = $fopen(vector_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path);
    @(posedge i_clk iff i_rst_n);
    forever begin
      if (!read_job()) begin
        o_eof = 1'b1;
        break;
      end
      o_loaded = 1'b1;
      @(posedge i_clk iff i_go);
      o_loaded = 1'b0;
      o_done   = 1'b0;
      prev_issue_vld = 1'b0;
      for (int index = 0; index < 4096; index++) begin
        mem[index] = '0;
        last_write[index] = 0;
      end
      next_operand = 0;
      next_rand = 0;
      array_writes = 0;
      n0_count = 0;
      release_probes = 0;
      reader_overlaps = 0;
      for (int index = 0; index < 4096; index++) read_report[index] = 0;
      stored_words = 0;
      stored_count = 0;
      ended = 1'b0;
      job_error = 1'b0;
      exec_start = cycle;
      job_params = '0;
      job_params.opcode = job_op_e'(job_opcode);
      job_params.n_bytes = nbytes_t'(job_n_bytes);
      job_params.e_bytes = nbytes_t'(job_e_bytes);
      job_params.words = wcount_t'((job_n_bytes + 7) / 8 < 2 ? 2 : (job_n_bytes + 7) / 8);
      job_params.flags = job_flags;
      job_params.slot_type = job_slot_type;
      job_params.slot_aux_bits = 13'(job_aux_bits);
      params = job_params;
      start <= 1'b1;
      @(posedge i_clk);
      start <= 1'b0;
      params_noise = 1'b1;
      if (abort_at != 0) begin
        run_abort();
        params_noise = 1'b0;
        o_exec_cycles = exec_count;
        o_status = '0;
        o_pass = !job_error;
        o_opcode = job_opcode;
        o_n_bytes = job_n_bytes;
        o_e_bytes = job_e_bytes;
        o_done = 1'b1;
        continue;
      end
      @(posedge i_clk iff ended);
      params_noise = 1'b0;
      o_exec_cycles = exec_count;
      o_status = end_status;
      tb_seq_pkg::check_job_end($sformatf("copy %0d", COPY), job_opcode, job_n_bytes,
                                job_e_bytes, end_status, expect_status, stored_words, stored,
                                result_words, result_data, slot_image, errors);
      if (errors != 0) job_error = 1'b1;
      if (next_operand != operand_count && expect_status == 8'h00) begin
        report($sformatf("%0d of %0d operands loaded", next_operand, operand_count));
      end
      if (job_opcode == RELEASE_JOB) begin
        if (release_probes != 3) report($sformatf("%0d released writes, expected 3", release_probes));
        if (report_delay != 0 && reader_overlaps == 0) begin
          report("no array destination issued while a train reading it was unreported");
        end
      end
      o_pass = !job_error;
      o_opcode = job_opcode;
      o_n_bytes = job_n_bytes;
      o_e_bytes = job_e_bytes;
      o_done = 1'b1;
    end
  end

endmodule
