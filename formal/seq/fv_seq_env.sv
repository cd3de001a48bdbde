// =============================================================================
// fv_seq_env.sv : one sequencer with public-timing unit models
// =============================================================================

module fv_seq_env
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
#(
    parameter int unsigned THREAD_ID    = 0,
    parameter int unsigned STRIDE_LOG   = 5,
    parameter int unsigned MONT_LAT     = 1,
    parameter int unsigned SYS_LAT      = 1,
    parameter logic [15:0] SECRET_LOADS = 16'h0002,
    parameter int unsigned KEY_FIRST    = 0,
    parameter int unsigned KEY_LAST     = 255,
    parameter bit          PUBLIC_PASS  = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  job_params_t                  i_params,
    input  logic                         i_abort,
    // Shared pacing of the units
    input  logic                         i_alu_go,
    input  logic                         i_mont_go,
    input  logic                         i_sys_go,
    // ALU results
    input  logic                         i_flag_public,
    input  logic                         i_flag_secret,
    input  logic        [ALU_XVAL_W-1:0] i_xval_public,
    input  logic        [ALU_XVAL_W-1:0] i_xval_secret,
    // Microcode ROM
    output logic        [     UC_AW-1:0] o_rom_addr,
    input  uc_instr_t                    i_rom_data,
    // Observed issue
    output logic                         o_idle_ack,
    output logic                         o_sys_valid,
    output logic                         o_sys_ready,
    output sys_req_t                     o_sys,
    output logic                         o_mont_valid,
    output logic                         o_mont_ready,
    output mont_issue_t                  o_mont,
    output logic                         o_alu_valid,
    output logic                         o_alu_ready,
    output alu_issue_t                   o_alu,
    output logic                         o_flag_secret,
    output logic                         o_xval_secret
);

  localparam int unsigned CNT_W = 8;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [REG_ID_W-1:0] reg_id_t;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                     sys_ready;
  logic                     sys_done;
  logic                     mont_ready;
  logic                     mont_idle;
  logic                     mont_src_done;
  logic                     arr_wr_valid;
  opaddr_t                  arr_wr_addr;
  logic                     alu_ready;
  logic                     alu_idle;
  logic                     alu_flag;
  logic    [ALU_XVAL_W-1:0] alu_xval;
  logic    [           1:0] alu_wr_valid;
  opaddr_t [           1:0] alu_wr_addr;

  ipk_seq #(
      .THREAD_ID(THREAD_ID)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_rom_addr     (o_rom_addr),
      .i_rom_data     (i_rom_data),
      .i_start        (i_start),
      .i_params       (i_params),
      .i_abort        (i_abort),
      .o_idle_ack     (o_idle_ack),
      .o_sys_valid    (o_sys_valid),
      .i_sys_ready    (sys_ready),
      .o_sys          (o_sys),
      .i_sys_done     (sys_done),
      .o_mont_valid   (o_mont_valid),
      .i_mont_ready   (mont_ready),
      .o_mont         (o_mont),
      .i_mont_idle    (mont_idle),
      .i_mont_src_done(mont_src_done),
      .i_arr_wr_valid (arr_wr_valid),
      .i_arr_wr_addr  (arr_wr_addr),
      .o_alu_valid    (o_alu_valid),
      .i_alu_ready    (alu_ready),
      .o_alu          (o_alu),
      .i_alu_idle     (alu_idle),
      .i_alu_flag     (alu_flag),
      .i_alu_xval     (alu_xval),
      .i_alu_wr_valid (alu_wr_valid),
      .i_alu_wr_addr  (alu_wr_addr)
  );

  assign o_sys_ready  = sys_ready;
  assign o_mont_ready = mont_ready;
  assign o_alu_ready  = alu_ready;

  logic sys_take;
  logic mont_take;
  logic alu_take;

  assign sys_take  = o_sys_valid && sys_ready;
  assign mont_take = o_mont_valid && mont_ready;
  assign alu_take  = o_alu_valid && alu_ready;

  // ---------------------------------------------------------------------------
  // Secret tracking
  // ---------------------------------------------------------------------------
  // One bit per scoreboard register says whether it may hold a secret. Key
  // parts, the loads named in SECRET_LOADS, key words from KEY_FIRST to
  // KEY_LAST and entropy are secret. So is every result that reads a secret
  // register or a secret flag, or that is issued while the window value or
  // swap bit in force is secret.
  logic [NUM_REGS-1:0] taint_r;
  logic                flag_taint_r;
  logic                xval_taint_r;
  logic                chain_taint_r;
  logic                win_taint_r;
  logic                swap_taint_r;
  logic                bit_taint_r;
  logic                select_taint;
  logic [         3:0] load_index_r;
  cnt_t                mont_result_words;

  assign select_taint = win_taint_r || swap_taint_r;

  function automatic reg_id_t reg_of(opaddr_t addr);
    if (addr >= opaddr_t'(REGION1_BASE)) begin
      return reg_id_t'(REGION1_ID);
    end
    if (addr >= opaddr_t'(REGION0_BASE)) begin
      return reg_id_t'(REGION0_ID);
    end
    return reg_id_t'(addr >> STRIDE_LOG);
  endfunction

  // A write replaces the taint of its register only from word 0 over the
  // whole working footprint of s + 3 words, because the words above a shorter
  // write keep what they held. Regions are never replaced.
  function automatic logic covers_register(opaddr_t addr, cnt_t words);
    logic at_base;
    at_base = (addr < opaddr_t'(REGION0_BASE)) && (addr[STRIDE_LOG-1:0] == '0);
    return at_base && (words >= cnt_t'(u_seq.s_work_r) + cnt_t'(3));
  endfunction

  logic alu_reads_a;
  logic alu_uses_b;
  logic alu_uses_c;
  logic alu_src_taint;

  always_comb begin
    alu_reads_a = !(o_alu.op inside {ALU_SETW, ALU_XCONST});
    case (o_alu.op)
      ALU_ADD, ALU_SUB, ALU_CMPLT, ALU_SEL, ALU_AND, ALU_OR, ALU_XOR: begin
        alu_uses_b = 1'b1;
        alu_uses_c = 1'b0;
      end
      ALU_SUBADD, ALU_MODADD, ALU_MODSUB: begin
        alu_uses_b = 1'b1;
        alu_uses_c = 1'b1;
      end
      ALU_MODDBL, ALU_HALVE, ALU_CSUB, ALU_DBLSTEP, ALU_DBLEND: begin
        alu_uses_b = 1'b0;
        alu_uses_c = 1'b1;
      end
      default: begin
        alu_uses_b = 1'b0;
        alu_uses_c = 1'b0;
      end
    endcase
    alu_src_taint = alu_reads_a && taint_r[reg_of(o_alu.a_base)] ||
        alu_uses_b && taint_r[reg_of(o_alu.b_base)] ||
        alu_uses_c && taint_r[reg_of(o_alu.c_base)] || (o_alu.op == ALU_SEL) && flag_taint_r ||
        select_taint;
  end

  logic alu_writes_d;
  logic alu_sets_flag;
  logic alu_sets_xval;
  logic alu_keeps_d;

  always_comb begin
    alu_writes_d  = !(o_alu.op inside {ALU_CMPLT, ALU_ISZERO, ALU_BIT, ALU_EXT, ALU_BITLEN});
    alu_sets_flag = o_alu.op inside {ALU_ADD, ALU_SUB, ALU_CMPLT, ALU_ISZERO, ALU_BIT};
    alu_sets_xval = o_alu.op inside {ALU_EXT, ALU_BITLEN};
    alu_keeps_d   = (o_alu.op == ALU_N0) || !covers_register(o_alu.d_base, cnt_t'(o_alu.words));
  end

  logic mont_dst_taint[TRAIN_MAX];
  logic mont_train_taint;
  logic mont_keeps_d[TRAIN_MAX];

  always_comb begin
    mont_train_taint = 1'b0;
    for (int index = 0; index < TRAIN_MAX; index++) begin
      mont_dst_taint[index] = taint_r[reg_of(o_mont.a_base[index])] ||
          (o_mont.b_chain ? chain_taint_r : taint_r[reg_of(o_mont.b_base[index])]) ||
          select_taint;
      mont_keeps_d[index] = !covers_register(o_mont.d_base[index], mont_result_words);
      if (2'(index) <= o_mont.count_m1) begin
        mont_train_taint = mont_train_taint || mont_dst_taint[index];
      end
    end
  end

  // Key words from the slot offset over the word count
  logic key_secret;

  always_comb begin
    int unsigned key_end;
    key_end    = int'(o_sys.key_offset) + int'(o_sys.words);
    key_secret = (key_end > KEY_FIRST) && (int'(o_sys.key_offset) <= KEY_LAST);
  end

  // Selector loads, seen on the sequencer's own control fire
  logic          ctrl_fire;
  logic    [4:0] ctrl_op;

  assign ctrl_fire = u_seq.ctrl_fire;
  assign ctrl_op   = u_seq.x_r.op;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      taint_r       <= '0;
      flag_taint_r  <= 1'b0;
      xval_taint_r  <= 1'b0;
      chain_taint_r <= 1'b0;
      win_taint_r   <= 1'b0;
      swap_taint_r  <= 1'b0;
      bit_taint_r   <= 1'b0;
      load_index_r  <= '0;
    end else begin
      if (alu_take) begin
        if (alu_writes_d) begin
          taint_r[reg_of(o_alu.d_base)] <= alu_src_taint ||
              alu_keeps_d && taint_r[reg_of(o_alu.d_base)];
        end
        if (alu_sets_flag) begin
          flag_taint_r <= alu_src_taint;
        end
        if (alu_sets_xval) begin
          xval_taint_r <= alu_src_taint;
        end
      end
      if (mont_take && (o_mont.op != MONT_MLOAD)) begin
        for (int index = 0; index < TRAIN_MAX; index++) begin
          if (2'(index) <= o_mont.count_m1) begin
            taint_r[reg_of(o_mont.d_base[index])] <= mont_dst_taint[index] ||
                mont_keeps_d[index] && taint_r[reg_of(o_mont.d_base[index])];
          end
        end
        chain_taint_r <= mont_train_taint;
      end
      if (sys_take) begin
        case (o_sys.op)
          SYS_LOAD: begin
            taint_r[reg_of(o_sys.base)] <= (o_sys.len_kind == LEN_HALF) ||
                SECRET_LOADS[load_index_r] || taint_r[reg_of(o_sys.base)];
            if (load_index_r != '1) begin
              load_index_r <= load_index_r + 4'd1;
            end
          end
          SYS_KEY: taint_r[reg_of(o_sys.base)] <= key_secret || taint_r[reg_of(o_sys.base)];
          SYS_RAND: taint_r[reg_of(o_sys.base)] <= 1'b1;
          default: ;
        endcase
      end
      if (ctrl_fire) begin
        case (uc_ctrl_e'(ctrl_op))
          CT_LDWIN, CT_LDWIN2: win_taint_r <= xval_taint_r;
          CT_LDSWAP: begin
            swap_taint_r <= flag_taint_r;
            bit_taint_r  <= flag_taint_r;
          end
          CT_XSWAP: begin
            swap_taint_r <= flag_taint_r || bit_taint_r;
            bit_taint_r  <= flag_taint_r;
          end
          default: ;
        endcase
      end
    end
  end

  // Checks that end the job with an error status are taken as passed, so that
  // both copies run a valid key to its end. The flag is forced only while such
  // a jump waits, because its flag register is loaded in that cycle.
  logic exit_jump;
  logic exit_pass;

  assign exit_jump = u_seq.x_vld_r && (u_seq.x_r.cls == UC_CTRL) &&
      (uc_ctrl_e'(ctrl_op) inside {CT_JF, CT_JNF}) && fv_seq_exit_pkg::exit_at(u_seq.x_r.target) &&
      (flag_taint_r || PUBLIC_PASS);
  assign exit_pass = (uc_ctrl_e'(ctrl_op) == CT_JNF);

  assign o_flag_secret = flag_taint_r;
  assign o_xval_secret = xval_taint_r;
  assign alu_flag      = exit_jump ? exit_pass : flag_taint_r ? i_flag_secret : i_flag_public;
  assign alu_xval      = xval_taint_r ? i_xval_secret : i_xval_public;

  // ---------------------------------------------------------------------------
  // ALU lane model
  // ---------------------------------------------------------------------------
  // One operation at a time, two write strobes a cycle, every pass writing
  // all of D as the lane does.
  logic    alu_busy_r;
  cnt_t    alu_left_r;
  cnt_t    alu_word_r;
  wcount_t alu_words_r;
  opaddr_t alu_base_r;
  cnt_t    alu_strobes;

  always_comb begin
    case (o_alu.op)
      ALU_N0: alu_strobes = cnt_t'(2);
      ALU_SUBADD, ALU_MODSUB, ALU_HALVE, ALU_CSUB: alu_strobes = cnt_t'(o_alu.words) << 1;
      ALU_MODADD, ALU_MODDBL: alu_strobes = (cnt_t'(o_alu.words) << 1) + cnt_t'(o_alu.words);
      default: alu_strobes = alu_writes_d ? cnt_t'(o_alu.words) : cnt_t'(0);
    endcase
  end

  assign alu_ready = !alu_busy_r && i_alu_go;
  assign alu_idle  = !alu_busy_r;

  always_comb begin
    cnt_t word_hi;
    word_hi         = alu_word_r + cnt_t'(1);
    alu_wr_valid[0] = alu_busy_r && (alu_left_r != '0);
    alu_wr_valid[1] = alu_busy_r && (alu_left_r > cnt_t'(1)) && (word_hi != cnt_t'(alu_words_r));
    alu_wr_addr[0]  = alu_base_r + opaddr_t'(alu_word_r);
    alu_wr_addr[1]  = alu_base_r + opaddr_t'(word_hi);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_busy_r  <= 1'b0;
      alu_left_r  <= '0;
      alu_word_r  <= '0;
      alu_words_r <= '0;
      alu_base_r  <= '0;
    end else if (alu_take) begin
      alu_busy_r  <= 1'b1;
      alu_left_r  <= alu_strobes;
      alu_word_r  <= '0;
      alu_words_r <= (o_alu.op == ALU_N0) ? wcount_t'(2) : o_alu.words;
      alu_base_r  <= o_alu.d_base;
    end else if (alu_busy_r) begin
      if (alu_left_r == '0) begin
        alu_busy_r <= 1'b0;
      end else begin
        // A pass ends on an odd word count with a single strobe
        if (alu_wr_valid[1]) begin
          alu_left_r <= alu_left_r - cnt_t'(2);
          alu_word_r <= (alu_word_r + cnt_t'(2) == cnt_t'(alu_words_r)) ? '0 :
              alu_word_r + cnt_t'(2);
        end else begin
          alu_left_r <= alu_left_r - cnt_t'(1);
          alu_word_r <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Array model
  // ---------------------------------------------------------------------------
  // One train at a time, one result word a cycle after a fixed latency. The
  // end of the train's reads is reported in the cycle of its first word.
  logic                    mont_busy_r;
  logic                    mont_owed_r;
  cnt_t                    mont_wait_r;
  logic    [          1:0] mont_index_r;
  logic    [          1:0] mont_last_r;
  cnt_t                    mont_word_r;
  cnt_t                    mont_words_r;
  opaddr_t [TRAIN_MAX-1:0] mont_base_r;

  always_comb begin
    case (o_mont.op)
      MONT_MUL:   mont_result_words = cnt_t'(o_mont.rows) + cnt_t'(o_mont.words);
      MONT_MLOAD: mont_result_words = '0;
      default:    mont_result_words = cnt_t'(i_params.words) + cnt_t'(3);
    endcase
  end

  assign mont_ready    = !mont_busy_r && i_mont_go;
  assign mont_idle     = !mont_busy_r;
  assign mont_src_done = mont_busy_r && (mont_wait_r == '0) && mont_owed_r;
  assign arr_wr_valid  = mont_busy_r && (mont_wait_r == '0) && (mont_words_r != '0);
  assign arr_wr_addr   = mont_base_r[mont_index_r] + opaddr_t'(mont_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mont_busy_r  <= 1'b0;
      mont_owed_r  <= 1'b0;
      mont_wait_r  <= '0;
      mont_index_r <= '0;
      mont_last_r  <= '0;
      mont_word_r  <= '0;
      mont_words_r <= '0;
      mont_base_r  <= '0;
    end else if (mont_take) begin
      mont_busy_r  <= 1'b1;
      mont_owed_r  <= 1'b1;
      mont_wait_r  <= cnt_t'(MONT_LAT);
      mont_index_r <= '0;
      mont_last_r  <= o_mont.count_m1;
      mont_word_r  <= '0;
      mont_words_r <= mont_result_words;
      mont_base_r  <= o_mont.d_base;
    end else if (mont_busy_r) begin
      if (mont_src_done) begin
        mont_owed_r <= 1'b0;
      end
      if (mont_wait_r != '0) begin
        mont_wait_r <= mont_wait_r - cnt_t'(1);
      end else if ((mont_words_r == '0) ||
                   ((mont_word_r + cnt_t'(1) == mont_words_r) && (mont_index_r == mont_last_r))) begin
        mont_busy_r <= 1'b0;
      end else if (mont_word_r + cnt_t'(1) == mont_words_r) begin
        mont_word_r  <= '0;
        mont_index_r <= mont_index_r + 2'd1;
      end else begin
        mont_word_r <= mont_word_r + cnt_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Thread service model
  // ---------------------------------------------------------------------------
  logic sys_busy_r;
  cnt_t sys_wait_r;

  assign sys_ready = !sys_busy_r && i_sys_go;
  assign sys_done  = sys_busy_r && (sys_wait_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sys_busy_r <= 1'b0;
      sys_wait_r <= '0;
    end else if (sys_take && (o_sys.op inside {SYS_LOAD, SYS_KEY, SYS_RAND, SYS_STORE})) begin
      sys_busy_r <= 1'b1;
      sys_wait_r <= cnt_t'(SYS_LAT);
    end else if (sys_busy_r) begin
      if (sys_wait_r == '0) begin
        sys_busy_r <= 1'b0;
      end else begin
        sys_wait_r <= sys_wait_r - cnt_t'(1);
      end
    end
  end

endmodule
