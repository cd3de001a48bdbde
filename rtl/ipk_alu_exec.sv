// =============================================================================
// ipk_alu_exec.sv : add, resolve and write stages of the ALU lane
// =============================================================================

module ipk_alu_exec
  import ipk_pkg::*;
  import ipk_alu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                          i_beat_valid,
    input  word_t      [ALU_RD_PORTS-1:0] i_beat_data,
    input  beat_tag_t                     i_beat_tag,
    input  beat_prep_t                    i_beat_prep,
    output logic                          o_beat_pop,
    output logic                          o_retire,

    output logic    [ALU_WR_PORTS-1:0] o_mem_wr_valid,
    output opaddr_t [ALU_WR_PORTS-1:0] o_mem_wr_addr,
    output word_t   [ALU_WR_PORTS-1:0] o_mem_wr_data,
    input  logic    [ALU_WR_PORTS-1:0] i_mem_wr_grant,

    output logic    [ALU_WR_PORTS-1:0] o_wr_valid,
    output opaddr_t [ALU_WR_PORTS-1:0] o_wr_addr,
    output logic                       o_flag,
    output logic    [  ALU_XVAL_W-1:0] o_xval,
    output logic    [  NUM_CHAINS-1:0] o_chain_borrow
);

  localparam int unsigned SUM_W = WORD_W + 1;
  localparam int unsigned SHIFT_W = 6;

  typedef logic [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Stage handshakes
  // ---------------------------------------------------------------------------
  logic a_valid_r;
  logic a_accept;
  logic w_valid_r;
  logic w_busy;
  logic w_accept;
  logic a_to_w;

  logic n0_busy;
  logic n0_done;
  logic n0_start;
  logic n0_take;
  logic [N0_BITS-1:0] n0_result;

  logic queue_to_a;
  logic load_a;

  localparam int unsigned FWD_COUNT_W = $clog2(FWD_BEATS + 1);

  logic                                      fwd_ok;
  logic                                      fwd_push;
  logic                                      fwd_pop;
  logic  [FWD_COUNT_W-1:0]                   fwd_count_r;
  logic  [FWD_COUNT_W-1:0]                   fwd_index;
  word_t [  FWD_BEATS-1:0][ALU_WR_PORTS-1:0] fwd_data_r;

  assign a_accept   = !a_valid_r || w_accept;
  assign a_to_w     = a_valid_r && w_accept;

  assign n0_start   = i_beat_valid && i_beat_tag.cfg.n0 && !n0_busy;
  assign n0_take    = n0_done && a_accept;
  assign queue_to_a = i_beat_valid && !i_beat_tag.cfg.n0 && !n0_busy && a_accept && fwd_ok;
  assign load_a     = queue_to_a || n0_take;
  assign o_beat_pop = n0_start || queue_to_a;

  // ---------------------------------------------------------------------------
  // n0' engine
  // ---------------------------------------------------------------------------
  beat_tag_t n0_tag_r;

  ipk_alu_n0 u_n0 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (n0_start),
      .i_value ({i_beat_data[1], i_beat_data[0]}),
      .i_take  (n0_take),
      .o_busy  (n0_busy),
      .o_done  (n0_done),
      .o_result(n0_result)
  );

  always_ff @(posedge i_clk) begin
    if (n0_start) begin
      n0_tag_r <= i_beat_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Add stage
  // ---------------------------------------------------------------------------
  word_t     [ALU_RD_PORTS-1:0] in_data;
  beat_tag_t                    in_tag;
  word_t                        x0;
  word_t                        x1;
  word_t                        y0;
  word_t                        y1;
  logic      [             6:0] target_word;
  logic      [             7:0] target_next;
  logic                         bit_found;
  logic                         nonzero0;
  logic                         nonzero1;
  bitlen_t                      bitlen0;
  bitlen_t                      bitlen1;

  function automatic logic [SHIFT_W:0] leading_zeros(word_t value);
    logic [SHIFT_W:0] count;
    count = (SHIFT_W + 1)'(WORD_W);
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (value[bit_index]) begin
        count = (SHIFT_W + 1)'(WORD_W - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // A forwarded pass takes X from the results of the pass before it. The
  // shifting pass also needs the low word of the following beat. Operands
  // are prepared under the registered controls of the head beat, so that
  // only multiplexers stand between the queue registers and the adders.
  always_comb begin
    in_data = i_beat_data;
    if (i_beat_prep.fwd_in) begin
      in_data[0] = fwd_data_r[0][0];
      in_data[1] = fwd_data_r[0][1];
      if (i_beat_prep.shift) begin
        in_data[2] = fwd_data_r[1][0];
      end
    end
  end

  assign in_tag = i_beat_tag;

  // Bit shifted out of the previous beat of a chain step, zero after a
  // last beat
  logic shl_carry_r;
  logic top_bit;

  assign top_bit = i_beat_prep.lane1 ? in_data[1][WORD_W-1] : in_data[0][WORD_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shl_carry_r <= 1'b0;
    end else if (queue_to_a) begin
      shl_carry_r <= i_beat_prep.shl && !i_beat_prep.last && top_bit;
    end
  end

  // Operand preparation
  // Word 1 of a beat past the end of the register reads as zero, which the
  // bit, window and length probes rely on.
  always_comb begin
    x0 = in_data[0];
    x1 = i_beat_prep.lane1 ? in_data[1] : '0;
    if (i_beat_prep.shift) begin
      x0 = {i_beat_prep.lane1 & in_data[1][0], in_data[0][WORD_W-1:1]};
      x1 = i_beat_prep.lane1 ? {~i_beat_prep.last & in_data[2][0], in_data[1][WORD_W-1:1]} : '0;
    end
    if (i_beat_prep.shl) begin
      x0 = {in_data[0][WORD_W-2:0], shl_carry_r};
      x1 = i_beat_prep.lane1 ? {in_data[1][WORD_W-2:0], in_data[0][WORD_W-1]} : '0;
    end

    y0 = '0;
    y1 = '0;
    if (i_beat_prep.y_mem) begin
      y0 = in_data[2];
      y1 = in_data[3];
    end
    // Doubling never shifts, so the duplicate skips the shift multiplexers.
    if (i_beat_prep.y_dup) begin
      y0 = in_data[0];
      y1 = i_beat_prep.lane1 ? in_data[1] : '0;
    end
    if (i_beat_prep.yinv) begin
      y0 = ~y0;
      y1 = ~y1;
    end
  end

  // Bit, window and length probes
  always_comb begin
    target_word = in_tag.imm[12:SHIFT_W];
    target_next = {1'b0, target_word} + 8'd1;
    bit_found   = 1'b0;
    if (in_tag.word == target_word) begin
      bit_found = x0[in_tag.imm[SHIFT_W-1:0]];
    end
    if (in_tag.word + 1'b1 == target_word) begin
      bit_found = x1[in_tag.imm[SHIFT_W-1:0]];
    end
    nonzero0 = |x0;
    nonzero1 = |x1;
    bitlen0  = bitlen_t'({in_tag.word + 1'b1, 6'b0}) - bitlen_t'(leading_zeros(x0));
    bitlen1  = bitlen_t'({in_tag.word + 7'd2, 6'b0}) - bitlen_t'(leading_zeros(x1));
  end

  // The word index is used by the add stage only.
  // verilator lint_off UNUSEDSIGNAL
  beat_tag_t a_tag_r;
  // verilator lint_on UNUSEDSIGNAL
  word_t     a_x0_r;
  word_t     a_x1_r;
  word_t     a_y0_r;
  word_t     a_y1_r;
  sum_t      a_sum00_r;
  sum_t      a_sum01_r;
  sum_t      a_sum10_r;
  sum_t      a_sum11_r;
  logic      a_bit_r;
  logic      a_nonzero0_r;
  logic      a_nonzero1_r;
  bitlen_t   a_bitlen0_r;
  bitlen_t   a_bitlen1_r;
  logic      a_low0_r;
  logic      a_low1_r;
  logic      a_high0_r;
  logic      a_high1_r;
  logic      a_top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (a_accept) begin
      a_valid_r <= load_a;
    end
  end

  // The n0' result bypasses the adders, which would only add zero to it,
  // to keep the engine's select off the carry path.
  always_ff @(posedge i_clk) begin
    if (load_a) begin
      a_tag_r   <= n0_done ? n0_tag_r : in_tag;
      a_y0_r    <= y0;
      a_y1_r    <= y1;
      a_sum01_r <= {1'b0, x0} + {1'b0, y0} + sum_t'(1);
      a_sum11_r <= {1'b0, x1} + {1'b0, y1} + sum_t'(1);
      if (n0_done) begin
        a_x0_r    <= n0_result[WORD_W-1:0];
        a_x1_r    <= n0_result[N0_BITS-1:WORD_W];
        a_sum00_r <= {1'b0, n0_result[WORD_W-1:0]};
        a_sum10_r <= {1'b0, n0_result[N0_BITS-1:WORD_W]};
      end else begin
        a_x0_r    <= x0;
        a_x1_r    <= x1;
        a_sum00_r <= {1'b0, x0} + {1'b0, y0};
        a_sum10_r <= {1'b0, x1} + {1'b0, y1};
      end
      a_bit_r      <= bit_found;
      a_nonzero0_r <= nonzero0;
      a_nonzero1_r <= nonzero1;
      a_bitlen0_r  <= bitlen0;
      a_bitlen1_r  <= bitlen1;
      a_low0_r     <= in_tag.word == target_word;
      a_low1_r     <= in_tag.word + 1'b1 == target_word;
      a_high0_r    <= {1'b0, in_tag.word} == target_next;
      a_high1_r    <= {1'b0, in_tag.word} + 8'd1 == target_next;
      a_top_r      <= top_bit;
    end
  end

  // ---------------------------------------------------------------------------
  // Resolve stage
  // ---------------------------------------------------------------------------
  logic    carry_r;
  logic    lowbit_r;
  logic    pass0_carry_r;
  logic    pass1_carry_r;
  logic    flag_r;
  logic    nonzero_acc_r;
  logic    bit_acc_r;
  bitlen_t bitlen_acc_r;
  word_t   window_low_r;
  word_t   window_high_r;

  logic    beat_cin;
  sum_t    res_sum0;
  sum_t    res_sum1;
  logic    beat_cout;
  logic    add_y;
  logic    carry_out;
  word_t   res0;
  word_t   res1;
  logic    nonzero_any;
  logic    bit_any;
  bitlen_t bitlen_nxt;
  word_t   window_low_nxt;
  word_t   window_high_nxt;

  always_comb begin
    beat_cin  = a_tag_r.first ? a_tag_r.cfg.cin : carry_r;
    res_sum0  = beat_cin ? a_sum01_r : a_sum00_r;
    res_sum1  = res_sum0[WORD_W] ? a_sum11_r : a_sum10_r;
    beat_cout = a_tag_r.lane1 ? res_sum1[WORD_W] : res_sum0[WORD_W];

    case (a_tag_r.cfg.mask)
      MS_LOWBIT:  add_y = a_tag_r.first ? a_x0_r[0] : lowbit_r;
      MS_BORROW1: add_y = ~pass0_carry_r;
      MS_MODRED:  add_y = ~pass0_carry_r & ~pass1_carry_r;
      MS_NONE:    add_y = 1'b0;
      default:    add_y = 1'b1;
    endcase

    carry_out = 1'b0;
    case (a_tag_r.cfg.result)
      RS_SEL: begin
        res0 = flag_r ? a_x0_r : a_y0_r;
        res1 = flag_r ? a_x1_r : a_y1_r;
      end
      RS_LOGIC: begin
        case (a_tag_r.cfg.logic_fn)
          LF_AND: begin
            res0 = a_x0_r & a_y0_r;
            res1 = a_x1_r & a_y1_r;
          end
          LF_OR: begin
            res0 = a_x0_r | a_y0_r;
            res1 = a_x1_r | a_y1_r;
          end
          LF_XOR: begin
            res0 = a_x0_r ^ a_y0_r;
            res1 = a_x1_r ^ a_y1_r;
          end
          default: begin
            res0 = byte_swap(a_x0_r);
            res1 = byte_swap(a_x1_r);
          end
        endcase
      end
      RS_SHIFT: begin
        res0 = a_x0_r;
        res1 = a_x1_r;
        if (a_tag_r.last && a_tag_r.lane1) begin
          res1[WORD_W-1] = pass0_carry_r;
        end else if (a_tag_r.last) begin
          res0[WORD_W-1] = pass0_carry_r;
        end
      end
      default: begin
        res0      = add_y ? res_sum0[WORD_W-1:0] : a_x0_r;
        res1      = add_y ? res_sum1[WORD_W-1:0] : a_x1_r;
        carry_out = add_y & beat_cout;
      end
    endcase

    nonzero_any = (!a_tag_r.first && nonzero_acc_r) || a_nonzero0_r || a_nonzero1_r;
    bit_any     = (!a_tag_r.first && bit_acc_r) || a_bit_r;

    bitlen_nxt  = a_tag_r.first ? '0 : bitlen_acc_r;
    if (a_nonzero1_r) begin
      bitlen_nxt = a_bitlen1_r;
    end else if (a_nonzero0_r) begin
      bitlen_nxt = a_bitlen0_r;
    end

    window_low_nxt  = a_tag_r.first ? '0 : window_low_r;
    window_high_nxt = a_tag_r.first ? '0 : window_high_r;
    if (a_low0_r) window_low_nxt = a_x0_r;
    if (a_low1_r) window_low_nxt = a_x1_r;
    if (a_high0_r) window_high_nxt = a_x0_r;
    if (a_high1_r) window_high_nxt = a_x1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r       <= 1'b0;
      lowbit_r      <= 1'b0;
      pass0_carry_r <= 1'b0;
      pass1_carry_r <= 1'b0;
      flag_r        <= 1'b0;
      nonzero_acc_r <= 1'b0;
      bit_acc_r     <= 1'b0;
      bitlen_acc_r  <= '0;
      window_low_r  <= '0;
      window_high_r <= '0;
    end else if (a_to_w) begin
      carry_r       <= carry_out;
      nonzero_acc_r <= nonzero_any;
      bit_acc_r     <= bit_any;
      bitlen_acc_r  <= bitlen_nxt;
      window_low_r  <= window_low_nxt;
      window_high_r <= window_high_nxt;
      if (a_tag_r.first) begin
        lowbit_r <= a_x0_r[0];
      end
      if (a_tag_r.pass == pass_t'(0)) begin
        pass0_carry_r <= carry_out;
      end
      if (a_tag_r.pass == pass_t'(1)) begin
        pass1_carry_r <= carry_out;
      end
      if (a_tag_r.last) begin
        case (a_tag_r.cfg.flag)
          FS_CARRY:  flag_r <= carry_out;
          FS_BORROW: flag_r <= ~carry_out;
          FS_ZERO:   flag_r <= ~nonzero_any;
          FS_BIT:    flag_r <= bit_any;
          default:   ;
        endcase
      end
    end
  end

  // Chain borrow: the value of a chain step lies in [-C, C) and is held
  // modulo 2^(64 words). With b the borrow before the step, 2^(64 words)
  // times (top + carry - 1 - b) is the part lost to the register, so the
  // new value is negative when top + carry is 0 after a subtraction of C
  // and below 2 after an addition of C.
  logic [NUM_CHAINS-1:0] chain_borrow_r;
  logic                  chain_index;

  assign chain_index = a_tag_r.imm[CHAIN_SEL_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_borrow_r <= '0;
    end else if (a_to_w && a_tag_r.last) begin
      case (a_tag_r.cfg.chain)
        CH_STEP: begin
          chain_borrow_r[chain_index] <= a_tag_r.cfg.yinv ? !(a_top_r || carry_out) :
              !(a_top_r && carry_out);
        end
        CH_END:  chain_borrow_r[chain_index] <= 1'b0;
        default: ;
      endcase
    end
  end

  assign o_chain_borrow = chain_borrow_r;

  // ---------------------------------------------------------------------------
  // Forwarded results
  // ---------------------------------------------------------------------------
  // A pass holds at most five beats, and each beat of the next pass takes its
  // entry before it adds its own, so five entries never overflow.
  always_comb begin
    logic [FWD_COUNT_W-1:0] needed;
    needed = '0;
    if (i_beat_prep.fwd_in) begin
      needed = (i_beat_prep.shift && !i_beat_prep.last) ? FWD_COUNT_W'(2) : FWD_COUNT_W'(1);
    end
    fwd_ok    = fwd_count_r >= needed;
    fwd_push  = a_to_w && a_tag_r.fwd_out;
    fwd_pop   = queue_to_a && i_beat_prep.fwd_in;
    fwd_index = fwd_count_r - FWD_COUNT_W'(fwd_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_count_r <= '0;
    end else begin
      fwd_count_r <= fwd_count_r + FWD_COUNT_W'(fwd_push) - FWD_COUNT_W'(fwd_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_pop) begin
      for (int entry = 0; entry < FWD_BEATS - 1; entry++) begin
        fwd_data_r[entry] <= fwd_data_r[entry+1];
      end
    end
    if (fwd_push) begin
      for (int entry = 0; entry < FWD_BEATS; entry++) begin
        if (fwd_index == FWD_COUNT_W'(entry)) begin
          fwd_data_r[entry] <= {res1, res0};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  logic    [ALU_WR_PORTS-1:0] w_pend_r;
  word_t   [ALU_WR_PORTS-1:0] w_data_r;
  opaddr_t [ALU_WR_PORTS-1:0] w_addr_r;
  logic                       w_last_r;
  xval_e                      w_xval_r;
  logic    [     SHIFT_W-1:0] w_offset_r;
  logic    [             2:0] w_width_r;
  logic    [  ALU_XVAL_W-1:0] xval_r;

  assign w_busy   = |(w_pend_r & ~i_mem_wr_grant);
  assign w_accept = !w_valid_r || !w_busy;
  assign o_retire = w_valid_r && !w_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_pend_r  <= '0;
    end else if (w_accept) begin
      w_valid_r <= a_valid_r;
      w_pend_r  <= {a_valid_r & a_tag_r.cfg.write & a_tag_r.lane1, a_valid_r & a_tag_r.cfg.write};
    end else begin
      w_pend_r <= w_pend_r & ~i_mem_wr_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_to_w) begin
      w_data_r   <= {res1, res0};
      w_addr_r   <= {a_tag_r.waddr1, a_tag_r.waddr0};
      w_last_r   <= a_tag_r.last;
      w_xval_r   <= a_tag_r.cfg.xval;
      w_offset_r <= a_tag_r.imm[SHIFT_W-1:0];
      w_width_r  <= a_tag_r.width;
    end
  end

  assign o_mem_wr_valid = w_pend_r;
  assign o_mem_wr_addr  = w_addr_r;
  assign o_mem_wr_data  = w_data_r;
  assign o_wr_valid     = w_pend_r & i_mem_wr_grant;
  assign o_wr_addr      = w_addr_r;

  // Extracted window or bit length
  logic [2*WORD_W-1:0] window_pair;
  logic [         8:0] window;
  logic [         8:0] window_mask;

  always_comb begin
    window_pair = {window_high_r, window_low_r};
    for (int bit_index = 0; bit_index < 9; bit_index++) begin
      window[bit_index] = window_pair[7'(w_offset_r)+7'(bit_index)];
    end
    window_mask = 9'((10'd2 << w_width_r) - 10'd1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xval_r <= '0;
    end else if (o_retire && w_last_r) begin
      case (w_xval_r)
        VS_EXT:    xval_r <= ALU_XVAL_W'(window & window_mask);
        VS_BITLEN: xval_r <= ALU_XVAL_W'(bitlen_acc_r);
        default:   ;
      endcase
    end
  end

  assign o_flag = flag_r;
  assign o_xval = xval_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  pop_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_pop |-> i_beat_valid);

  writes_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |w_pend_r |-> w_valid_r);

  forward_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_count_r <= FWD_COUNT_W'(FWD_BEATS) &&
      !(fwd_push && !fwd_pop && fwd_count_r == FWD_COUNT_W'(FWD_BEATS)));

  forward_empty_between_operations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_to_w && a_tag_r.last && !a_tag_r.fwd_out && !fwd_pop |=> fwd_count_r == '0);

  n0_not_overtaken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) n0_busy |-> !queue_to_a);
`endif

endmodule
