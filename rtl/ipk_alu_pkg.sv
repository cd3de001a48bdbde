// =============================================================================
// ipk_alu_pkg.sv : pass decode and beat types of the ALU lane
// =============================================================================

package ipk_alu_pkg;

  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BEAT_W = WCOUNT_W - 1;
  localparam int unsigned PASS_W = 2;
  localparam int unsigned BITLEN_W = WCOUNT_W + 7;
  localparam int unsigned N0_BITS = 128;
  localparam int unsigned N0_STEP_BITS = 4;
  localparam int unsigned N0_STEPS = N0_BITS / N0_STEP_BITS;
  localparam int unsigned FWD_BEATS = 5;

  // Doubling chains: imm bit 0 picks the chain, bit 1 starts it
  localparam int unsigned NUM_CHAINS = 2;
  localparam int unsigned CHAIN_SEL_BIT = 0;
  localparam int unsigned CHAIN_FIRST_BIT = 1;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [PASS_W-1:0] pass_t;
  typedef logic [BITLEN_W-1:0] bitlen_t;

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    XS_A     = 2'd0,
    XS_D     = 2'd1,
    XS_IMM   = 2'd2,
    XS_CONST = 2'd3
  } xsrc_e;

  typedef enum logic [2:0] {
    YS_NONE  = 3'd0,
    YS_B     = 3'd1,
    YS_C     = 3'd2,
    YS_DUP   = 3'd3,
    YS_SHIFT = 3'd4
  } ysrc_e;

  // Whether the Y term is added or the pass copies X
  typedef enum logic [2:0] {
    MS_ONE     = 3'd0,
    MS_LOWBIT  = 3'd1,
    MS_BORROW1 = 3'd2,
    MS_MODRED  = 3'd3,
    MS_NONE    = 3'd4
  } mask_e;

  // Step or end of a doubling chain
  typedef enum logic [1:0] {
    CH_NONE = 2'd0,
    CH_STEP = 2'd1,
    CH_END  = 2'd2
  } chain_e;

  typedef enum logic [1:0] {
    RS_SUM   = 2'd0,
    RS_SEL   = 2'd1,
    RS_SHIFT = 2'd2,
    RS_LOGIC = 2'd3
  } result_e;

  typedef enum logic [1:0] {
    LF_AND   = 2'd0,
    LF_OR    = 2'd1,
    LF_XOR   = 2'd2,
    LF_BSWAP = 2'd3
  } logic_fn_e;

  typedef enum logic [2:0] {
    FS_NONE   = 3'd0,
    FS_CARRY  = 3'd1,
    FS_BORROW = 3'd2,
    FS_ZERO   = 3'd3,
    FS_BIT    = 3'd4
  } flag_e;

  typedef enum logic [1:0] {
    VS_NONE   = 2'd0,
    VS_EXT    = 2'd1,
    VS_BITLEN = 2'd2
  } xval_e;

  typedef struct packed {
    xsrc_e   xsrc;
    ysrc_e   ysrc;
    logic    yinv;
    logic    cin;
    mask_e   mask;
    result_e result;
    logic_fn_e logic_fn;
    logic    write;
    flag_e   flag;
    xval_e   xval;
    logic    n0;
    chain_e  chain;
  } pass_cfg_t;

  localparam pass_cfg_t PASS_COPY = '{
      xsrc: XS_A,
      ysrc: YS_NONE,
      yinv: 1'b0,
      cin: 1'b0,
      mask: MS_ONE,
      result: RS_SUM,
      logic_fn: LF_AND,
      write: 1'b1,
      flag: FS_NONE,
      xval: VS_NONE,
      n0: 1'b0,
      chain: CH_NONE
  };

  // ---------------------------------------------------------------------------
  // Curve25519 constants of XCONST
  // ---------------------------------------------------------------------------
  localparam int unsigned XCONST_WORDS = 8;
  localparam int unsigned XCONST_W = XCONST_WORDS * WORD_W;

  typedef logic [XCONST_W-1:0] xconst_t;

  localparam xconst_t XC_P = xconst_t'(
      256'h7fffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffed);
  localparam xconst_t XC_P_SHIFTED = XC_P << 131;
  localparam xconst_t XC_A24 = xconst_t'(121665);
  localparam xconst_t XC_A = xconst_t'(486662);
  localparam xconst_t XC_ORDER_CURVE = xconst_t'(
      256'h80000000000000000000000000000000a6f7cef517bce6b2c09318d2e7ae9f68);
  localparam xconst_t XC_ORDER_TWIST = xconst_t'(
      256'h7fffffffffffffffffffffffffffffff5908310ae843194d3f6ce72d18516074);
  localparam xconst_t XC_SCALAR_MASK = xconst_t'(
      256'h7ffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffff8);
  localparam xconst_t XC_SCALAR_TOP = xconst_t'(1) << 254;
  localparam xconst_t XC_U_MASK = (xconst_t'(1) << 255) - xconst_t'(1);

  function automatic word_t xconst_word(logic [3:0] index, wcount_t word);
    xconst_t value;
    case (index)
      4'd0:    value = XC_P;
      4'd1:    value = XC_P_SHIFTED;
      4'd2:    value = XC_A24;
      4'd3:    value = XC_A;
      4'd4:    value = XC_ORDER_CURVE;
      4'd5:    value = XC_ORDER_TWIST;
      4'd6:    value = XC_SCALAR_MASK;
      4'd7:    value = XC_SCALAR_TOP;
      4'd8:    value = XC_U_MASK;
      default: value = '0;
    endcase
    if (word >= wcount_t'(XCONST_WORDS)) begin
      return '0;
    end
    return value[word[2:0]*WORD_W+:WORD_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Hash instructions
  // ---------------------------------------------------------------------------
  // HSEG queues a segment for the next HASH, which takes the message byte
  // count from the low bits of words above the 13 bits of imm.
  localparam int unsigned HASH_SEGMENTS = 2;
  localparam int unsigned HASH_SEG_COUNT_W = 2;
  localparam int unsigned HASH_BYTES_HI_W = 2;

  function automatic word_t byte_swap(word_t value);
    word_t swapped;
    for (int index = 0; index < WORD_W / 8; index++) begin
      swapped[index*8+:8] = value[WORD_W-8-index*8+:8];
    end
    return swapped;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat tag carried from the read stage to the write stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pass_cfg_t   cfg;
    pass_t       pass;
    logic        first;
    logic        last;
    logic        lane1;
    logic        fwd_in;
    logic        fwd_out;
    wcount_t     word;
    opaddr_t     waddr0;
    opaddr_t     waddr1;
    logic [12:0] imm;
    logic [2:0]  width;
  } beat_tag_t;

  // ---------------------------------------------------------------------------
  // Operand controls of the beat at the head of the add stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic fwd_in;
    logic shift;
    logic shl;
    logic lane1;
    logic last;
    logic y_mem;
    logic y_dup;
    logic yinv;
  } beat_prep_t;

  // Both functions below read only a few fields of the tag.
  // verilator lint_off UNUSEDSIGNAL
  function automatic beat_prep_t beat_prep(beat_tag_t tag);
    beat_prep_t prep;
    prep.fwd_in = tag.fwd_in;
    prep.shift  = tag.cfg.result == RS_SHIFT;
    prep.shl    = tag.cfg.chain == CH_STEP;
    prep.lane1  = tag.lane1;
    prep.last   = tag.last;
    prep.y_mem  = tag.cfg.ysrc inside {YS_B, YS_C};
    prep.y_dup  = tag.cfg.ysrc == YS_DUP;
    prep.yinv   = tag.cfg.yinv;
    return prep;
  endfunction

  // Word pair of SETW and XCONST, given to the lane as read data
  function automatic word_t [1:0] source_words(beat_tag_t tag);
    word_t [1:0] words;
    words = '0;
    if (tag.cfg.xsrc == XS_IMM) begin
      words[0] = (tag.word == '0) ? word_t'(tag.imm) : '0;
    end else begin
      words[0] = xconst_word(tag.imm[3:0], tag.word);
      words[1] = xconst_word(tag.imm[3:0], tag.word + 1'b1);
    end
    return words;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Operation decode
  // ---------------------------------------------------------------------------
  function automatic pass_t last_pass(alu_op_e op);
    case (op)
      ALU_SUBADD, ALU_MODSUB, ALU_HALVE, ALU_CSUB: return pass_t'(1);
      ALU_MODADD, ALU_MODDBL:                      return pass_t'(2);
      default:                                     return pass_t'(0);
    endcase
  endfunction

  function automatic pass_cfg_t pass_config(alu_op_e op, pass_t pass);
    pass_cfg_t cfg;
    cfg = PASS_COPY;
    case (op)
      ALU_SETW: cfg.xsrc = XS_IMM;

      ALU_ADD: begin
        cfg.ysrc = YS_B;
        cfg.flag = FS_CARRY;
      end

      ALU_SUB: begin
        cfg.ysrc = YS_B;
        cfg.yinv = 1'b1;
        cfg.cin  = 1'b1;
        cfg.flag = FS_BORROW;
      end

      ALU_SUBADD: begin
        if (pass == 0) begin
          cfg.ysrc = YS_B;
          cfg.yinv = 1'b1;
          cfg.cin  = 1'b1;
        end else begin
          cfg.xsrc = XS_D;
          cfg.ysrc = YS_C;
        end
      end

      ALU_MODADD, ALU_MODDBL: begin
        if (pass == 0) begin
          cfg.ysrc = (op == ALU_MODADD) ? YS_B : YS_DUP;
        end else if (pass == 1) begin
          cfg.xsrc = XS_D;
          cfg.ysrc = YS_C;
          cfg.yinv = 1'b1;
          cfg.cin  = 1'b1;
        end else begin
          cfg.xsrc = XS_D;
          cfg.ysrc = YS_C;
          cfg.mask = MS_MODRED;
        end
      end

      ALU_MODSUB, ALU_CSUB: begin
        if (pass == 0) begin
          cfg.ysrc = (op == ALU_MODSUB) ? YS_B : YS_C;
          cfg.yinv = 1'b1;
          cfg.cin  = 1'b1;
        end else begin
          cfg.xsrc = XS_D;
          cfg.ysrc = YS_C;
          cfg.mask = MS_BORROW1;
        end
      end

      ALU_HALVE: begin
        if (pass == 0) begin
          cfg.ysrc = YS_C;
          cfg.mask = MS_LOWBIT;
        end else begin
          cfg.xsrc   = XS_D;
          cfg.ysrc   = YS_SHIFT;
          cfg.result = RS_SHIFT;
        end
      end

      ALU_CMPLT: begin
        cfg.ysrc  = YS_B;
        cfg.yinv  = 1'b1;
        cfg.cin   = 1'b1;
        cfg.write = 1'b0;
        cfg.flag  = FS_BORROW;
      end

      ALU_ISZERO: begin
        cfg.write = 1'b0;
        cfg.flag  = FS_ZERO;
      end

      ALU_BIT: begin
        cfg.write = 1'b0;
        cfg.flag  = FS_BIT;
      end

      ALU_EXT: begin
        cfg.write = 1'b0;
        cfg.xval  = VS_EXT;
      end

      ALU_BITLEN: begin
        cfg.write = 1'b0;
        cfg.xval  = VS_BITLEN;
      end

      ALU_N0: cfg.n0 = 1'b1;

      ALU_SEL: begin
        cfg.ysrc   = YS_B;
        cfg.result = RS_SEL;
      end

      ALU_AND, ALU_OR, ALU_XOR: begin
        cfg.ysrc     = YS_B;
        cfg.result   = RS_LOGIC;
        cfg.logic_fn = (op == ALU_AND) ? LF_AND : (op == ALU_OR) ? LF_OR : LF_XOR;
      end

      ALU_XCONST: cfg.xsrc = XS_CONST;

      ALU_BSWAP: begin
        cfg.result   = RS_LOGIC;
        cfg.logic_fn = LF_BSWAP;
      end

      // Signs of the subtraction and the final add follow the chain's
      // borrow, which the read stage applies.
      ALU_DBLSTEP: begin
        cfg.ysrc  = YS_C;
        cfg.yinv  = 1'b1;
        cfg.cin   = 1'b1;
        cfg.chain = CH_STEP;
      end

      ALU_DBLEND: begin
        cfg.ysrc  = YS_C;
        cfg.mask  = MS_NONE;
        cfg.chain = CH_END;
      end

      default: ;
    endcase
    return cfg;
  endfunction

endpackage
