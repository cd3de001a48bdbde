// =============================================================================
// ipk_seq.sv : per-thread microcode sequencer with scoreboard
// =============================================================================

module ipk_seq
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
#(
    parameter int unsigned THREAD_ID = 0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Microcode ROM
    output logic        [UC_AW-1:0] o_rom_addr,
    input  uc_instr_t               i_rom_data,
    // Thread
    input  logic                    i_start,
    input  job_params_t             i_params,
    input  logic                    i_abort,
    output logic                    o_idle_ack,
    output logic                    o_sys_valid,
    input  logic                    i_sys_ready,
    output sys_req_t                o_sys,
    input  logic                    i_sys_done,
    // Montgomery array
    output logic                    o_mont_valid,
    input  logic                    i_mont_ready,
    output mont_issue_t             o_mont,
    input  logic                    i_mont_idle,
    input  logic                    i_arr_wr_valid,
    input  opaddr_t                 i_arr_wr_addr,
    // ALU lane
    output logic                    o_alu_valid,
    input  logic                    i_alu_ready,
    output alu_issue_t              o_alu,
    input  logic                    i_alu_idle,
    input  logic                    i_alu_flag,
    input  logic        [     12:0] i_alu_xval,
    input  logic        [      1:0] i_alu_wr_valid,
    input  opaddr_t     [      1:0] i_alu_wr_addr
);

  // ---------------------------------------------------------------------------
  // Local types and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned SETUP_CYCLES = 4;
  localparam int unsigned QUIET_CYCLES = 3;
  localparam int unsigned TGT_W = 8;
  localparam int unsigned WIN_W = 3;
  localparam int unsigned SP_W = $clog2(STACK_DEPTH);
  localparam int unsigned ID_W = REG_ID_W;
  localparam int unsigned WIDE_ID_W = ID_W + 1;
  localparam int unsigned WIN_MIN = 2;
  localparam int unsigned WIN_MAX = 5;
  localparam int unsigned RECIP3 = 21846;
  localparam int unsigned RECIP5 = 13108;
  localparam int unsigned EARLY_WORDS = 2;

  typedef logic [NUM_REGS-1:0] reg_mask_t;
  typedef logic [ID_W-1:0] reg_id_t;
  typedef logic [TGT_W-1:0] tgt_t;
  typedef logic [COUNTER_W-1:0] count_t;

  // How the last writer of a register streams its result
  typedef enum logic [1:0] {
    STREAM_NONE,
    STREAM_ONE,
    STREAM_TWO
  } stream_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_SYS_WAIT,
    ST_ABORT
  } state_e;

  // Decoded instruction held for issue
  typedef struct packed {
    uc_class_e        cls;
    logic [4:0]       op;
    logic [AUX_W-1:0] aux;
    logic [UC_AW-1:0] pc;
    logic [UC_AW-1:0] target;
    logic [IMM_W-1:0] imm;
    wcount_t          words;
    wcount_t          rows;
    opaddr_t          a_addr;
    opaddr_t          b_addr;
    opaddr_t          c_addr;
    opaddr_t          d_addr;
    logic [2:0]       width;
    reg_mask_t        src_mask;
    logic             dst_valid;
    reg_id_t          dst_id;
    tgt_t             dst_words;
  } issue_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_e state_r, state_nxt;
  logic [2:0] setup_cnt_r;

  // Job parameters and derived public counts
  job_op_e opcode_r;
  wcount_t s_r;
  nbytes_t e_bytes_r;
  wcount_t ew_r, xw_r;
  logic [2:0] stride_log_r;
  logic [12:0] nbits_e_r, nbits_x_r;
  count_t nwin_e_r[WIN_MIN:WIN_MAX];
  count_t nwin_x_r[WIN_MIN:WIN_MAX];
  count_t dbl_r, dbl_z_r, sqr_r;

  // Fetch
  logic [UC_AW-1:0] pc_r, pc_nxt;
  logic rom_vld_r;
  logic fb_vld_r, fb_vld_nxt;
  uc_instr_t fb_r;
  logic fetch_en;
  logic redirect;
  logic [UC_AW-1:0] redirect_pc;
  logic [UC_AW-1:0] fetch_addr;
  logic [UC_AW-1:0] fb_pc_r, rom_pc_r;
  logic flush;

  // Issue stage
  logic x_vld_r;
  issue_t x_r;
  logic x_fire;
  logic x_take;
  logic x_ok;
  logic load_x;
  uc_instr_t dec_in;
  logic [UC_AW-1:0] dec_pc;
  issue_t dec;

  // Control state
  count_t cnt_r[NUM_COUNTERS];
  logic [UC_AW-1:0] stack_r[STACK_DEPTH];
  logic [SP_W-1:0] sp_r;
  logic [WIN_W-1:0] win_r, win_nxt;
  logic [ID_W-1:0] wval_r, wval_nxt;
  logic swap_r, swap_nxt;
  logic [IMM_W-1:0] pos_r, pos_nxt;

  // Train collection
  logic [1:0] train_idx_r;
  opaddr_t train_a_r[TRAIN_MAX-1];
  opaddr_t train_b_r[TRAIN_MAX-1];
  opaddr_t train_d_r[TRAIN_MAX-1];
  reg_mask_t train_mask_r;
  reg_id_t train_dst0_r;

  // Unit quiet tracking
  logic [1:0] alu_recent_r, mont_recent_r;
  logic alu_quiet, mont_quiet;
  logic alu_flag_r;
  logic [ID_W-1:0] alu_xval_r;

  // Scoreboard
  logic pend_r[NUM_REGS];
  tgt_t count_r[NUM_REGS];
  tgt_t target_r[NUM_REGS];
  reg_mask_t ready_vec;
  reg_mask_t early_vec;
  stream_e stream_r[NUM_REGS];
  reg_mask_t rd_arr_r, rd_alu_r;
  logic [2:0] wr_vld_r;
  reg_id_t wr_id_r[3];

  // ceil(bits / width) for widths 2 to 5, by multiplying with a reciprocal
  // that is exact for every bit count below 2^13
  function automatic count_t window_count(logic [12:0] bits, logic [2:0] width);
    case (width)
      3'd2:    return count_t'((bits + 13'd1) >> 1);
      3'd3:    return count_t'(((32'(bits) + 32'd2) * RECIP3) >> 16);
      3'd4:    return count_t'((bits + 13'd3) >> 2);
      default: return count_t'(((32'(bits) + 32'd4) * RECIP5) >> 16);
    endcase
  endfunction

  // Bit position of the top window, (windows - 1) x width
  function automatic count_t window_top(count_t windows_m1, logic [2:0] width);
    case (width)
      3'd2:    return windows_m1 << 1;
      3'd3:    return (windows_m1 << 1) + windows_m1;
      3'd4:    return windows_m1 << 2;
      default: return (windows_m1 << 2) + windows_m1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Job parameters
  // ---------------------------------------------------------------------------
  // The sequencer takes only the opcode and sizes, and windows are at most six
  // bits wide, so the remaining input bits are left unread.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{i_params, i_alu_xval};
  // verilator lint_on UNUSEDSIGNAL

  logic [WCOUNT_W:0] s_plus6;
  logic [2:0] s6_tz;
  logic [WCOUNT_W:0] s6_odd;
  logic [12:0] nbits_s1;

  always_comb begin
    s_plus6 = {1'b0, s_r} + (WCOUNT_W + 1)'(6);
    s6_tz   = 3'd6;
    for (int bit_index = 6; bit_index >= 0; bit_index--) begin
      if (s_plus6[bit_index]) begin
        s6_tz = 3'(bit_index);
      end
    end
    s6_odd   = s_plus6 >> s6_tz;
    nbits_s1 = 13'({1'b0, s_r} + 8'd1) << 6;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opcode_r     <= OP_MODEXP;
      s_r          <= '0;
      e_bytes_r    <= '0;
      ew_r         <= '0;
      xw_r         <= '0;
      stride_log_r <= 3'd5;
      nbits_e_r    <= '0;
      nbits_x_r    <= '0;
      for (int width = WIN_MIN; width <= WIN_MAX; width++) begin
        nwin_e_r[width] <= '0;
        nwin_x_r[width] <= '0;
      end
      dbl_r   <= '0;
      dbl_z_r <= '0;
      sqr_r   <= '0;
    end else if (state_r == ST_IDLE) begin
      if (i_start) begin
        opcode_r  <= i_params.opcode;
        s_r       <= i_params.words;
        e_bytes_r <= i_params.e_bytes;
      end
    end else if (state_r == ST_SETUP) begin
      // Three registered steps; every value settles within SETUP_CYCLES.
      ew_r         <= wcount_t'((e_bytes_r + nbytes_t'(7)) >> 3);
      nbits_e_r    <= {e_bytes_r, 3'b000};
      stride_log_r <= (s_r <= 7'd14) ? 3'd5 : (s_r <= 7'd46) ? 3'd6 : 3'd7;
      dbl_r        <= count_t'(64) + (count_t'(s6_odd) << s6_tz[0]);
      dbl_z_r      <= dbl_r + ((count_t'(s_r) - count_t'(1)) << 6);
      sqr_r        <= count_t'(3) + count_t'(s6_tz[2:1]);
      xw_r         <= ((ew_r > s_r) ? ew_r : (s_r + 7'd1)) + 7'd1;
      nbits_x_r    <= ((nbits_e_r > nbits_s1) ? nbits_e_r : nbits_s1) + 13'd1;
      for (int width = WIN_MIN; width <= WIN_MAX; width++) begin
        nwin_e_r[width] <= window_count(nbits_e_r, 3'(width));
        nwin_x_r[width] <= window_count(nbits_x_r, 3'(width));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand resolution
  // ---------------------------------------------------------------------------
  function automatic opaddr_t operand_addr(
      uc_amode_e mode, reg_id_t reg_id, logic [OPMEM_BANK_W-1:0] bank, uc_offset_e offset_sel,
      logic [2:0] stride_log, wcount_t s, reg_id_t wval, logic swap);
    logic [WIDE_ID_W-1:0] id;
    opaddr_t base;
    opaddr_t offset;
    id = {1'b0, reg_id};
    case (mode)
      AM_WINDOW: id = id + {1'b0, wval};
      AM_PAIR:   id = {1'b0, reg_id[ID_W-1:1], reg_id[0] ^ swap};
      default:   ;
    endcase
    base = opaddr_t'(id) << stride_log;
    if (mode == AM_REGION) begin
      base = reg_id[0] ? opaddr_t'(REGION1_BASE) : opaddr_t'(REGION0_BASE);
    end
    case (offset_sel)
      OFS_SM1: offset = opaddr_t'(s) - opaddr_t'(1);
      OFS_S3:  offset = opaddr_t'(s) + opaddr_t'(3);
      OFS_S2:  offset = opaddr_t'(s) + opaddr_t'(2);
      default: offset = '0;
    endcase
    return base + opaddr_t'(bank) + offset;
  endfunction

  // A window operand may select any entry of its table, so it covers them all.
  function automatic reg_mask_t operand_mask(logic used, uc_amode_e mode, reg_id_t id,
                                             logic [WIN_W-1:0] win);
    reg_mask_t one_hot;
    reg_mask_t span;
    one_hot = reg_mask_t'(1) << id;
    case (mode)
      AM_WINDOW: begin
        span = (reg_mask_t'(1) << (1 << win)) - reg_mask_t'(1);
        return used ? (span << id) : '0;
      end
      AM_PAIR: return used ? (one_hot | (reg_mask_t'(1) << (id ^ ID_W'(1)))) : '0;
      default: return used ? one_hot : '0;
    endcase
  endfunction

  function automatic wcount_t length_words(uc_len_e len, wcount_t imm, wcount_t s, wcount_t ew,
                                           wcount_t xw);
    case (len)
      WL_S:    return s;
      WL_S1:   return s + 7'd1;
      WL_S2:   return s + 7'd2;
      WL_S3:   return s + 7'd3;
      WL_EW:   return ew;
      WL_XW:   return xw;
      WL_ONE:  return 7'd1;
      WL_TWO:  return 7'd2;
      default: return imm;
    endcase
  endfunction

  // Every pass of a multi-pass operation writes all of D, so a register is
  // final only after passes x words write strobes.
  function automatic tgt_t alu_writes(alu_op_e op, wcount_t words);
    case (op)
      ALU_N0: return tgt_t'(2);
      ALU_SUBADD, ALU_MODSUB, ALU_HALVE, ALU_CSUB: return tgt_t'(words) << 1;
      ALU_MODADD, ALU_MODDBL: return (tgt_t'(words) << 1) + tgt_t'(words);
      default: return tgt_t'(words);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  assign dec_in = fb_vld_r ? fb_r : i_rom_data;

  always_comb begin
    logic writes;
    logic [IMM_W-1:0] pos_imm;

    dec = '0;
    dec.cls = dec_in.cls;
    dec.op = dec_in.op;
    dec.aux = dec_in.aux;
    dec.pc = dec_pc;
    dec.target = dec_in.target;
    dec.imm = dec_in.imm;
    dec.words = length_words(dec_in.len, dec_in.imm[WCOUNT_W-1:0], s_r, ew_r, xw_r);
    dec.rows = length_words(dec_in.rows, dec_in.imm[WCOUNT_W-1:0], s_r, ew_r, xw_r);
    dec.a_addr = operand_addr(
      dec_in.a.mode,
      dec_in.a.id,
      dec_in.a.bank,
      dec_in.a.offset,
      stride_log_r,
      s_r,
      wval_nxt,
      swap_nxt
    );
    dec.b_addr = operand_addr(
      dec_in.b.mode,
      dec_in.b.id,
      dec_in.b.bank,
      dec_in.b.offset,
      stride_log_r,
      s_r,
      wval_nxt,
      swap_nxt
    );
    dec.c_addr = operand_addr(
      dec_in.c.mode,
      dec_in.c.id,
      dec_in.c.bank,
      dec_in.c.offset,
      stride_log_r,
      s_r,
      wval_nxt,
      swap_nxt
    );
    dec.d_addr = operand_addr(
      dec_in.d.mode,
      dec_in.d.id,
      dec_in.d.bank,
      dec_in.d.offset,
      stride_log_r,
      s_r,
      wval_nxt,
      swap_nxt
    );
    dec.width = win_nxt - 3'd1;
    pos_imm = pos_nxt;
    if ((dec_in.cls == UC_ALU) && dec_in.aux[AUX_IMM_POS]) begin
      dec.imm = pos_imm;
    end

    // Sources, destination and its word count
    writes = 1'b0;
    case (dec_in.cls)
      UC_ALU: begin
        dec.src_mask = operand_mask(dec_in.a.used, dec_in.a.mode, dec_in.a.id, win_nxt) |
            operand_mask(dec_in.b.used, dec_in.b.mode, dec_in.b.id, win_nxt) |
            operand_mask(dec_in.c.used, dec_in.c.mode, dec_in.c.id, win_nxt);
        writes = dec_in.d.used;
        dec.dst_words = alu_writes(alu_op_e'(dec_in.op), dec.words);
      end
      UC_MONT: begin
        dec.src_mask = operand_mask(dec_in.a.used, dec_in.a.mode, dec_in.a.id, win_nxt);
        if (!dec_in.aux[AUX_CHAIN]) begin
          dec.src_mask = dec.src_mask |
              operand_mask(dec_in.b.used, dec_in.b.mode, dec_in.b.id, win_nxt);
        end
        writes = dec_in.d.used && (mont_op_e'(dec_in.op[1:0]) != MONT_MLOAD);
        dec.dst_words = (mont_op_e'(dec_in.op[1:0]) == MONT_MUL) ?
            tgt_t'(dec.rows) + tgt_t'(dec.words) : tgt_t'(s_r) + tgt_t'(3);
      end
      UC_SYS: begin
        // Services write through the thread port, which is not counted, and
        // block until done, so their register only needs to be settled.
        dec.src_mask = operand_mask(dec_in.d.used, dec_in.d.mode, dec_in.d.id, win_nxt);
      end
      default: ;
    endcase
    dec.dst_valid = writes;
    dec.dst_id = dec_in.d.id;
  end

  // ---------------------------------------------------------------------------
  // Issue conditions
  // ---------------------------------------------------------------------------
  logic srcs_ready;
  logic mont_stream;
  logic dst_free;
  logic ctrl_taken;
  logic [UC_AW-1:0] ctrl_target;
  logic sys_blocking;
  logic mont_more;
  count_t cnt_sel;
  count_t cnt_dec;

  // An array operation streams its operands no faster than one word per slot,
  // which is the rate of a one-operation train's result, so it may start once
  // the first words of such a source are written.
  assign mont_stream = (x_r.cls == UC_MONT) && (mont_op_e'(x_r.op[1:0]) != MONT_MLOAD);
  assign srcs_ready = &(~x_r.src_mask | ready_vec | (mont_stream ? early_vec : '0));
  assign mont_more = x_r.aux[AUX_MORE];
  assign cnt_sel = cnt_r[x_r.aux[AUX_CNT_LSB+:2]];
  assign cnt_dec = cnt_sel - count_t'(1);

  always_comb begin
    dst_free = 1'b1;
    if (x_r.dst_valid) begin
      dst_free = ready_vec[x_r.dst_id];
      if ((x_r.cls == UC_ALU) && rd_arr_r[x_r.dst_id]) begin
        dst_free = 1'b0;
      end
      if ((x_r.cls == UC_MONT) && rd_alu_r[x_r.dst_id]) begin
        dst_free = 1'b0;
      end
    end
  end

  always_comb begin
    x_ok = srcs_ready && dst_free;
    case (x_r.cls)
      UC_CTRL: begin
        case (uc_ctrl_e'(x_r.op))
          CT_JF, CT_JNF, CT_LDWIN, CT_LDSWAP: x_ok = alu_quiet;
          CT_WAIT: x_ok = alu_quiet && mont_quiet;
          default: x_ok = 1'b1;
        endcase
      end
      UC_SYS:  x_ok = srcs_ready && alu_quiet && mont_quiet;
      default: ;
    endcase
  end

  always_comb begin
    ctrl_taken  = 1'b0;
    ctrl_target = x_r.target;
    if (x_r.cls == UC_CTRL) begin
      case (uc_ctrl_e'(x_r.op))
        CT_JMP, CT_CALL: ctrl_taken = 1'b1;
        CT_RET: begin
          ctrl_taken  = 1'b1;
          ctrl_target = stack_r[sp_r-SP_W'(1)];
        end
        CT_JOPC: ctrl_taken = (x_r.imm[7:0] == opcode_r);
        CT_JSLE: ctrl_taken = ({6'b0, s_r} <= x_r.imm);
        CT_JELE: ctrl_taken = ({3'b0, e_bytes_r} <= x_r.imm);
        CT_JF: ctrl_taken = alu_flag_r;
        CT_JNF: ctrl_taken = !alu_flag_r;
        CT_DJNZ: ctrl_taken = (cnt_dec != '0);
        default: ;
      endcase
    end
  end

  assign sys_blocking = (sys_op_e'(x_r.op[2:0]) == SYS_LOAD) ||
      (sys_op_e'(x_r.op[2:0]) == SYS_KEY) || (sys_op_e'(x_r.op[2:0]) == SYS_RAND) ||
      (sys_op_e'(x_r.op[2:0]) == SYS_STORE);

  // Handshakes
  assign o_alu_valid = (state_r inside {ST_RUN, ST_ABORT}) && x_vld_r && (x_r.cls == UC_ALU) && x_ok;
  assign o_mont_valid = (state_r inside {ST_RUN, ST_ABORT}) && x_vld_r && (x_r.cls == UC_MONT) &&
      !mont_more && x_ok;
  assign o_sys_valid = (state_r == ST_RUN) && x_vld_r && (x_r.cls == UC_SYS) && x_ok;

  always_comb begin
    x_fire = 1'b0;
    if (x_vld_r && (state_r inside {ST_RUN, ST_ABORT})) begin
      case (x_r.cls)
        UC_CTRL: x_fire = (state_r == ST_RUN) && x_ok;
        UC_ALU: x_fire = o_alu_valid && i_alu_ready;
        UC_MONT:
        x_fire = mont_more ? ((state_r == ST_RUN) && x_ok) : (o_mont_valid && i_mont_ready);
        default: x_fire = o_sys_valid && i_sys_ready;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------
  assign redirect = ((state_r == ST_RUN) && x_fire && ctrl_taken) ||
      ((state_r == ST_SETUP) && (setup_cnt_r == 3'(SETUP_CYCLES - 1)));
  assign redirect_pc = (state_r == ST_SETUP) ? '0 : ctrl_target;
  assign x_take = !x_vld_r || x_fire;
  assign load_x = (state_nxt == ST_RUN) && !redirect && x_take && (fb_vld_r || rom_vld_r);
  assign dec_pc = fb_vld_r ? fb_pc_r : rom_pc_r;
  assign flush = redirect || (state_nxt inside {ST_IDLE, ST_SETUP, ST_ABORT});

  always_comb begin
    fb_vld_nxt = fb_vld_r;
    if (flush) begin
      fb_vld_nxt = 1'b0;
    end else if (load_x && fb_vld_r) begin
      fb_vld_nxt = rom_vld_r;
    end else if (!load_x && rom_vld_r) begin
      fb_vld_nxt = 1'b1;
    end
  end

  assign fetch_addr = redirect ? redirect_pc : pc_r;
  assign fetch_en = redirect || ((state_r == ST_RUN) && (state_nxt == ST_RUN) && !fb_vld_nxt);
  assign pc_nxt = fetch_en ? fetch_addr + UC_AW'(1) : fetch_addr;
  assign o_rom_addr = fetch_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pc_r      <= '0;
      rom_vld_r <= 1'b0;
      rom_pc_r  <= '0;
      fb_vld_r  <= 1'b0;
      fb_r      <= '0;
      fb_pc_r   <= '0;
    end else begin
      pc_r      <= pc_nxt;
      rom_vld_r <= fetch_en;
      rom_pc_r  <= fetch_addr;
      fb_vld_r  <= fb_vld_nxt;
      if (rom_vld_r && (!load_x || fb_vld_r)) begin
        fb_r    <= i_rom_data;
        fb_pc_r <= rom_pc_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_vld_r <= 1'b0;
      x_r     <= '0;
    end else begin
      if (load_x) begin
        x_vld_r <= 1'b1;
        x_r     <= dec;
      end else if (x_fire || redirect || (state_r == ST_IDLE) ||
                   ((state_r == ST_ABORT) && !o_mont_valid && !o_alu_valid)) begin
        x_vld_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_start) state_nxt = ST_SETUP;
      ST_SETUP: if (setup_cnt_r == 3'(SETUP_CYCLES - 1)) state_nxt = ST_RUN;
      ST_RUN: begin
        if (i_abort) begin
          state_nxt = ST_ABORT;
        end else if (x_fire && (x_r.cls == UC_SYS)) begin
          if (sys_op_e'(x_r.op[2:0]) == SYS_END) begin
            state_nxt = ST_IDLE;
          end else if (sys_blocking) begin
            state_nxt = ST_SYS_WAIT;
          end
        end
      end
      ST_SYS_WAIT: begin
        if (i_abort) begin
          state_nxt = ST_ABORT;
        end else if (i_sys_done) begin
          state_nxt = ST_RUN;
        end
      end
      ST_ABORT: begin
        if (!o_mont_valid && !o_alu_valid && alu_quiet && mont_quiet) begin
          state_nxt = ST_IDLE;
        end
      end
      default:  state_nxt = ST_IDLE;
    endcase
    if ((state_r == ST_SETUP) && i_abort) begin
      state_nxt = ST_ABORT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      setup_cnt_r <= '0;
      o_idle_ack  <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      setup_cnt_r <= (state_r == ST_SETUP) ? setup_cnt_r + 3'd1 : '0;
      o_idle_ack  <= (state_r == ST_ABORT) && (state_nxt == ST_IDLE);
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  logic ctrl_fire;
  uc_ctrl_e ctrl_op;
  count_t count_load;
  count_t nwin_sel;

  assign ctrl_fire = x_fire && (x_r.cls == UC_CTRL);
  assign ctrl_op   = uc_ctrl_e'(x_r.op);

  // Widths outside 2 to 5 read the five-bit count
  count_t nwin_e_sel;
  count_t nwin_x_sel;

  always_comb begin
    case (win_r)
      3'd2: begin
        nwin_e_sel = nwin_e_r[2];
        nwin_x_sel = nwin_x_r[2];
      end
      3'd3: begin
        nwin_e_sel = nwin_e_r[3];
        nwin_x_sel = nwin_x_r[3];
      end
      3'd4: begin
        nwin_e_sel = nwin_e_r[4];
        nwin_x_sel = nwin_x_r[4];
      end
      default: begin
        nwin_e_sel = nwin_e_r[5];
        nwin_x_sel = nwin_x_r[5];
      end
    endcase
  end

  always_comb begin
    case (uc_count_src_e'(x_r.aux[AUX_SRC_LSB+:3]))
      CS_NWIN_E: nwin_sel = nwin_e_sel;
      CS_NWIN_X: nwin_sel = nwin_x_sel;
      CS_DBL:    nwin_sel = dbl_r;
      CS_DBL_Z:  nwin_sel = dbl_z_r;
      CS_SQR:    nwin_sel = sqr_r;
      default:   nwin_sel = count_t'(x_r.imm);
    endcase
    count_load = nwin_sel;
  end

  always_comb begin
    count_t top;
    win_nxt  = win_r;
    wval_nxt = wval_r;
    swap_nxt = swap_r;
    pos_nxt  = pos_r;
    top      = window_top(nwin_sel - count_t'(1), win_r);
    if (ctrl_fire) begin
      case (ctrl_op)
        CT_SETWIN: win_nxt = x_r.imm[WIN_W-1:0];
        CT_LDPOS:  pos_nxt = top;
        CT_DECPOS: pos_nxt = pos_r - IMM_W'(win_r);
        CT_LDWIN:  wval_nxt = alu_xval_r & ID_W'((1 << win_r) - 1);
        CT_LDSWAP: swap_nxt = alu_flag_r;
        default:   ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r  <= 3'd4;
      wval_r <= '0;
      swap_r <= 1'b0;
      pos_r  <= '0;
      sp_r   <= '0;
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        cnt_r[index] <= '0;
      end
      for (int index = 0; index < STACK_DEPTH; index++) begin
        stack_r[index] <= '0;
      end
    end else if (state_r == ST_SETUP) begin
      win_r  <= 3'd4;
      wval_r <= '0;
      swap_r <= 1'b0;
      pos_r  <= '0;
      sp_r   <= '0;
    end else begin
      win_r  <= win_nxt;
      wval_r <= wval_nxt;
      swap_r <= swap_nxt;
      pos_r  <= pos_nxt;
      if (ctrl_fire) begin
        case (ctrl_op)
          CT_LDC:  cnt_r[x_r.aux[AUX_CNT_LSB+:2]] <= count_load;
          CT_DJNZ: cnt_r[x_r.aux[AUX_CNT_LSB+:2]] <= cnt_dec;
          CT_CALL: begin
            stack_r[sp_r] <= x_r.pc + UC_AW'(1);
            sp_r          <= sp_r + SP_W'(1);
          end
          CT_RET:  sp_r <= sp_r - SP_W'(1);
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Train collection and issue payloads
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_idx_r <= '0;
      for (int index = 0; index < TRAIN_MAX - 1; index++) begin
        train_a_r[index] <= '0;
        train_b_r[index] <= '0;
        train_d_r[index] <= '0;
      end
      train_mask_r <= '0;
      train_dst0_r <= '0;
    end else if (state_r == ST_SETUP) begin
      train_idx_r  <= '0;
      train_mask_r <= '0;
    end else if (x_fire && (x_r.cls == UC_MONT)) begin
      if (mont_more) begin
        train_mask_r           <= train_mask_r | x_r.src_mask;
        train_a_r[train_idx_r] <= x_r.a_addr;
        train_b_r[train_idx_r] <= x_r.b_addr;
        train_d_r[train_idx_r] <= x_r.d_addr;
        train_idx_r            <= train_idx_r + 2'd1;
        if (train_idx_r == '0) begin
          train_dst0_r <= x_r.dst_id;
        end
      end else begin
        train_idx_r  <= '0;
        train_mask_r <= '0;
      end
    end
  end

  always_comb begin
    o_mont          = '0;
    o_mont.op       = mont_op_e'(x_r.op[1:0]);
    o_mont.mod_sel  = x_r.aux[AUX_MOD_LSB+:2];
    o_mont.words    = x_r.words;
    o_mont.rows     = x_r.rows;
    o_mont.count_m1 = train_idx_r;
    o_mont.b_chain  = x_r.aux[AUX_CHAIN];
    for (int index = 0; index < TRAIN_MAX; index++) begin
      if (2'(index) < train_idx_r) begin
        o_mont.a_base[index] = train_a_r[index];
        o_mont.b_base[index] = train_b_r[index];
        o_mont.d_base[index] = train_d_r[index];
      end else if (2'(index) == train_idx_r) begin
        o_mont.a_base[index] = x_r.a_addr;
        o_mont.b_base[index] = x_r.b_addr;
        o_mont.d_base[index] = x_r.d_addr;
      end
    end
  end

  always_comb begin
    o_alu        = '0;
    o_alu.op     = alu_op_e'(x_r.op);
    o_alu.words  = x_r.words;
    o_alu.a_base = x_r.a_addr;
    o_alu.b_base = x_r.b_addr;
    o_alu.c_base = x_r.c_addr;
    o_alu.d_base = x_r.d_addr;
    o_alu.width  = x_r.aux[AUX_WIDTH_WIN] ? x_r.width : 3'd0;
    o_alu.imm    = x_r.imm;
  end

  always_comb begin
    o_sys            = '0;
    o_sys.op         = sys_op_e'(x_r.op[2:0]);
    o_sys.len_kind   = len_kind_e'(x_r.aux[AUX_LEN_LSB+:2]);
    o_sys.base       = x_r.d_addr;
    o_sys.words      = x_r.words;
    o_sys.key_offset = x_r.imm[SLOT_AW-1:0];
    o_sys.status     = status_e'(x_r.imm[7:0]);
  end

  // ---------------------------------------------------------------------------
  // Unit quiet tracking
  // ---------------------------------------------------------------------------
  // Idle inputs may lag an accepted issue by a cycle or two, so a unit counts
  // as quiet only some cycles after its last issue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_recent_r  <= '0;
      mont_recent_r <= '0;
    end else begin
      if (o_alu_valid && i_alu_ready) begin
        alu_recent_r <= 2'(QUIET_CYCLES);
      end else if (alu_recent_r != '0) begin
        alu_recent_r <= alu_recent_r - 2'd1;
      end
      if (o_mont_valid && i_mont_ready) begin
        mont_recent_r <= 2'(QUIET_CYCLES);
      end else if (mont_recent_r != '0) begin
        mont_recent_r <= mont_recent_r - 2'd1;
      end
    end
  end

  // The quiet bits, flag and window value are registered, so no unit output
  // reaches the ROM address in the same cycle. They lag the units by one
  // cycle, which only delays the instructions that wait for them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_quiet  <= 1'b0;
      mont_quiet <= 1'b0;
      alu_flag_r <= 1'b0;
      alu_xval_r <= '0;
    end else begin
      alu_quiet  <= i_alu_idle && (alu_recent_r == '0) && !(o_alu_valid && i_alu_ready);
      mont_quiet <= i_mont_idle && (mont_recent_r == '0) && !(o_mont_valid && i_mont_ready);
      alu_flag_r <= i_alu_flag;
      alu_xval_r <= i_alu_xval[ID_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  function automatic logic [WIDE_ID_W:0] strobe_id(opaddr_t addr, logic [2:0] stride_log);
    logic [WIDE_ID_W-1:0] id;
    if (addr >= opaddr_t'(REGION1_BASE)) begin
      return {1'b1, WIDE_ID_W'(REGION1_ID)};
    end
    if (addr >= opaddr_t'(REGION0_BASE)) begin
      return {1'b1, WIDE_ID_W'(REGION0_ID)};
    end
    id = WIDE_ID_W'(addr >> stride_log);
    return {(id < WIDE_ID_W'(REGION0_ID)), id};
  endfunction

  // Decoded write strobes
  always_ff @(posedge i_clk) begin
    logic [WIDE_ID_W:0] decoded[3];
    decoded[0] = strobe_id(i_arr_wr_addr, stride_log_r);
    decoded[1] = strobe_id(i_alu_wr_addr[0], stride_log_r);
    decoded[2] = strobe_id(i_alu_wr_addr[1], stride_log_r);
    if (!i_rst_n) begin
      wr_vld_r <= '0;
      for (int index = 0; index < 3; index++) begin
        wr_id_r[index] <= '0;
      end
    end else begin
      wr_vld_r[0] <= i_arr_wr_valid && decoded[0][WIDE_ID_W];
      wr_vld_r[1] <= i_alu_wr_valid[0] && decoded[1][WIDE_ID_W];
      wr_vld_r[2] <= i_alu_wr_valid[1] && decoded[2][WIDE_ID_W];
      for (int index = 0; index < 3; index++) begin
        wr_id_r[index] <= decoded[index][ID_W-1:0];
      end
    end
  end

  // Per-register word counts
  logic dst_set;
  logic train_two_fire;
  stream_e dst_stream;
  assign dst_set = x_fire && x_r.dst_valid;

  // A train of two writes each result one word every two slots, so its
  // consumers may start once half of it is written. Longer trains and the
  // ALU are waited for in full.
  assign train_two_fire = x_fire && (x_r.cls == UC_MONT) && !mont_more && (train_idx_r == 2'd1);

  always_comb begin
    dst_stream = STREAM_NONE;
    if ((x_r.cls == UC_MONT) && !mont_more) begin
      if (train_idx_r == 2'd0) begin
        dst_stream = STREAM_ONE;
      end else if (train_idx_r == 2'd1) begin
        dst_stream = STREAM_TWO;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_REGS; index++) begin
      ready_vec[index] = !pend_r[index];
      case (stream_r[index])
        STREAM_ONE: early_vec[index] = count_r[index] >= tgt_t'(EARLY_WORDS);
        STREAM_TWO:
        early_vec[index] = count_r[index] >= (target_r[index] >> 1) + tgt_t'(EARLY_WORDS);
        default: early_vec[index] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == ST_SETUP)) begin
      for (int index = 0; index < NUM_REGS; index++) begin
        pend_r[index]   <= 1'b0;
        stream_r[index] <= STREAM_NONE;
        count_r[index]  <= '0;
        target_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_REGS; index++) begin
        tgt_t count_next;
        count_next = count_r[index];
        for (int port = 0; port < 3; port++) begin
          if (wr_vld_r[port] && (wr_id_r[port] == reg_id_t'(index))) begin
            count_next = count_next + tgt_t'(1);
          end
        end
        if (dst_set && (x_r.dst_id == reg_id_t'(index))) begin
          pend_r[index]   <= (x_r.dst_words != '0);
          stream_r[index] <= dst_stream;
          count_r[index]  <= '0;
          target_r[index] <= x_r.dst_words;
        end else begin
          count_r[index] <= count_next;
          if (count_next >= target_r[index]) begin
            pend_r[index] <= 1'b0;
          end
          if (train_two_fire && (train_dst0_r == reg_id_t'(index))) begin
            stream_r[index] <= STREAM_TWO;
          end
        end
      end
    end
  end

  // Registers read by issued work, for write-after-read across units
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == ST_SETUP)) begin
      rd_arr_r <= '0;
      rd_alu_r <= '0;
    end else begin
      if (o_mont_valid && i_mont_ready) begin
        rd_arr_r <= rd_arr_r | x_r.src_mask | train_mask_r;
      end else if (mont_quiet) begin
        rd_arr_r <= '0;
      end
      if (o_alu_valid && i_alu_ready) begin
        rd_alu_r <= rd_alu_r | x_r.src_mask;
      end else if (alu_quiet) begin
        rd_alu_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_REGS-1:0] pend_r_vec;
  always_comb begin
    for (int index = 0; index < NUM_REGS; index++) begin
      pend_r_vec[index] = pend_r[index];
    end
  end

  logic [NUM_REGS-1:0] strobe_hit;
  always_comb begin
    for (int index = 0; index < NUM_REGS; index++) begin
      strobe_hit[index] = 1'b0;
      for (int port = 0; port < 3; port++) begin
        if (wr_vld_r[port] && (wr_id_r[port] == reg_id_t'(index))) begin
          strobe_hit[index] = 1'b1;
        end
      end
    end
  end

  a_alu_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alu_valid && !i_alu_ready |=> o_alu_valid && $stable(
      o_alu
  ));
  a_mont_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mont_valid && !i_mont_ready |=> o_mont_valid && $stable(
      o_mont
  ));
  a_sys_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys_valid && !i_sys_ready && !i_abort |=> o_sys_valid && $stable(
      o_sys
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("sequencer %0d started while busy", THREAD_ID);
  a_strobe_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || state_r == ST_SETUP)
    (strobe_hit & ~pend_r_vec) == '0);
  a_stack_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctrl_fire && (ctrl_op == CT_CALL) |-> sp_r != SP_W'(STACK_DEPTH - 1));
  a_setup_params :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_RUN |-> (s_r >= 7'd2) && (s_r <= 7'(MAX_WORDS)));
  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fb_vld_r && rom_vld_r));
  a_train_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x_vld_r && (train_idx_r != '0) |-> x_r.cls == UC_MONT);
`endif

endmodule
