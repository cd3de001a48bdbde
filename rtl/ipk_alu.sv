// =============================================================================
// ipk_alu.sv : constant-time modular ALU lane, two words per cycle
// =============================================================================

module ipk_alu
  import ipk_pkg::*;
  import ipk_alu_pkg::*;
  import ipk_sha_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                          i_issue_valid,
    output logic                          o_issue_ready,
    input  alu_issue_t                    i_issue,
    output logic                          o_idle,
    output logic                          o_flag,
    output logic       [  ALU_XVAL_W-1:0] o_xval,
    output logic       [ALU_WR_PORTS-1:0] o_wr_valid,
    output opaddr_t    [ALU_WR_PORTS-1:0] o_wr_addr,

    output logic    [ALU_RD_PORTS-1:0] o_mem_rd_valid,
    output opaddr_t [ALU_RD_PORTS-1:0] o_mem_rd_addr,
    input  logic    [ALU_RD_PORTS-1:0] i_mem_rd_grant,
    input  word_t   [ALU_RD_PORTS-1:0] i_mem_rd_data,
    output logic    [ALU_WR_PORTS-1:0] o_mem_wr_valid,
    output opaddr_t [ALU_WR_PORTS-1:0] o_mem_wr_addr,
    output word_t   [ALU_WR_PORTS-1:0] o_mem_wr_data,
    input  logic    [ALU_WR_PORTS-1:0] i_mem_wr_grant
);

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned COUNT_W = 4;

  // Read slots of one beat
  localparam int unsigned SLOT_X0 = 0;
  localparam int unsigned SLOT_X1 = 1;
  localparam int unsigned SLOT_Y0 = 2;
  localparam int unsigned SLOT_Y1 = 3;
  localparam logic [ALU_RD_PORTS-1:0] X_SLOTS = ALU_RD_PORTS'((1 << SLOT_X0) | (1 << SLOT_X1));

  typedef logic [COUNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Issue buffer
  // ---------------------------------------------------------------------------
  logic       pend_valid_r;
  alu_issue_t pend_r;
  logic       issue_fire;
  logic       take_op;
  logic       next_valid;
  alu_issue_t next_op;

  assign o_issue_ready = i_rst_n && !pend_valid_r;
  assign issue_fire    = i_issue_valid && o_issue_ready;
  assign next_valid    = pend_valid_r || issue_fire;
  assign next_op       = pend_valid_r ? pend_r : i_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else begin
      if (take_op && pend_valid_r) begin
        pend_valid_r <= 1'b0;
      end else if (issue_fire && !take_op) begin
        pend_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_fire && !take_op) begin
      pend_r <= i_issue;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  logic                          op_valid_r;
  // The word count is decoded when the operation is loaded.
  // verilator lint_off UNUSEDSIGNAL
  alu_issue_t                    op_r;
  // verilator lint_on UNUSEDSIGNAL
  pass_t                         pass_r;
  pass_t                         last_pass_r;
  beat_t                         beat_r;
  beat_t                         last_beat_r;
  logic                          odd_r;
  opaddr_t    [ALU_RD_PORTS-1:0] rd_addr_r;
  opaddr_t    [ALU_WR_PORTS-1:0] wr_addr_r;
  logic       [ALU_RD_PORTS-1:0] done_r;
  count_t                        queued_r;
  logic                          after_n0_r;
  count_t                        inflight_r;

  pass_cfg_t                     cfg;
  logic                          last_beat;
  logic                          lane1;
  logic       [ALU_RD_PORTS-1:0] need;
  beat_t                         lag;
  logic       [             2:0] next_beats_low;
  logic                          late_start_r;
  logic                          fwd_mode_r;
  logic                          fwd_in;
  logic                          gap_r;
  logic       [             1:0] late_lag_r;
  logic                          hazard_ok;
  logic                          gate;
  logic       [ALU_RD_PORTS-1:0] req;
  logic                          complete;
  logic                          op_end;
  beat_tag_t                     tag;
  logic                          pop;
  logic                          retire;
  logic       [  NUM_CHAINS-1:0] chain_borrow;
  logic                          borrow_in;
  logic                          seg_op_r;
  logic                          hash_op_r;
  logic                          hash_cmd_r;
  logic                          sha_idle;
  logic                          engine_end;

  function automatic logic y_from_memory(ysrc_e ysrc);
    return ysrc == YS_B || ysrc == YS_C;
  endfunction

  always_comb begin
    cfg = pass_config(op_r.op, pass_r);

    // A chain step adds C after a borrow and subtracts it otherwise, and the
    // chain end adds C only after a borrow.
    borrow_in = !op_r.imm[CHAIN_FIRST_BIT] && chain_borrow[op_r.imm[CHAIN_SEL_BIT]];
    if (cfg.chain == CH_STEP && borrow_in) begin
      cfg.yinv = 1'b0;
      cfg.cin  = 1'b0;
    end
    if (cfg.chain == CH_END && borrow_in) begin
      cfg.mask = MS_ONE;
    end

    next_beats_low = 3'((next_op.words + 1'b1) >> 1);
    last_beat = beat_r == last_beat_r;
    lane1 = !(last_beat && odd_r);

    // Up to five beats a pass, D goes to the next pass through the execution
    // stages rather than through the memory.
    fwd_in = fwd_mode_r && cfg.xsrc == XS_D;

    need[SLOT_X0] = !(cfg.xsrc inside {XS_IMM, XS_CONST}) && !fwd_in;
    need[SLOT_X1] = !(cfg.xsrc inside {XS_IMM, XS_CONST}) && !fwd_in && lane1;
    need[SLOT_Y0] = y_from_memory(cfg.ysrc) || (cfg.ysrc == YS_SHIFT && !last_beat && !fwd_in);
    need[SLOT_Y1] = y_from_memory(cfg.ysrc) && lane1;

    // A pass that reads D from memory (six beats or more) reads a word pair
    // only after the previous pass has retired the same pair. The write of
    // the next pair, which the shifting pass also reads, has then been
    // requested and wins the bank. When nb is 4 or 5 modulo 8 the first beat
    // waits one or two cycles more, because its reads of D would otherwise
    // always meet the previous pass's writes of D in the same banks.
    lag = (beat_r == '0 && late_start_r) ? beat_t'(late_lag_r) : last_beat_r;
    hazard_ok = cfg.xsrc != XS_D || fwd_mode_r || beat_t'(inflight_r) <= lag;

    gate          = op_valid_r && queued_r < count_t'(QUEUE_DEPTH) && hazard_ok &&
                    !gap_r && !(after_n0_r && inflight_r != '0) && !seg_op_r && !hash_op_r;
    req = need & ~done_r & {ALU_RD_PORTS{gate}};
    complete = gate && (req & ~i_mem_rd_grant) == '0;

    // HSEG takes one cycle, and HASH holds the read stage until the core is
    // idle again, so the digest is written before the next operation starts.
    engine_end = seg_op_r || (hash_op_r && !hash_cmd_r && sha_idle);
    op_end = (complete && last_beat && pass_r == last_pass_r) || engine_end;
    take_op = !op_valid_r || op_end;
  end


  // Window addresses of one pass
  function automatic opaddr_t [ALU_RD_PORTS-1:0] read_base(
      opaddr_t a_base, opaddr_t b_base, opaddr_t c_base, opaddr_t d_base, xsrc_e xsrc, ysrc_e ysrc);
    opaddr_t [ALU_RD_PORTS-1:0] addr;
    opaddr_t x_base;
    opaddr_t y_base;
    x_base = (xsrc == XS_D) ? d_base : a_base;
    case (ysrc)
      YS_B:     y_base = b_base;
      YS_C:     y_base = c_base;
      YS_SHIFT: y_base = x_base + opaddr_t'(2);
      default:  y_base = x_base;
    endcase
    addr[SLOT_X0] = x_base;
    addr[SLOT_X1] = x_base + 1'b1;
    addr[SLOT_Y0] = y_base;
    addr[SLOT_Y1] = y_base + 1'b1;
    return addr;
  endfunction

  // Only a few fields of these two are needed here.
  // verilator lint_off UNUSEDSIGNAL
  pass_cfg_t first_cfg;
  pass_cfg_t next_cfg;
  // verilator lint_on UNUSEDSIGNAL

  assign first_cfg = pass_config(next_op.op, '0);
  assign next_cfg  = pass_config(op_r.op, pass_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      seg_op_r   <= 1'b0;
      hash_op_r  <= 1'b0;
      done_r     <= '0;
    end else begin
      if (take_op) begin
        op_valid_r <= next_valid;
        seg_op_r   <= next_valid && next_op.op == ALU_HSEG;
        hash_op_r  <= next_valid && next_op.op == ALU_HASH;
      end
      if (complete) begin
        done_r <= '0;
      end else begin
        done_r <= done_r | (req & i_mem_rd_grant);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_op && next_valid) begin
      op_r        <= next_op;
      pass_r      <= '0;
      beat_r      <= '0;
      last_pass_r <= last_pass(next_op.op);
      if (next_op.op == ALU_N0) begin
        last_beat_r  <= '0;
        odd_r        <= 1'b0;
        late_start_r <= 1'b0;
      end else begin
        last_beat_r  <= beat_t'((next_op.words - 1'b1) >> 1);
        odd_r        <= next_op.words[0];
        late_start_r <= next_beats_low[2:1] == 2'b10;
      end
      late_lag_r <= 2'd2 + 2'(next_beats_low[0]);
      fwd_mode_r <= next_op.op != ALU_N0 && next_op.words <= wcount_t'(2 * FWD_BEATS);
      rd_addr_r <= read_base(
          next_op.a_base,
          next_op.b_base,
          next_op.c_base,
          next_op.d_base,
          first_cfg.xsrc,
          first_cfg.ysrc
      );
      wr_addr_r <= {next_op.d_base + 1'b1, next_op.d_base};
    end else if (complete && last_beat) begin
      pass_r <= pass_r + 1'b1;
      beat_r <= '0;
      rd_addr_r <= read_base(
          op_r.a_base, op_r.b_base, op_r.c_base, op_r.d_base, next_cfg.xsrc, next_cfg.ysrc
      );
      wr_addr_r <= {op_r.d_base + 1'b1, op_r.d_base};
    end else if (complete) begin
      beat_r <= beat_r + 1'b1;
      for (int slot = 0; slot < ALU_RD_PORTS; slot++) begin
        rd_addr_r[slot] <= rd_addr_r[slot] + opaddr_t'(2);
      end
      for (int slot = 0; slot < ALU_WR_PORTS; slot++) begin
        wr_addr_r[slot] <= wr_addr_r[slot] + opaddr_t'(2);
      end
    end
  end

  always_comb begin
    tag         = '0;
    tag.cfg     = cfg;
    tag.pass    = pass_r;
    tag.first   = beat_r == '0;
    tag.last    = last_beat;
    tag.lane1   = lane1;
    tag.fwd_in  = fwd_in;
    tag.fwd_out = fwd_mode_r && pass_r != last_pass_r;
    tag.word    = {beat_r, 1'b0};
    tag.waddr0  = wr_addr_r[0];
    tag.waddr1  = wr_addr_r[1];
    tag.imm     = op_r.imm;
    tag.width   = op_r.width;
  end

  // ---------------------------------------------------------------------------
  // Beat assembly
  // ---------------------------------------------------------------------------
  // A beat's reads may be granted over several cycles. Each slot keeps its
  // word until the beat is complete, and the next beat's data arrives later.
  logic      [ALU_RD_PORTS-1:0] grant_d1_r;
  logic      [ALU_RD_PORTS-1:0] grant_d2_r;
  logic                         complete_d1_r;
  logic                         complete_d2_r;
  beat_tag_t                    tag_d1_r;
  beat_tag_t                    tag_d2_r;
  word_t     [ALU_RD_PORTS-1:0] hold_r;
  word_t     [ALU_RD_PORTS-1:0] slot_data;
  logic                         imm_beat_d1;
  logic                         imm_beat_d2_r;
  word_t     [ALU_WR_PORTS-1:0] imm_words_r;

  // SETW and XCONST read nothing, so their X words enter as read data.
  assign imm_beat_d1 = complete_d1_r && tag_d1_r.cfg.xsrc inside {XS_IMM, XS_CONST};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_d1_r    <= '0;
      grant_d2_r    <= '0;
      complete_d1_r <= 1'b0;
      complete_d2_r <= 1'b0;
      imm_beat_d2_r <= 1'b0;
    end else begin
      grant_d1_r    <= req & i_mem_rd_grant;
      grant_d2_r    <= grant_d1_r;
      complete_d1_r <= complete;
      complete_d2_r <= complete_d1_r;
      imm_beat_d2_r <= imm_beat_d1;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_d1_r <= tag;
    tag_d2_r <= tag_d1_r;
    hold_r   <= slot_data;
    if (imm_beat_d1) begin
      imm_words_r <= source_words(tag_d1_r);
    end
  end

  always_comb begin
    for (int slot = 0; slot < ALU_RD_PORTS; slot++) begin
      slot_data[slot] = grant_d2_r[slot] ? i_mem_rd_data[slot] : hold_r[slot];
    end
    if (imm_beat_d2_r) begin
      slot_data[SLOT_X0] = imm_words_r[0];
      slot_data[SLOT_X1] = imm_words_r[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Beat queue
  // ---------------------------------------------------------------------------
  // Credits taken at completion keep the queue from overflowing while the
  // write stage waits for a bank.
  word_t     [QUEUE_DEPTH-1:0][ALU_RD_PORTS-1:0] queue_data_r;
  beat_tag_t [QUEUE_DEPTH-1:0]                   queue_tag_r;
  count_t                                        queue_count_r;
  count_t                                        queue_count_nxt;
  logic                                          queued_nxt;
  logic                                          head_queued_r;
  logic                                          push;
  count_t                                        push_index;

  always_comb begin
    push            = complete_d2_r && !(!head_queued_r && pop);
    push_index      = queue_count_r - count_t'(pop);
    queue_count_nxt = queue_count_r + count_t'(push) - count_t'(pop && head_queued_r);
    queued_nxt      = queue_count_nxt != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++) begin
        queue_data_r[entry] <= queue_data_r[entry+1];
        queue_tag_r[entry]  <= queue_tag_r[entry+1];
      end
    end
    if (push) begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (push_index == count_t'(entry)) begin
          queue_data_r[entry] <= slot_data;
          queue_tag_r[entry]  <= tag_d2_r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head of the queue
  // ---------------------------------------------------------------------------
  // The add stage takes the oldest queued beat, or else the beat completing
  // now. Its word selects and operand controls are registered from the next
  // queue count, because the adders leave no time to decode them behind
  // the count itself.
  logic       [ALU_RD_PORTS-1:0] take_queue_r;
  logic       [ALU_RD_PORTS-1:0] take_read_r;
  logic       [ALU_RD_PORTS-1:0] take_hold_r;
  logic       [ALU_WR_PORTS-1:0] take_imm_r;
  logic       [ALU_RD_PORTS-1:0] imm_slots;
  beat_prep_t                    head_prep_r;
  beat_tag_t                     head_tag_nxt;
  logic                          head_valid;
  word_t      [ALU_RD_PORTS-1:0] head_data;
  beat_tag_t                     head_tag;

  assign imm_slots = X_SLOTS & {ALU_RD_PORTS{imm_beat_d1}};

  always_comb begin
    head_tag_nxt = queue_tag_r[0];
    if (push && push_index == '0) begin
      head_tag_nxt = tag_d2_r;
    end else if (pop) begin
      head_tag_nxt = queue_tag_r[1];
    end
    if (!queued_nxt) begin
      head_tag_nxt = tag_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_queued_r <= 1'b0;
      take_queue_r  <= '0;
      take_read_r   <= '0;
      take_hold_r   <= '1;
      take_imm_r    <= '0;
      head_prep_r   <= '0;
    end else begin
      head_queued_r <= queued_nxt;
      take_queue_r  <= {ALU_RD_PORTS{queued_nxt}};
      take_read_r   <= {ALU_RD_PORTS{!queued_nxt}} & grant_d1_r;
      take_hold_r   <= {ALU_RD_PORTS{!queued_nxt}} & ~grant_d1_r & ~imm_slots;
      take_imm_r    <= {ALU_WR_PORTS{!queued_nxt && imm_beat_d1}};
      head_prep_r   <= beat_prep(head_tag_nxt);
    end
  end

  always_comb begin
    head_valid = head_queued_r || complete_d2_r;
    head_tag   = head_queued_r ? queue_tag_r[0] : tag_d2_r;
    for (int slot = 0; slot < ALU_RD_PORTS; slot++) begin
      head_data[slot] = ({WORD_W{take_queue_r[slot]}} & queue_data_r[0][slot]) |
                        ({WORD_W{take_read_r[slot]}} & i_mem_rd_data[slot]) |
                        ({WORD_W{take_hold_r[slot]}} & hold_r[slot]);
    end
    head_data[SLOT_X0] = head_data[SLOT_X0] | ({WORD_W{take_imm_r[0]}} & imm_words_r[0]);
    head_data[SLOT_X1] = head_data[SLOT_X1] | ({WORD_W{take_imm_r[1]}} & imm_words_r[1]);
  end

  // A forwarded pass of one beat, or a forwarded shifting pass of two, waits
  // one cycle so that its first beat finds the words it takes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= 1'b0;
    end else begin
      gap_r <= complete && last_beat && pass_r != last_pass_r && fwd_mode_r &&
               (last_beat_r == '0 || (next_cfg.result == RS_SHIFT && last_beat_r == beat_t'(1)));
    end
  end

  // The operation after N0 waits until N0's words are written, so the lane
  // schedule needs no term for beats read ahead into a blocked queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_n0_r <= 1'b0;
    end else if (op_end && op_r.op == ALU_N0) begin
      after_n0_r <= 1'b1;
    end else if (inflight_r == '0) begin
      after_n0_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r   <= '0;
      inflight_r <= '0;
    end else begin
      queued_r   <= queued_r + count_t'(complete) - count_t'(pop);
      inflight_r <= inflight_r + count_t'(complete) - count_t'(retire);
    end
  end

  // ---------------------------------------------------------------------------
  // Hash segments
  // ---------------------------------------------------------------------------
  // HSEG shifts its segment in, newest in entry 0, and HASH takes the number
  // of newest entries that it names. An entry left by a job cut between
  // HSEG and HASH is therefore never taken by a later HASH.
  typedef logic [HASH_SEG_COUNT_W-1:0] seg_count_t;

  opaddr_t    [HASH_SEGMENTS-1:0] seg_base_r;
  seg_words_t [HASH_SEGMENTS-1:0] seg_words_r;
  seg_count_t                     hash_segs;
  logic                           sha_cmd_ready;
  logic                           sha_cmd_fire;

  assign sha_cmd_fire = hash_cmd_r && sha_cmd_ready;
  assign hash_segs    = op_r.words[HASH_BYTES_HI_W+:HASH_SEG_COUNT_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_cmd_r <= 1'b0;
    end else if (take_op && next_valid && next_op.op == ALU_HASH) begin
      hash_cmd_r <= 1'b1;
    end else if (sha_cmd_fire) begin
      hash_cmd_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_words_r <= '0;
    end else if (seg_op_r) begin
      seg_words_r <= {seg_words_r[0], seg_words_t'(op_r.words)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_op_r) begin
      seg_base_r <= {seg_base_r[0], op_r.a_base};
    end
  end

  // ---------------------------------------------------------------------------
  // Hash core
  // ---------------------------------------------------------------------------
  // The core borrows read slot 0 and write port 0. The lane makes no read
  // while HASH holds the read stage, and its last writes drain long before
  // the first digest word, so the two never meet on a port.
  sha_cmd_t sha_cmd;
  logic     sha_rd_busy;
  logic     sha_wr_valid;
  opaddr_t  sha_wr_addr;
  logic     sha_mem_rd_valid;
  opaddr_t  sha_mem_rd_addr;
  logic     sha_mem_wr_valid;
  opaddr_t  sha_mem_wr_addr;
  word_t    sha_mem_wr_data;

  always_comb begin
    sha_cmd = '0;
    if (hash_segs == seg_count_t'(HASH_SEGMENTS)) begin
      sha_cmd.seg[0].base  = seg_base_r[1];
      sha_cmd.seg[0].words = seg_words_r[1];
      sha_cmd.seg[1].base  = seg_base_r[0];
      sha_cmd.seg[1].words = seg_words_r[0];
    end else if (hash_segs != '0) begin
      sha_cmd.seg[0].base  = seg_base_r[0];
      sha_cmd.seg[0].words = seg_words_r[0];
    end
    sha_cmd.msg_base  = op_r.c_base;
    sha_cmd.msg_bytes = {op_r.words[HASH_BYTES_HI_W-1:0], op_r.imm};
    sha_cmd.dst_base  = op_r.d_base;
  end

  ipk_sha512 u_sha512 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (hash_cmd_r),
      .o_cmd_ready   (sha_cmd_ready),
      .i_cmd         (sha_cmd),
      .o_idle        (sha_idle),
      .o_rd_busy     (sha_rd_busy),
      .o_wr_valid    (sha_wr_valid),
      .o_wr_addr     (sha_wr_addr),
      .o_mem_rd_valid(sha_mem_rd_valid),
      .o_mem_rd_addr (sha_mem_rd_addr),
      .i_mem_rd_grant(i_mem_rd_grant[SLOT_X0] && sha_mem_rd_valid),
      .i_mem_rd_data (i_mem_rd_data[SLOT_X0]),
      .o_mem_wr_valid(sha_mem_wr_valid),
      .o_mem_wr_addr (sha_mem_wr_addr),
      .o_mem_wr_data (sha_mem_wr_data),
      .i_mem_wr_grant(i_mem_wr_grant[0] && sha_mem_wr_valid)
  );

  always_comb begin
    o_mem_rd_valid = req;
    o_mem_rd_addr = rd_addr_r;
    o_mem_rd_valid[SLOT_X0] = req[SLOT_X0] || sha_mem_rd_valid;
    if (hash_op_r) begin
      o_mem_rd_addr[SLOT_X0] = sha_mem_rd_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Execution stages
  // ---------------------------------------------------------------------------
  logic    [ALU_WR_PORTS-1:0] exec_mem_wr_valid;
  opaddr_t [ALU_WR_PORTS-1:0] exec_mem_wr_addr;
  word_t   [ALU_WR_PORTS-1:0] exec_mem_wr_data;
  logic    [ALU_WR_PORTS-1:0] exec_mem_wr_grant;
  logic    [ALU_WR_PORTS-1:0] exec_wr_valid;
  opaddr_t [ALU_WR_PORTS-1:0] exec_wr_addr;

  assign exec_mem_wr_grant = i_mem_wr_grant & ~{{(ALU_WR_PORTS - 1) {1'b0}}, sha_mem_wr_valid};

  ipk_alu_exec u_exec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (head_valid),
      .i_beat_data   (head_data),
      .i_beat_tag    (head_tag),
      .i_beat_prep   (head_prep_r),
      .o_beat_pop    (pop),
      .o_retire      (retire),
      .o_mem_wr_valid(exec_mem_wr_valid),
      .o_mem_wr_addr (exec_mem_wr_addr),
      .o_mem_wr_data (exec_mem_wr_data),
      .i_mem_wr_grant(exec_mem_wr_grant),
      .o_wr_valid    (exec_wr_valid),
      .o_wr_addr     (exec_wr_addr),
      .o_flag        (o_flag),
      .o_xval        (o_xval),
      .o_chain_borrow(chain_borrow)
  );

  // Digest words leave on write port 0
  always_comb begin
    o_mem_wr_valid = exec_mem_wr_valid;
    o_mem_wr_addr  = exec_mem_wr_addr;
    o_mem_wr_data  = exec_mem_wr_data;
    o_wr_valid     = exec_wr_valid;
    o_wr_addr      = exec_wr_addr;
    if (sha_mem_wr_valid) begin
      o_mem_wr_valid[0] = 1'b1;
      o_mem_wr_addr[0]  = sha_mem_wr_addr;
      o_mem_wr_data[0]  = sha_mem_wr_data;
      o_wr_valid[0]     = sha_wr_valid;
      o_wr_addr[0]      = sha_wr_addr;
    end
  end

  assign o_idle = i_rst_n && !op_valid_r && !pend_valid_r && inflight_r == '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  issue_words_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire && !(i_issue.op inside {ALU_N0, ALU_HASH}) |->
      i_issue.words != '0 && i_issue.words <= wcount_t'(REG_WORDS_MAX));

  issue_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_fire |->
      i_issue.op <= ALU_HASH || i_issue.op inside {ALU_AND, ALU_OR, ALU_XOR, ALU_XCONST});

  hash_segment_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire && i_issue.op == ALU_HSEG |->
      i_issue.words <= wcount_t'((1 << SHA_SEG_WORDS_W) - 1));

  // HSEG instructions since the last HASH, saturated at two
  seg_count_t seg_queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_queued_r <= '0;
    end else if (sha_cmd_fire) begin
      seg_queued_r <= '0;
    end else if (seg_op_r && seg_queued_r != seg_count_t'(HASH_SEGMENTS)) begin
      seg_queued_r <= seg_queued_r + 1'b1;
    end
  end

  hash_segments_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hash_cmd_r |-> hash_segs <= seg_queued_r);

  hash_segments_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hash_cmd_r && hash_segs != '0 |->
      op_r.a_base == sha_cmd.seg[0].base &&
      (hash_segs != seg_count_t'(HASH_SEGMENTS) || op_r.b_base == sha_cmd.seg[1].base));

  hash_message_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hash_cmd_r |-> sha_cmd.msg_bytes <= msg_bytes_t'(SHA_MSG_BYTES_MAX));

  hash_command_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hash_cmd_r |-> sha_cmd_ready);

  hash_command_only_in_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hash_cmd_r |-> hash_op_r && op_valid_r);

  hash_core_busy_only_in_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !sha_idle |-> hash_op_r);

  hash_reads_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sha_rd_busy |-> req == '0);

  hash_read_slot_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sha_mem_rd_valid && req[SLOT_X0]));

  hash_write_port_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(sha_mem_wr_valid && exec_mem_wr_valid[0]));

  hash_digest_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sha_mem_wr_valid |-> inflight_r == '0);

  engine_ops_read_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (seg_op_r || hash_op_r) |-> !complete);

  issue_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && !o_issue_ready |=> i_issue_valid && $stable(
      i_issue
  ));

  queue_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r <= count_t'(QUEUE_DEPTH));

  queue_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r <= count_t'(QUEUE_DEPTH) && !(push && queue_count_r == count_t'(QUEUE_DEPTH) && !pop));

  inflight_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> inflight_r != '0);

  head_select_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_queued_r == (queue_count_r != '0) && take_queue_r == {ALU_RD_PORTS{head_queued_r}});

  head_data_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> head_data === (head_queued_r ? queue_data_r[0] : slot_data));

  head_prep_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> head_prep_r == beat_prep(
      head_tag
  ));

  imm_beat_reads_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      imm_beat_d1 |-> (grant_d1_r & X_SLOTS) == '0);

  grants_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_mem_rd_grant & ~o_mem_rd_valid) == '0);
`endif

endmodule
