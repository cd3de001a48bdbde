// =============================================================================
// ipk_mont_array.sv : Montgomery array, ring of PEs shared by two threads
// =============================================================================

module ipk_mont_array
  import ipk_pkg::NUM_THREADS;
  import ipk_pkg::mont_issue_t;
  import ipk_pkg::opaddr_t;
  import ipk_pkg::OPMEM_BANK_W;
  import ipk_mont_pkg::*;
#(
    parameter int unsigned WORD_W     = 64,
    parameter int unsigned NUM_PE     = 16,
    parameter int unsigned MAX_WORDS  = 64,
    parameter int unsigned LINK_DEPTH = 16,
    parameter int unsigned LANE_W     = 6
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    // Issue
    input  logic        [NUM_THREADS-1:0]                         i_issue_valid,
    output logic        [NUM_THREADS-1:0]                         o_issue_ready,
    input  mont_issue_t [NUM_THREADS-1:0]                         i_issue,
    output logic        [NUM_THREADS-1:0]                         o_idle,
    output logic        [NUM_THREADS-1:0]                         o_src_done,
    // Operand memory, one partition per thread
    output logic        [NUM_THREADS-1:0][       1:0]             o_rd_valid,
    output opaddr_t     [NUM_THREADS-1:0][       1:0]             o_rd_addr,
    input  logic        [NUM_THREADS-1:0][       1:0][WORD_W-1:0] i_rd_data,
    output logic        [NUM_THREADS-1:0]                         o_wr_valid,
    output opaddr_t     [NUM_THREADS-1:0]                         o_wr_addr,
    output logic        [NUM_THREADS-1:0][WORD_W-1:0]             o_wr_data,
    // ALU lane requests, which result writes yield to
    input  logic        [NUM_THREADS-1:0][LANE_W-1:0]             i_lane_valid,
    input  opaddr_t     [NUM_THREADS-1:0][LANE_W-1:0]             i_lane_addr,
    // Modulus buffer clear
    input  logic        [NUM_THREADS-1:0]                         i_clear,
    output logic        [NUM_THREADS-1:0]                         o_clear_busy,
    // Pulse, a result word was dropped and the thread's job must fail
    output logic        [NUM_THREADS-1:0]                         o_wq_overflow
);

  localparam int unsigned NT = NUM_THREADS;
  localparam int unsigned PE_W = $clog2(NUM_PE);
  localparam int unsigned HALF = NUM_PE / 2;
  localparam int unsigned BANKS = 1 << OPMEM_BANK_W;

  typedef logic [WORD_W-1:0] aword_t;

  // ---------------------------------------------------------------------------
  // Thread slots
  // ---------------------------------------------------------------------------
  // Thread 0 issues on even cycles and thread 1 on odd cycles, whether or not
  // the other thread has work.
  logic   phase_r;
  stamp_t slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      slot_r  <= '0;
    end else begin
      phase_r <= !phase_r;
      if (phase_r) begin
        slot_r <= slot_r + stamp_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Feeders and result writers
  // ---------------------------------------------------------------------------
  logic        [NT-1:0][      1:0] feed_valid;
  logic        [NT-1:0][ PE_W-1:0] feed_pe;
  mont_ctrl_t  [NT-1:0][      1:0] feed_ctrl;
  aword_t      [NT-1:0][      1:0] feed_b;
  aword_t      [NT-1:0][      1:0] feed_m;
  aword_t      [NT-1:0][      1:0] feed_digit;
  aword_t      [NT-1:0][      1:0] feed_digit_next;
  mont_chain_t [NT-1:0][      1:0] feed_chain;
  logic        [NT-1:0]            chain_arm;
  logic        [NT-1:0]            chain_two;
  logic        [NT-1:0][ PE_W-1:0] chain_pe;
  logic        [NT-1:0]            train_valid;
  mont_train_t [NT-1:0]            train;
  logic        [NT-1:0]            train_room;
  logic        [NT-1:0]            feed_busy;
  logic        [NT-1:0]            out_busy;
  logic        [NT-1:0]            coll_valid;
  logic        [NT-1:0][SEG_W-1:0] coll_seg;
  logic        [NT-1:0][ CELL_W:0] coll_index;
  aword_t      [NT-1:0]            coll_word;
  aword_t      [NT-1:0]            coll_nword;
  logic        [NT-1:0][BANKS-1:0] rd_banks;

  for (genvar t = 0; t < NT; t++) begin : g_thread
    ipk_mont_feed #(
        .WORD_W    (WORD_W),
        .NUM_PE    (NUM_PE),
        .MAX_WORDS (MAX_WORDS),
        .LINK_DEPTH(LINK_DEPTH),
        .THREAD    (t[0])
    ) u_feed (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_phase          (phase_r),
        .i_issue_valid    (i_issue_valid[t]),
        .o_issue_ready    (o_issue_ready[t]),
        .i_issue          (i_issue[t]),
        .i_clear          (i_clear[t]),
        .o_clear_busy     (o_clear_busy[t]),
        .o_rd_valid       (o_rd_valid[t]),
        .o_rd_addr        (o_rd_addr[t]),
        .i_rd_data        (i_rd_data[t]),
        .o_rd_banks       (rd_banks[t]),
        .o_feed_valid     (feed_valid[t]),
        .o_feed_pe        (feed_pe[t]),
        .o_feed_ctrl      (feed_ctrl[t]),
        .o_feed_b         (feed_b[t]),
        .o_feed_m         (feed_m[t]),
        .o_feed_digit     (feed_digit[t]),
        .o_feed_digit_next(feed_digit_next[t]),
        .o_feed_chain     (feed_chain[t]),
        .o_chain_arm      (chain_arm[t]),
        .o_chain_two      (chain_two[t]),
        .o_chain_pe       (chain_pe[t]),
        .o_train_valid    (train_valid[t]),
        .o_train          (train[t]),
        .i_train_room     (train_room[t]),
        .o_src_done       (o_src_done[t]),
        .o_busy           (feed_busy[t])
    );

    ipk_mont_out #(
        .WORD_W   (WORD_W),
        .MAX_WORDS(MAX_WORDS),
        .LANE_W   (LANE_W)
    ) u_out (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_train_valid(train_valid[t]),
        .i_train      (train[t]),
        .o_train_room (train_room[t]),
        .i_emit_valid (coll_valid[t]),
        .i_emit_seg   (coll_seg[t]),
        .i_emit_index (coll_index[t]),
        .i_emit_word  (coll_word[t]),
        .i_emit_nword (coll_nword[t]),
        .i_rd_banks   (rd_banks[t]),
        .i_lane_valid (i_lane_valid[t]),
        .i_lane_addr  (i_lane_addr[t]),
        .o_wr_valid   (o_wr_valid[t]),
        .o_wr_addr    (o_wr_addr[t]),
        .o_wr_data    (o_wr_data[t]),
        .o_busy       (out_busy[t]),
        .o_overflow   (o_wq_overflow[t])
    );
  end

  // ---------------------------------------------------------------------------
  // PE ring
  // ---------------------------------------------------------------------------
  logic       [NUM_PE-1:0]            link_valid;
  logic       [NUM_PE-1:0]            link_thread;
  mont_ctrl_t [NUM_PE-1:0]            link_ctrl;
  stamp_t     [NUM_PE-1:0]            link_stamp;
  aword_t     [NUM_PE-1:0]            link_b;
  aword_t     [NUM_PE-1:0]            link_m;
  aword_t     [NUM_PE-1:0]            link_digit;
  logic       [NUM_PE-1:0]            tlink_valid;
  logic       [NUM_PE-1:0]            tlink_thread;
  aword_t     [NUM_PE-1:0]            tlink_word;
  logic       [NUM_PE-1:0]            qlink_valid;
  logic       [NUM_PE-1:0]            qlink_thread;
  aword_t     [NUM_PE-1:0]            qlink_word;
  logic       [NUM_PE-1:0]            emit_valid;
  logic       [NUM_PE-1:0]            emit_thread;
  logic       [NUM_PE-1:0][SEG_W-1:0] emit_seg;
  logic       [NUM_PE-1:0][ CELL_W:0] emit_index;
  aword_t     [NUM_PE-1:0]            emit_word;
  aword_t     [NUM_PE-1:0]            emit_nword;

  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    localparam int unsigned PREV = (p + NUM_PE - 1) % NUM_PE;
    localparam int unsigned PAIR = (p + HALF) % NUM_PE;
    logic        [NT-1:0] pe_feed_valid;
    logic        [NT-1:0] pe_chain_arm;
    logic        [NT-1:0] pe_lane;
    mont_ctrl_t  [NT-1:0] pe_ctrl;
    aword_t      [NT-1:0] pe_b;
    aword_t      [NT-1:0] pe_m;
    aword_t      [NT-1:0] pe_digit;
    aword_t      [NT-1:0] pe_digit_next;
    mont_chain_t [NT-1:0] pe_chain;

    // Lane 1 of a train runs HALF places after lane 0
    for (genvar t = 0; t < NT; t++) begin : g_feed
      assign pe_lane[t] = (feed_pe[t] == PE_W'(PAIR));
      assign pe_feed_valid[t] = (feed_valid[t][0] && (feed_pe[t] == PE_W'(p)))
                             || (feed_valid[t][1] && pe_lane[t]);
      assign pe_chain_arm[t] = chain_arm[t]
                            && ((chain_pe[t] == PE_W'(p)) || (chain_two[t] && (chain_pe[t] == PE_W'(PAIR))));
      assign pe_ctrl[t] = feed_ctrl[t][pe_lane[t]];
      assign pe_b[t] = feed_b[t][pe_lane[t]];
      assign pe_m[t] = feed_m[t][pe_lane[t]];
      assign pe_digit[t] = feed_digit[t][pe_lane[t]];
      assign pe_digit_next[t] = feed_digit_next[t][pe_lane[t]];
      assign pe_chain[t] = feed_chain[t][pe_lane[t]];
    end

    ipk_mont_pe #(
        .WORD_W    (WORD_W),
        .LINK_DEPTH(LINK_DEPTH)
    ) u_pe (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_phase          (phase_r),
        .i_slot           (slot_r),
        .i_feed_valid     (pe_feed_valid),
        .i_feed_ctrl      (pe_ctrl),
        .i_feed_b         (pe_b),
        .i_feed_m         (pe_m),
        .i_feed_digit     (pe_digit),
        .i_feed_digit_next(pe_digit_next),
        .i_feed_chain     (pe_chain),
        .i_chain_arm      (pe_chain_arm),
        .i_link_valid     (link_valid[PREV]),
        .i_link_thread    (link_thread[PREV]),
        .i_link_ctrl      (link_ctrl[PREV]),
        .i_link_stamp     (link_stamp[PREV]),
        .i_link_b         (link_b[PREV]),
        .i_link_m         (link_m[PREV]),
        .i_link_digit     (link_digit[PREV]),
        .o_link_valid     (link_valid[p]),
        .o_link_thread    (link_thread[p]),
        .o_link_ctrl      (link_ctrl[p]),
        .o_link_stamp     (link_stamp[p]),
        .o_link_b         (link_b[p]),
        .o_link_m         (link_m[p]),
        .o_link_digit     (link_digit[p]),
        .i_tlink_valid    (tlink_valid[PREV]),
        .i_tlink_thread   (tlink_thread[PREV]),
        .i_tlink_word     (tlink_word[PREV]),
        .o_tlink_valid    (tlink_valid[p]),
        .o_tlink_thread   (tlink_thread[p]),
        .o_tlink_word     (tlink_word[p]),
        .i_qlink_valid    (qlink_valid[PREV]),
        .i_qlink_thread   (qlink_thread[PREV]),
        .i_qlink_word     (qlink_word[PREV]),
        .o_qlink_valid    (qlink_valid[p]),
        .o_qlink_thread   (qlink_thread[p]),
        .o_qlink_word     (qlink_word[p]),
        .o_emit_valid     (emit_valid[p]),
        .o_emit_thread    (emit_thread[p]),
        .o_emit_seg       (emit_seg[p]),
        .o_emit_index     (emit_index[p]),
        .o_emit_word      (emit_word[p]),
        .o_emit_nword     (emit_nword[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Result collection
  // ---------------------------------------------------------------------------
  // The last rows of both lanes emit in the same cycle. Words of odd
  // operations, which lane 1 runs, are held one cycle more, so the writer
  // takes one word per cycle and both lanes in one slot.
  logic   [NT-1:0][      1:0][NUM_PE-1:0] emit_hit;
  logic   [NT-1:0][      1:0]             lane_valid_r;
  logic   [NT-1:0][      1:0][ SEG_W-1:0] lane_seg_r;
  logic   [NT-1:0][      1:0][  CELL_W:0] lane_index_r;
  aword_t [NT-1:0][      1:0]             lane_word_r;
  aword_t [NT-1:0][      1:0]             lane_nword_r;
  logic   [NT-1:0]                        odd_valid_r;
  logic   [NT-1:0][SEG_W-1:0]             odd_seg_r;
  logic   [NT-1:0][ CELL_W:0]             odd_index_r;
  aword_t [NT-1:0]                        odd_word_r;
  aword_t [NT-1:0]                        odd_nword_r;

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < NUM_PE; p++) begin
          emit_hit[t][l][p] = emit_valid[p] && (emit_thread[p] == t[0]) && (emit_seg[p][0] == l[0]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= '0;
      odd_valid_r  <= '0;
    end else begin
      for (int t = 0; t < NT; t++) begin
        for (int l = 0; l < 2; l++) begin
          lane_valid_r[t][l] <= |emit_hit[t][l];
        end
        odd_valid_r[t] <= lane_valid_r[t][1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NT; t++) begin
      for (int l = 0; l < 2; l++) begin
        logic   [SEG_W-1:0] seg;
        logic   [ CELL_W:0] index;
        aword_t             word;
        aword_t             nword;
        seg   = '0;
        index = '0;
        word  = '0;
        nword = '0;
        for (int p = 0; p < NUM_PE; p++) begin
          seg   = seg | ({SEG_W{emit_hit[t][l][p]}} & emit_seg[p]);
          index = index | ({(CELL_W + 1) {emit_hit[t][l][p]}} & emit_index[p]);
          word  = word | ({WORD_W{emit_hit[t][l][p]}} & emit_word[p]);
          nword = nword | ({WORD_W{emit_hit[t][l][p]}} & emit_nword[p]);
        end
        lane_seg_r[t][l]   <= seg;
        lane_index_r[t][l] <= index;
        lane_word_r[t][l]  <= word;
        lane_nword_r[t][l] <= nword;
      end
      odd_seg_r[t]   <= lane_seg_r[t][1];
      odd_index_r[t] <= lane_index_r[t][1];
      odd_word_r[t]  <= lane_word_r[t][1];
      odd_nword_r[t] <= lane_nword_r[t][1];
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_idle
    assign o_idle[t] = !feed_busy[t] && !out_busy[t] && !(|lane_valid_r[t]) && !odd_valid_r[t];
  end

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      coll_valid[t] = lane_valid_r[t][0] || odd_valid_r[t];
      if (odd_valid_r[t]) begin
        coll_seg[t]   = odd_seg_r[t];
        coll_index[t] = odd_index_r[t];
        coll_word[t]  = odd_word_r[t];
        coll_nword[t] = odd_nword_r[t];
      end else begin
        coll_seg[t]   = lane_seg_r[t][0];
        coll_index[t] = lane_index_r[t][0];
        coll_word[t]  = lane_word_r[t][0];
        coll_nword[t] = lane_nword_r[t][0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar t = 0; t < NT; t++) begin : g_check
    a_one_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        emit_hit[t][0]
    ) && $onehot0(
        emit_hit[t][1]
    ))
    else $error("two result words of one lane in one cycle");

    a_lanes_merge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lane_valid_r[t][0] && odd_valid_r[t]))
    else $error("words of both lanes reach the writer in one cycle");

    a_banks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_rd_valid[t][0] && o_rd_valid[t][1])
        |-> (o_rd_addr[t][0][OPMEM_BANK_W-1:0] != o_rd_addr[t][1][OPMEM_BANK_W-1:0]))
    else $error("two reads in one bank");

    a_write_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_valid[t] |->
        (!(o_rd_valid[t][0] && (o_rd_addr[t][0][OPMEM_BANK_W-1:0] == o_wr_addr[t][OPMEM_BANK_W-1:0]))
        && !(o_rd_valid[t][1] && (o_rd_addr[t][1][OPMEM_BANK_W-1:0] == o_wr_addr[t][OPMEM_BANK_W-1:0]))))
    else $error("write and read in one bank");

    a_src_done_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_src_done[t] |=> !o_src_done[t])
    else $error("two source-read reports of one thread in one slot");

    a_ready_reset :
    assert property (@(posedge i_clk) !i_rst_n |=> !o_issue_ready[t])
    else $error("issue ready right after reset");
  end
`endif

endmodule
