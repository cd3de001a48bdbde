// =============================================================================
// ipk_sha512.sv : SHA-512 core on one lane read and write port
// =============================================================================

module ipk_sha512
  import ipk_pkg::*;
  import ipk_sha_pkg::*;
  import ipk_sha_const_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_cmd_valid,
    output logic     o_cmd_ready,
    input  sha_cmd_t i_cmd,
    output logic     o_idle,
    output logic     o_rd_busy,
    output logic     o_wr_valid,
    output opaddr_t  o_wr_addr,

    output logic    o_mem_rd_valid,
    output opaddr_t o_mem_rd_addr,
    input  logic    i_mem_rd_grant,
    input  word_t   i_mem_rd_data,
    output logic    o_mem_wr_valid,
    output opaddr_t o_mem_wr_addr,
    output word_t   o_mem_wr_data,
    input  logic    i_mem_wr_grant
);

  localparam buf_count_t BUF_FULL = buf_count_t'(SHA_BLOCK_WORDS);

  sha_step_e step_r;
  logic      cmd_fire;

  assign o_cmd_ready = i_rst_n && step_r == STEP_IDLE;
  assign cmd_fire    = i_cmd_valid && o_cmd_ready;

  // ---------------------------------------------------------------------------
  // Command registers
  // ---------------------------------------------------------------------------
  opaddr_t      seg1_base_r;
  msg_words_t   seg1_words_r;
  opaddr_t      msg_base_r;
  msg_words_t   msg_words_r;
  byte_idx_t    tail_r;
  bitlen_t      bitlen_r;
  opaddr_t      dst_base_r;
  input_bytes_t input_bytes;

  assign input_bytes = input_bytes_t'({i_cmd.seg[0].words, 3'b000}) +
                       input_bytes_t'({i_cmd.seg[1].words, 3'b000}) +
                       input_bytes_t'(i_cmd.msg_bytes);

  always_ff @(posedge i_clk) begin
    if (cmd_fire) begin
      seg1_base_r  <= i_cmd.seg[1].base;
      seg1_words_r <= msg_words_t'(i_cmd.seg[1].words);
      msg_base_r   <= i_cmd.msg_base;
      msg_words_r  <= msg_words(i_cmd.msg_bytes);
      tail_r       <= i_cmd.msg_bytes[2:0];
      bitlen_r     <= {input_bytes, 3'b000};
      dst_base_r   <= i_cmd.dst_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  // Every word of the padded input is issued in order, one per cycle at most,
  // while the block buffer has room for it. Memory words are issued when
  // granted, and padding and length words when they have room.
  sha_src_e      src_r;
  sha_src_e      src_nxt;
  opaddr_t       src_addr_r;
  opaddr_t       src_addr_nxt;
  msg_words_t    src_left_r;
  msg_words_t    src_left_nxt;
  block_pos_t    src_pos_r;
  buf_count_t    reserved_r;
  logic          credit;
  logic          src_mem;
  logic          issue;
  logic          src_last;
  logic          pop;
  sha_word_tag_t tag;
  sha_src_e      after_pad;
  sha_src_e      after_seg1;
  sha_src_e      after_seg0;

  assign credit = reserved_r != BUF_FULL;
  assign src_mem = src_r inside {SRC_SEG0, SRC_SEG1, SRC_MSG};
  assign issue = credit && (src_mem ? i_mem_rd_grant : src_r != SRC_DONE);
  assign src_last = src_left_r == msg_words_t'(1);

  assign o_mem_rd_valid = i_rst_n && credit && src_mem;
  assign o_mem_rd_addr = src_addr_r;
  assign o_rd_busy = src_mem;

  // Phase order
  assign after_pad = (src_pos_r + 1'b1 == block_pos_t'(SHA_LEN_HI_POS)) ? SRC_LEN_HI : SRC_ZERO;
  assign after_seg1 = (msg_words_r != '0) ? SRC_MSG : SRC_PAD;
  assign after_seg0 = (seg1_words_r != '0) ? SRC_SEG1 : after_seg1;

  always_comb begin
    src_nxt      = src_r;
    src_addr_nxt = src_addr_r + 1'b1;
    src_left_nxt = src_left_r - 1'b1;
    case (src_r)
      SRC_SEG0: if (src_last) src_nxt = after_seg0;
      SRC_SEG1: if (src_last) src_nxt = after_seg1;
      SRC_MSG: if (src_last) src_nxt = (tail_r != '0) ? after_pad : SRC_PAD;
      SRC_PAD: src_nxt = after_pad;
      SRC_ZERO: if (src_pos_r == block_pos_t'(SHA_LEN_HI_POS - 1)) src_nxt = SRC_LEN_HI;
      SRC_LEN_HI: src_nxt = SRC_LEN_LO;
      SRC_LEN_LO: src_nxt = SRC_DONE;
      default: ;
    endcase

    // Entry into a memory phase
    if (src_nxt != src_r && src_nxt == SRC_SEG1) begin
      src_addr_nxt = seg1_base_r;
      src_left_nxt = seg1_words_r;
    end else if (src_nxt != src_r && src_nxt == SRC_MSG) begin
      src_addr_nxt = msg_base_r;
      src_left_nxt = msg_words_r;
    end

    tag       = '0;
    tag.valid = issue;
    tag.mem   = src_mem;
    tag.len   = src_r == SRC_LEN_LO;
    tag.pad   = src_r == SRC_PAD || (src_r == SRC_MSG && src_last && tail_r != '0);
    tag.tail  = (src_r == SRC_MSG && src_last) ? tail_r : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_r      <= SRC_DONE;
      src_pos_r  <= '0;
      reserved_r <= '0;
    end else begin
      if (cmd_fire) begin
        if (i_cmd.seg[0].words != '0) begin
          src_r <= SRC_SEG0;
        end else if (i_cmd.seg[1].words != '0) begin
          src_r <= SRC_SEG1;
        end else if (i_cmd.msg_bytes != '0) begin
          src_r <= SRC_MSG;
        end else begin
          src_r <= SRC_PAD;
        end
        src_pos_r <= '0;
      end else if (issue) begin
        src_r     <= src_nxt;
        src_pos_r <= src_pos_r + 1'b1;
      end
      reserved_r <= reserved_r + buf_count_t'(issue) - buf_count_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_fire) begin
      if (i_cmd.seg[0].words != '0) begin
        src_addr_r <= i_cmd.seg[0].base;
        src_left_r <= msg_words_t'(i_cmd.seg[0].words);
      end else if (i_cmd.seg[1].words != '0) begin
        src_addr_r <= i_cmd.seg[1].base;
        src_left_r <= msg_words_t'(i_cmd.seg[1].words);
      end else begin
        src_addr_r <= i_cmd.msg_base;
        src_left_r <= msg_words(i_cmd.msg_bytes);
      end
    end else if (issue) begin
      src_addr_r <= src_addr_nxt;
      src_left_r <= src_left_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Word forming
  // ---------------------------------------------------------------------------
  // Read data arrive two cycles after the grant, and generated words follow
  // the same two stages so the stream stays in order.
  sha_word_tag_t tag_d1_r;
  sha_word_tag_t tag_d2_r;
  word_t         formed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_d1_r <= '0;
      tag_d2_r <= '0;
    end else begin
      tag_d1_r <= tag;
      tag_d2_r <= tag_d1_r;
    end
  end

  always_comb begin
    formed = '0;
    if (tag_d2_r.mem) begin
      formed = i_mem_rd_data & tail_keep(tag_d2_r.tail);
    end
    if (tag_d2_r.pad) begin
      formed = formed | tail_pad(tag_d2_r.tail);
    end
    if (tag_d2_r.len) begin
      formed = word_t'(bitlen_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Block buffer
  // ---------------------------------------------------------------------------
  word_t      [SHA_BLOCK_WORDS-1:0] buf_r;
  block_pos_t                       buf_wr_r;
  block_pos_t                       buf_rd_r;
  buf_count_t                       buf_count_r;
  word_t                            buf_head;
  logic                             push;

  assign push     = tag_d2_r.valid;
  assign buf_head = buf_r[buf_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_r    <= '0;
      buf_rd_r    <= '0;
      buf_count_r <= '0;
    end else begin
      buf_wr_r    <= buf_wr_r + block_pos_t'(push);
      buf_rd_r    <= buf_rd_r + block_pos_t'(pop);
      buf_count_r <= buf_count_r + buf_count_t'(push) - buf_count_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      buf_r[buf_wr_r] <= formed;
    end
  end

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  round_t                        round_r;
  logic                          last_block_r;
  logic                          block_ready;
  logic                          wr_done;
  logic   [SHA_DIGEST_IDX_W-1:0] wr_index_r;
  logic                          shift_in;
  round_t                        k_index;

  assign block_ready = buf_count_r == BUF_FULL;
  assign wr_done     = i_mem_wr_grant && wr_index_r == SHA_DIGEST_IDX_W'(SHA_DIGEST_WORDS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= STEP_IDLE;
      round_r      <= '0;
      last_block_r <= 1'b0;
      wr_index_r   <= '0;
    end else begin
      case (step_r)
        STEP_IDLE: begin
          if (cmd_fire) begin
            step_r <= STEP_WAIT;
          end
        end
        STEP_WAIT: begin
          if (block_ready) begin
            step_r <= STEP_LOAD0;
          end
        end
        STEP_LOAD0: begin
          step_r       <= STEP_LOAD1;
          last_block_r <= src_r == SRC_DONE;
        end
        STEP_LOAD1: begin
          step_r  <= STEP_ROUND;
          round_r <= '0;
        end
        STEP_ROUND: begin
          round_r <= round_r + 1'b1;
          if (round_r == round_t'(SHA_ROUNDS - 1)) begin
            step_r <= STEP_FINAL;
          end
        end
        STEP_FINAL: begin
          if (last_block_r) begin
            step_r     <= STEP_WRITE;
            wr_index_r <= '0;
          end else if (block_ready) begin
            step_r <= STEP_LOAD0;
          end else begin
            step_r <= STEP_WAIT;
          end
        end
        STEP_WRITE: begin
          if (i_mem_wr_grant) begin
            wr_index_r <= wr_index_r + 1'b1;
          end
          if (wr_done) begin
            step_r <= STEP_IDLE;
          end
        end
        default: step_r <= STEP_IDLE;
      endcase
    end
  end

  assign pop = step_r inside {STEP_LOAD0, STEP_LOAD1} ||
               (step_r == STEP_ROUND && round_r <= round_t'(SHA_LAST_POP));
  assign shift_in = step_r inside {STEP_LOAD0, STEP_LOAD1} ||
                    (step_r == STEP_ROUND && round_r <= round_t'(SHA_LAST_PUSH));

  always_comb begin
    case (step_r)
      STEP_LOAD0: k_index = '0;
      STEP_LOAD1: k_index = round_t'(1);
      default:    k_index = round_r + round_t'(SHA_LOAD_WORDS);
    endcase
  end

  // ---------------------------------------------------------------------------
  // Message schedule
  // ---------------------------------------------------------------------------
  // The window holds W[t-14] to W[t+1] in round t, newest in word 15. Round t
  // forms W[t+2], and h + K + W of the next round is formed from g, which
  // becomes h, so the round itself adds only registers.
  word_t      [SHA_BLOCK_WORDS-1:0] window_r;
  word_t                            constant_r;
  word_t                            hkw_r;
  word_t                            schedule_word;
  word_t                            next_word;
  word_pair_t                       schedule_l1;
  word_pair_t                       schedule_l2;
  word_pair_t                       hkw_l1;
  word_t      [SHA_STATE_WORDS-1:0] state_r;
  logic                             first_hkw_r;

  // The first h + K + W of a block takes h, not g. Its select comes from a
  // register because the step decode was the latest path into the adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_hkw_r <= 1'b0;
    end else begin
      first_hkw_r <= step_r == STEP_LOAD0;
    end
  end

  always_comb begin
    schedule_l1 = carry_save(small_sigma1(window_r[14]), window_r[9], small_sigma0(window_r[1]));
    schedule_l2 = carry_save(schedule_l1[0], schedule_l1[1], window_r[0]);
    schedule_word = prefix_add(schedule_l2[0], schedule_l2[1]);
    next_word = pop ? buf_head : schedule_word;
    hkw_l1 = carry_save(first_hkw_r ? state_r[ST_H] : state_r[ST_G], constant_r,
                        window_r[SHA_BLOCK_WORDS-1]);
  end

  always_ff @(posedge i_clk) begin
    if (shift_in) begin
      window_r <= {next_word, window_r[SHA_BLOCK_WORDS-1:1]};
    end
    constant_r <= sha_round_constant(k_index);
    hkw_r      <= prefix_add(hkw_l1[0], hkw_l1[1]);
  end

  // ---------------------------------------------------------------------------
  // Rounds and hash value
  // ---------------------------------------------------------------------------
  word_t      [SHA_STATE_WORDS-1:0] hash_r;
  word_t      [SHA_STATE_WORDS-1:0] hash_sum;
  word_t      [SHA_STATE_WORDS-1:0] round_nxt;
  word_pair_t                       t1_l1;
  word_pair_t                       e_l2;
  word_pair_t                       a_l2;
  word_pair_t                       a_l3;

  // Five terms for a, four for e, each down to one carry-propagate add
  always_comb begin
    t1_l1 = carry_save(hkw_r, big_sigma1(state_r[ST_E]),
                       choose(state_r[ST_E], state_r[ST_F], state_r[ST_G]));
    e_l2 = carry_save(t1_l1[0], t1_l1[1], state_r[ST_D]);
    a_l2 = carry_save(t1_l1[0], t1_l1[1], big_sigma0(state_r[ST_A]));
    a_l3 = carry_save(a_l2[0], a_l2[1], majority(state_r[ST_A], state_r[ST_B], state_r[ST_C]));

    round_nxt = state_r;
    round_nxt[ST_A] = prefix_add(a_l3[0], a_l3[1]);
    round_nxt[ST_B] = state_r[ST_A];
    round_nxt[ST_C] = state_r[ST_B];
    round_nxt[ST_D] = state_r[ST_C];
    round_nxt[ST_E] = prefix_add(e_l2[0], e_l2[1]);
    round_nxt[ST_F] = state_r[ST_E];
    round_nxt[ST_G] = state_r[ST_F];
    round_nxt[ST_H] = state_r[ST_G];

    for (int i = 0; i < SHA_STATE_WORDS; i++) begin
      hash_sum[i] = prefix_add(hash_r[i], state_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_fire) begin
      hash_r  <= SHA_INITIAL;
      state_r <= SHA_INITIAL;
    end else if (step_r == STEP_ROUND) begin
      state_r <= round_nxt;
    end else if (step_r == STEP_FINAL) begin
      hash_r  <= hash_sum;
      state_r <= hash_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Digest write
  // ---------------------------------------------------------------------------
  assign o_mem_wr_valid = i_rst_n && step_r == STEP_WRITE;
  assign o_mem_wr_addr  = dst_base_r + opaddr_t'(wr_index_r);
  assign o_mem_wr_data  = hash_r[wr_index_r];
  assign o_wr_valid     = o_mem_wr_valid && i_mem_wr_grant;
  assign o_wr_addr      = o_mem_wr_addr;
  assign o_idle         = i_rst_n && step_r == STEP_IDLE;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  cmd_msg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fire |-> i_cmd.msg_bytes <= msg_bytes_t'(SHA_MSG_BYTES_MAX));

  cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready && step_r == STEP_IDLE |=> i_cmd_valid && $stable(
      i_cmd
  ));

  rd_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_rd_grant |-> o_mem_rd_valid);

  rd_held_until_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_valid && !i_mem_rd_grant |=> o_mem_rd_valid && $stable(
      o_mem_rd_addr
  ));

  wr_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_wr_grant |-> o_mem_wr_valid);

  wr_held_until_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_valid && !i_mem_wr_grant |=>
      o_mem_wr_valid && $stable(
      o_mem_wr_addr
  ) && $stable(
      o_mem_wr_data
  ));

  reserved_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved_r <= BUF_FULL && buf_count_r <= reserved_r);

  buf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> buf_count_r != BUF_FULL || pop);

  buf_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> buf_count_r != '0);

  block_starts_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_LOAD0 |-> buf_count_r == BUF_FULL && reserved_r == BUF_FULL);

  block_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_LOAD0 |-> src_pos_r == '0);

  first_hkw_in_load1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_hkw_r == (step_r == STEP_LOAD1));

  round_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_ROUND |-> round_r < round_t'(SHA_ROUNDS));

  stream_done_before_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_WRITE |-> src_r == SRC_DONE && reserved_r == '0 && !tag_d1_r.valid);

  idle_stream_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_IDLE |-> src_r == SRC_DONE && buf_count_r == '0 && reserved_r == '0);

  segment_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && src_mem |-> src_left_r != '0);
`endif

endmodule
