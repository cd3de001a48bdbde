// =============================================================================
// ipk_seq_decode.sv : sequencer instruction decode and operand addresses
// =============================================================================

module ipk_seq_decode
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
(
    input  uc_instr_t              i_instr,
    input  logic       [UC_AW-1:0] i_pc,
    input  wcount_t                i_s,
    input  wcount_t                i_h,
    input  wcount_t                i_s_eff,
    input  wcount_t                i_ew,
    input  wcount_t                i_xw,
    input  logic       [      2:0] i_stride_log,
    input  logic       [WIN_W-1:0] i_win,
    input  uc_reg_id_t             i_wval,
    input  uc_reg_id_t             i_wval2,
    input  logic                   i_swap,
    input  logic       [IMM_W-1:0] i_pos,
    output uc_issue_t              o_issue
);

  // ---------------------------------------------------------------------------
  // Operand resolution
  // ---------------------------------------------------------------------------
  function automatic opaddr_t operand_addr(
      uc_amode_e mode, uc_reg_id_t reg_id, logic [OPMEM_BANK_W-1:0] bank, uc_offset_e offset_sel,
      logic [2:0] stride_log, wcount_t s, wcount_t s_eff, uc_reg_id_t wval, logic swap);
    logic [REG_ID_W:0] id;
    opaddr_t base;
    opaddr_t offset;
    id = {1'b0, reg_id};
    case (mode)
      AM_WINDOW: id = id + {1'b0, wval};
      AM_PAIR:   id = {1'b0, reg_id[REG_ID_W-1:1], reg_id[0] ^ swap};
      default:   ;
    endcase
    base = opaddr_t'(id) << stride_log;
    if (mode == AM_REGION) begin
      base = reg_id[0] ? opaddr_t'(REGION1_BASE) : opaddr_t'(REGION0_BASE);
    end
    case (offset_sel)
      OFS_SM1: offset = opaddr_t'(s) - opaddr_t'(1);
      OFS_E1:  offset = opaddr_t'(s_eff) - opaddr_t'(1);
      OFS_S2:  offset = opaddr_t'(s) + opaddr_t'(2);
      default: offset = '0;
    endcase
    return base + opaddr_t'(bank) + offset;
  endfunction

  // A window operand may select any entry of its table, so it covers them all.
  function automatic uc_reg_mask_t operand_mask(logic used, uc_amode_e mode, uc_reg_id_t id,
                                                logic [WIN_W-1:0] win);
    uc_reg_mask_t one_hot;
    uc_reg_mask_t span;
    one_hot = uc_reg_mask_t'(1) << id;
    case (mode)
      AM_WINDOW: begin
        span = (uc_reg_mask_t'(1) << (1 << win)) - uc_reg_mask_t'(1);
        return used ? (span << id) : '0;
      end
      AM_PAIR: return used ? (one_hot | (uc_reg_mask_t'(1) << (id ^ REG_ID_W'(1)))) : '0;
      default: return used ? one_hot : '0;
    endcase
  endfunction

  function automatic wcount_t length_words(uc_len_e len, wcount_t imm, wcount_t s, wcount_t h,
                                           wcount_t s_eff, wcount_t ew, wcount_t xw);
    case (len)
      WL_S:    return s;
      WL_S1:   return s + 7'd1;
      WL_S2:   return s + 7'd2;
      WL_S3:   return s + 7'd3;
      WL_EW:   return ew;
      WL_XW:   return xw;
      WL_ONE:  return 7'd1;
      WL_TWO:  return 7'd2;
      WL_SEFF: return s_eff;
      WL_H:    return h;
      default: return imm;
    endcase
  endfunction

  localparam int unsigned DIGEST_WORDS = 8;

  // Every pass of a multi-pass operation writes all of D, so a register is
  // final only after passes x words write strobes.
  function automatic uc_words_t alu_writes(alu_op_e op, wcount_t words);
    case (op)
      ALU_N0: return uc_words_t'(2);
      ALU_HASH: return uc_words_t'(DIGEST_WORDS);
      ALU_SUBADD, ALU_MODSUB, ALU_HALVE, ALU_CSUB: return uc_words_t'(words) << 1;
      ALU_MODADD, ALU_MODDBL: return (uc_words_t'(words) << 1) + uc_words_t'(words);
      default: return uc_words_t'(words);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  always_comb begin
    logic writes;
    logic [IMM_W-1:0] pos_imm;
    uc_reg_id_t wval;

    o_issue = '0;
    o_issue.cls = i_instr.cls;
    o_issue.op = i_instr.op;
    o_issue.aux = i_instr.aux;
    o_issue.pc = i_pc;
    o_issue.target = i_instr.target;
    o_issue.imm = i_instr.imm;
    o_issue.words = length_words(i_instr.len, i_instr.imm[WCOUNT_W-1:0], i_s, i_h, i_s_eff, i_ew,
                                 i_xw);
    o_issue.rows = length_words(i_instr.rows, i_instr.imm[WCOUNT_W-1:0], i_s, i_h, i_s_eff, i_ew,
                                i_xw);

    // HASH carries the number of its segments, which it names in A and B,
    // and the top bits of its message byte count in the word count.
    if (i_instr.cls == UC_ALU && alu_op_e'(i_instr.op) == ALU_HASH) begin
      o_issue.words = wcount_t'({
        2'(i_instr.a.used) + 2'(i_instr.b.used), i_instr.aux[AUX_HASH_BYTES_LSB+:AUX_HASH_BYTES_W]
      });
    end

    // Second window value, for two tables read side by side
    wval = i_wval;
    if ((i_instr.cls inside {UC_ALU, UC_MONT}) && i_instr.aux[AUX_WIN2]) begin
      wval = i_wval2;
    end

    o_issue.a_addr = operand_addr(
      i_instr.a.mode,
      i_instr.a.id,
      i_instr.a.bank,
      i_instr.a.offset,
      i_stride_log,
      i_s,
      i_s_eff,
      wval,
      i_swap
    );
    o_issue.b_addr = operand_addr(
      i_instr.b.mode,
      i_instr.b.id,
      i_instr.b.bank,
      i_instr.b.offset,
      i_stride_log,
      i_s,
      i_s_eff,
      wval,
      i_swap
    );
    o_issue.c_addr = operand_addr(
      i_instr.c.mode,
      i_instr.c.id,
      i_instr.c.bank,
      i_instr.c.offset,
      i_stride_log,
      i_s,
      i_s_eff,
      wval,
      i_swap
    );
    o_issue.d_addr = operand_addr(
      i_instr.d.mode,
      i_instr.d.id,
      i_instr.d.bank,
      i_instr.d.offset,
      i_stride_log,
      i_s,
      i_s_eff,
      wval,
      i_swap
    );
    o_issue.width = i_win - 3'd1;
    pos_imm = i_pos;
    if ((i_instr.cls == UC_ALU) && i_instr.aux[AUX_IMM_POS]) begin
      o_issue.imm = pos_imm;
    end

    // Sources, destination and its word count
    writes = 1'b0;
    case (i_instr.cls)
      UC_ALU: begin
        o_issue.src_mask = operand_mask(i_instr.a.used, i_instr.a.mode, i_instr.a.id, i_win) |
            operand_mask(i_instr.b.used, i_instr.b.mode, i_instr.b.id, i_win) |
            operand_mask(i_instr.c.used, i_instr.c.mode, i_instr.c.id, i_win);
        writes = i_instr.d.used;
        o_issue.dst_words = alu_writes(alu_op_e'(i_instr.op), o_issue.words);
      end
      UC_MONT: begin
        // A chained train takes B, and A when it names the same operand,
        // from the previous train's results, so it does not wait for them.
        // Any other A is read from the operand memory and waited for.
        if (!i_instr.aux[AUX_CHAIN]) begin
          o_issue.src_mask = operand_mask(i_instr.a.used, i_instr.a.mode, i_instr.a.id, i_win) |
              operand_mask(i_instr.b.used, i_instr.b.mode, i_instr.b.id, i_win);
        end else if (i_instr.a != i_instr.b) begin
          o_issue.src_mask = operand_mask(i_instr.a.used, i_instr.a.mode, i_instr.a.id, i_win);
        end
        writes = i_instr.d.used && (mont_op_e'(i_instr.op[1:0]) != MONT_MLOAD);
        o_issue.dst_words = (mont_op_e'(i_instr.op[1:0]) == MONT_MUL) ?
            uc_words_t'(o_issue.rows) + uc_words_t'(o_issue.words) : uc_words_t'(i_s) + uc_words_t'(3);
      end
      UC_SYS: begin
        // Services write through the thread port, which is not counted, and
        // block until done, so their register only needs to be settled.
        o_issue.src_mask = operand_mask(i_instr.d.used, i_instr.d.mode, i_instr.d.id, i_win);
      end
      default: ;
    endcase
    o_issue.dst_valid = writes;
    o_issue.dst_id = i_instr.d.id;
  end

endmodule
