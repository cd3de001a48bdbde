// =============================================================================
// ipk_seq_train.sv : array train collection and issue payload
// =============================================================================

module ipk_seq_train
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_clear,
    // Issue register, array fields only
    // verilator lint_off UNUSEDSIGNAL
    input  uc_issue_t    i_issue,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         i_fire,
    // Train for the array
    output mont_issue_t  o_mont,
    output uc_reg_mask_t o_read_mask,
    // Result streams for the scoreboard
    output uc_stream_e   o_stream,
    output logic         o_two_fire,
    output uc_reg_id_t   o_two_id
);

  localparam int unsigned INDEX_W = $clog2(TRAIN_MAX);
  localparam int unsigned HELD = TRAIN_MAX - 1;

  logic                         more;
  logic         [  INDEX_W-1:0] index_r;
  opaddr_t                      a_r            [     HELD];
  opaddr_t                      b_r            [     HELD];
  opaddr_t                      d_r            [     HELD];
  logic         [          1:0] mod_r          [     HELD];
  logic                         chain_r;
  uc_reg_mask_t                 mask_r;
  uc_reg_id_t                   dst_r          [     HELD];
  logic         [     HELD-1:0] dst_vld_r;
  uc_reg_id_t                   last_dst_r     [TRAIN_MAX];
  logic         [TRAIN_MAX-1:0] last_dst_vld_r;
  uc_reg_mask_t                 last_dst_mask;

  assign more = i_issue.aux[AUX_MORE];

  // ---------------------------------------------------------------------------
  // Collection
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      for (int index = 0; index < HELD; index++) begin
        a_r[index]   <= '0;
        b_r[index]   <= '0;
        d_r[index]   <= '0;
        mod_r[index] <= '0;
        dst_r[index] <= '0;
      end
      for (int index = 0; index < TRAIN_MAX; index++) begin
        last_dst_r[index] <= '0;
      end
      dst_vld_r      <= '0;
      last_dst_vld_r <= '0;
      chain_r        <= 1'b0;
      mask_r         <= '0;
    end else if (i_clear) begin
      index_r        <= '0;
      chain_r        <= 1'b0;
      mask_r         <= '0;
      last_dst_vld_r <= '0;
    end else if (i_fire) begin
      if (more) begin
        mask_r             <= mask_r | i_issue.src_mask;
        dst_r[index_r]     <= i_issue.dst_id;
        dst_vld_r[index_r] <= i_issue.dst_valid;
        a_r[index_r]       <= i_issue.a_addr;
        b_r[index_r]       <= i_issue.b_addr;
        d_r[index_r]       <= i_issue.d_addr;
        mod_r[index_r]     <= i_issue.aux[AUX_MOD_LSB+:2];
        chain_r            <= i_issue.aux[AUX_CHAIN];
        index_r            <= index_r + INDEX_W'(1);
      end else begin
        index_r <= '0;
        chain_r <= 1'b0;
        mask_r  <= '0;
        for (int index = 0; index < TRAIN_MAX; index++) begin
          if (INDEX_W'(index) < index_r) begin
            last_dst_r[index]     <= dst_r[index];
            last_dst_vld_r[index] <= dst_vld_r[index];
          end else if (INDEX_W'(index) == index_r) begin
            last_dst_r[index]     <= i_issue.dst_id;
            last_dst_vld_r[index] <= i_issue.dst_valid;
          end else begin
            last_dst_vld_r[index] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers read by the array
  // ---------------------------------------------------------------------------
  // A chained train that misses the ring reads the previous train's results
  // from the operand memory, so they count as read by the array although the
  // train does not wait for them.
  always_comb begin
    last_dst_mask = '0;
    for (int index = 0; index < TRAIN_MAX; index++) begin
      if (last_dst_vld_r[index]) begin
        last_dst_mask[last_dst_r[index]] = 1'b1;
      end
    end
  end

  assign o_read_mask = i_issue.src_mask | mask_r | (i_issue.aux[AUX_CHAIN] ? last_dst_mask : '0);

  // ---------------------------------------------------------------------------
  // Issue payload
  // ---------------------------------------------------------------------------
  always_comb begin
    o_mont          = '0;
    o_mont.op       = mont_op_e'(i_issue.op[1:0]);
    o_mont.words    = i_issue.words;
    o_mont.rows     = i_issue.rows;
    o_mont.count_m1 = index_r;
    o_mont.b_chain  = i_issue.aux[AUX_CHAIN];
    for (int index = 0; index < TRAIN_MAX; index++) begin
      if (INDEX_W'(index) < index_r) begin
        o_mont.mod_sel[index] = mod_r[index];
        o_mont.a_base[index]  = a_r[index];
        o_mont.b_base[index]  = b_r[index];
        o_mont.d_base[index]  = d_r[index];
      end else if (INDEX_W'(index) == index_r) begin
        o_mont.mod_sel[index] = i_issue.aux[AUX_MOD_LSB+:2];
        o_mont.a_base[index]  = i_issue.a_addr;
        o_mont.b_base[index]  = i_issue.b_addr;
        o_mont.d_base[index]  = i_issue.d_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result streams
  // ---------------------------------------------------------------------------
  // A train of two writes each result one word every two slots, so its
  // consumers may start once half of it is written. Longer trains and the
  // ALU are waited for in full.
  assign o_two_fire = i_fire && !more && (index_r == INDEX_W'(1));
  assign o_two_id   = dst_r[0];

  always_comb begin
    o_stream = STREAM_NONE;
    if ((i_issue.cls == UC_MONT) && !more) begin
      if (index_r == '0) begin
        o_stream = STREAM_ONE;
      end else if (index_r == INDEX_W'(1)) begin
        o_stream = STREAM_TWO;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_train_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire && more |-> index_r != INDEX_W'(HELD));
  a_train_chain_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire && !more && (index_r != '0) |-> o_mont.b_chain == chain_r);

  // Chaining rule: an MM train like the thread's previous array issue, each
  // operation taking as B the result of the same operation before it
  logic                     prev_vld_r;
  mont_op_e                 prev_op_r;
  wcount_t                  prev_words_r;
  wcount_t                  prev_rows_r;
  logic     [  INDEX_W-1:0] prev_count_r;
  opaddr_t  [TRAIN_MAX-1:0] prev_d_r;
  logic                     chain_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prev_vld_r   <= 1'b0;
      prev_op_r    <= MONT_MM;
      prev_words_r <= '0;
      prev_rows_r  <= '0;
      prev_count_r <= '0;
      prev_d_r     <= '0;
    end else if (i_fire && !more) begin
      prev_vld_r   <= 1'b1;
      prev_op_r    <= o_mont.op;
      prev_words_r <= o_mont.words;
      prev_rows_r  <= o_mont.rows;
      prev_count_r <= o_mont.count_m1;
      prev_d_r     <= o_mont.d_base;
    end
  end

  always_comb begin
    chain_ok = prev_vld_r && (prev_op_r == MONT_MM) && (o_mont.op == MONT_MM) &&
        (prev_words_r == o_mont.words) && (prev_rows_r == o_mont.rows) &&
        (prev_count_r == o_mont.count_m1);
    for (int index = 0; index < TRAIN_MAX; index++) begin
      if (INDEX_W'(index) <= o_mont.count_m1) begin
        if (o_mont.b_base[index] != prev_d_r[index]) begin
          chain_ok = 1'b0;
        end
      end
    end
  end

  a_chain_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire && !more && o_mont.b_chain |-> chain_ok)
  else $error("chained train breaks the chaining rule");
`endif

endmodule
