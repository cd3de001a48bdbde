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

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [PASS_W-1:0] pass_t;
  typedef logic [BITLEN_W-1:0] bitlen_t;

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    XS_A   = 2'd0,
    XS_D   = 2'd1,
    XS_IMM = 2'd2
  } xsrc_e;

  typedef enum logic [2:0] {
    YS_NONE  = 3'd0,
    YS_B     = 3'd1,
    YS_C     = 3'd2,
    YS_DUP   = 3'd3,
    YS_SHIFT = 3'd4
  } ysrc_e;

  // Whether the Y term is added or the pass copies X
  typedef enum logic [1:0] {
    MS_ONE     = 2'd0,
    MS_LOWBIT  = 2'd1,
    MS_BORROW1 = 2'd2,
    MS_MODRED  = 2'd3
  } mask_e;

  typedef enum logic [1:0] {
    RS_SUM   = 2'd0,
    RS_SEL   = 2'd1,
    RS_SHIFT = 2'd2
  } result_e;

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
    logic    write;
    flag_e   flag;
    xval_e   xval;
    logic    n0;
  } pass_cfg_t;

  localparam pass_cfg_t PASS_COPY = '{
      xsrc: XS_A,
      ysrc: YS_NONE,
      yinv: 1'b0,
      cin: 1'b0,
      mask: MS_ONE,
      result: RS_SUM,
      write: 1'b1,
      flag: FS_NONE,
      xval: VS_NONE,
      n0: 1'b0
  };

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

      default: ;
    endcase
    return cfg;
  endfunction

endpackage
