// =============================================================================
// ipk_mont_out.sv : Montgomery array result writer
// =============================================================================

module ipk_mont_out
  import ipk_pkg::opaddr_t;
  import ipk_pkg::OPMEM_BANK_W;
  import ipk_pkg::TRAIN_MAX;
  import ipk_pkg::MONT_MM;
  import ipk_pkg::MONT_MMX;
  import ipk_pkg::MONT_MUL;
  import ipk_mont_pkg::*;
#(
    parameter  int unsigned WORD_W    = 64,
    parameter  int unsigned MAX_WORDS = 64,
    parameter  int unsigned LANE_W    = 6,
    localparam int unsigned BANKS     = 1 << OPMEM_BANK_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Trains in start order
    input  logic                     i_train_valid,
    input  mont_train_t              i_train,
    output logic                     o_train_room,
    // Result words from the last row
    input  logic                     i_emit_valid,
    input  logic        [ SEG_W-1:0] i_emit_seg,
    input  logic        [  CELL_W:0] i_emit_index,
    input  logic        [WORD_W-1:0] i_emit_word,
    input  logic        [WORD_W-1:0] i_emit_nword,
    // Banks read this cycle, one bit a bank, so that writes avoid them
    input  logic        [ BANKS-1:0] i_rd_banks,
    // ALU lane requests of this cycle, which a write may yield to
    input  logic        [LANE_W-1:0] i_lane_valid,
    input  opaddr_t     [LANE_W-1:0] i_lane_addr,
    // Operand memory write
    output logic                     o_wr_valid,
    output opaddr_t                  o_wr_addr,
    output logic        [WORD_W-1:0] o_wr_data,
    output logic                     o_busy,
    // A result word arrived with the queue full and was dropped
    output logic                     o_overflow
);

  // ---------------------------------------------------------------------------
  // Result words, registered next to this writer
  // ---------------------------------------------------------------------------
  // The words come from a collector fed by every PE across the array, so they
  // take a cycle of their own before the decode and the subtraction.
  logic              emit_valid_r;
  logic [ SEG_W-1:0] emit_seg_r;
  logic [  CELL_W:0] emit_index_r;
  logic              emit_first_r;
  logic [WORD_W-1:0] emit_word_r;
  logic [WORD_W-1:0] emit_nword_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_valid_r <= 1'b0;
    end else begin
      emit_valid_r <= i_emit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    emit_seg_r   <= i_emit_seg;
    emit_index_r <= i_emit_index;
    emit_first_r <= (i_emit_index == '0);
    emit_word_r  <= i_emit_word;
    emit_nword_r <= i_emit_nword;
  end

  localparam int unsigned TRAIN_DEPTH = 8;
  localparam int unsigned TRAIN_AW = $clog2(TRAIN_DEPTH);
  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned IDX_W = $clog2(MAX_WORDS + 3);
  localparam int unsigned SUB_AW = SEG_W + IDX_W;

  typedef logic [WORD_W-1:0] oword_t;

  // ---------------------------------------------------------------------------
  // Train queue
  // ---------------------------------------------------------------------------
  mont_train_t                train_r       [TRAIN_DEPTH];
  logic        [TRAIN_AW-1:0] train_head_r;
  logic        [TRAIN_AW-1:0] train_tail_r;
  logic        [  TRAIN_AW:0] train_count_r;
  mont_train_t                head;
  logic                       train_pop;

  assign head         = train_r[train_head_r];
  assign o_train_room = (train_count_r != (TRAIN_AW + 1)'(TRAIN_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_head_r  <= '0;
      train_tail_r  <= '0;
      train_count_r <= '0;
    end else begin
      if (i_train_valid) begin
        train_tail_r <= train_tail_r + TRAIN_AW'(1);
      end
      if (train_pop) begin
        train_head_r <= train_head_r + TRAIN_AW'(1);
      end
      train_count_r <= train_count_r + (TRAIN_AW + 1)'(i_train_valid) - (TRAIN_AW + 1)'(train_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_train_valid) begin
      train_r[train_tail_r] <= i_train;
    end
  end

  // ---------------------------------------------------------------------------
  // Emission decode
  // ---------------------------------------------------------------------------
  logic    [CELL_W:0] top_index;
  logic    [CELL_W:0] mul_words;
  logic               last_seg;
  logic               direct_push;
  opaddr_t            direct_addr;
  logic               capture;
  logic               capture_last;

  assign top_index   = (CELL_W + 1)'(head.words) + (CELL_W + 1)'(2);
  assign mul_words   = (CELL_W + 1)'(head.rows) + (CELL_W + 1)'(head.words);
  assign last_seg    = (emit_seg_r == head.count_m1);
  assign direct_addr = head.d_base[emit_seg_r] + opaddr_t'(emit_index_r);

  always_comb begin
    direct_push  = 1'b0;
    capture      = 1'b0;
    capture_last = 1'b0;
    train_pop    = 1'b0;
    if (emit_valid_r) begin
      case (head.op)
        MONT_MM: begin
          direct_push = 1'b1;
          train_pop   = last_seg && (emit_index_r == top_index);
        end
        MONT_MMX: begin
          capture      = 1'b1;
          capture_last = (emit_index_r == top_index);
          train_pop    = last_seg && capture_last;
        end
        default: begin
          capture      = (emit_index_r < mul_words);
          capture_last = (emit_index_r == (CELL_W + 1)'(head.rows) - (CELL_W + 1)'(1));
          train_pop    = (emit_index_r == mul_words + (CELL_W + 1)'(2));
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Final subtraction of MMX results
  // ---------------------------------------------------------------------------
  // Both P and P - N are kept until the final borrow is known, then one of
  // them is written without a branch on the value. The subtraction takes the
  // low half in one cycle and the high half in the next. The borrow of a word
  // is ready for the next word, which comes at least two cycles later.
  //
  // MUL words take the same buffer, addressed by their index alone, and are
  // written from the first word of the last row on at one word per slot. A
  // MUL result therefore reaches memory at the rate of an MM result, and the
  // consumers of both follow one early-start rule.
  localparam int unsigned LOW_W = WORD_W / 2;
  localparam int unsigned HIGH_W = WORD_W - LOW_W;

  typedef struct packed {
    logic [SEG_W-1:0] seg;
    logic             linear;
    logic             subtract;
    opaddr_t          base;
    logic [CELL_W:0]  top;
  } drain_t;

  // Words of the two lanes of an MMX train alternate cycle by cycle, so each
  // lane keeps its own borrow, selected by the low bit of the operation.
  logic [    1:0] borrow_r;
  logic           borrow_in;
  logic [LOW_W:0] low_difference;

  // The first-word test is taken a cycle early to keep it off the carry-in
  assign borrow_in = emit_first_r ? 1'b0 : borrow_r[emit_seg_r[0]];
  assign low_difference = {1'b0, emit_word_r[LOW_W-1:0]} - {1'b0, emit_nword_r[LOW_W-1:0]}
                        - (LOW_W + 1)'(borrow_in);

  logic                half_valid_r;
  logic                half_last_r;
  logic   [SUB_AW-1:0] half_addr_r;
  logic   [WORD_W-1:0] half_word_r;
  logic   [HIGH_W-1:0] half_nword_r;
  logic   [ LOW_W-1:0] half_low_r;
  logic                half_borrow_r;
  drain_t              half_entry_r;
  logic   [  HIGH_W:0] high_difference;
  logic   [SUB_AW-1:0] half_addr;
  logic   [  CELL_W:0] half_top;

  assign half_top = (head.op == MONT_MUL) ? mul_words - (CELL_W + 1)'(1) : top_index;

  assign half_addr = (head.op == MONT_MUL) ? SUB_AW'(emit_index_r)
                                           : {emit_seg_r, IDX_W'(emit_index_r)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
      half_last_r  <= 1'b0;
    end else begin
      half_valid_r <= capture;
      half_last_r  <= capture_last;
    end
  end

  always_ff @(posedge i_clk) begin
    half_addr_r           <= half_addr;
    half_word_r           <= emit_word_r;
    half_nword_r          <= emit_nword_r[WORD_W-1:LOW_W];
    half_low_r            <= low_difference[LOW_W-1:0];
    half_borrow_r         <= low_difference[LOW_W];
    half_entry_r.seg      <= emit_seg_r;
    half_entry_r.linear   <= (head.op == MONT_MUL);
    half_entry_r.subtract <= 1'b0;
    half_entry_r.base     <= head.d_base[emit_seg_r];
    half_entry_r.top      <= half_top;
  end

  assign high_difference = {1'b0, half_word_r[WORD_W-1:LOW_W]} - {1'b0, half_nword_r}
                         - (HIGH_W + 1)'(half_borrow_r);

  always_ff @(posedge i_clk) begin
    if (half_valid_r) begin
      borrow_r[half_entry_r.seg[0]] <= high_difference[HIGH_W];
    end
  end

  // Both words are registered before the buffer write, which keeps the
  // subtraction out of the path into the RAM macro.
  logic                  cap_valid_r;
  logic                  cap_last_r;
  logic   [  SUB_AW-1:0] cap_addr_r;
  logic   [2*WORD_W-1:0] cap_data_r;
  drain_t                cap_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      cap_last_r  <= 1'b0;
    end else begin
      cap_valid_r <= half_valid_r;
      cap_last_r  <= half_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_addr_r           <= half_addr_r;
    cap_data_r           <= {high_difference[HIGH_W-1:0], half_low_r, half_word_r};
    cap_entry_r          <= half_entry_r;
    cap_entry_r.subtract <= !high_difference[HIGH_W] && !half_entry_r.linear;
  end

  drain_t             drain_r            [TRAIN_MAX * 2];
  logic   [  SEG_W:0] drain_head_r;
  logic   [  SEG_W:0] drain_tail_r;
  logic   [SEG_W+1:0] drain_count_r;
  logic               drain_active_r;
  drain_t             drain_cur_r;
  logic   [ CELL_W:0] drain_index_r;
  logic               drain_read;
  logic               drain_read_d_r;
  logic   [ CELL_W:0] drain_read_index_r;
  logic               drain_read_gap_r;

  always_ff @(posedge i_clk) begin
    if (cap_last_r) begin
      drain_r[drain_tail_r] <= cap_entry_r;
    end
  end

  // One buffer read every other cycle, never in a capture cycle
  assign drain_read = drain_active_r && !cap_valid_r && !drain_read_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_head_r     <= '0;
      drain_tail_r     <= '0;
      drain_count_r    <= '0;
      drain_active_r   <= 1'b0;
      drain_index_r    <= '0;
      drain_read_d_r   <= 1'b0;
      drain_read_gap_r <= 1'b0;
    end else begin
      logic drain_take;
      drain_take = !drain_active_r && (drain_count_r != '0);
      drain_read_d_r   <= drain_read;
      drain_read_gap_r <= drain_read;
      if (cap_last_r) begin
        drain_tail_r <= drain_tail_r + (SEG_W + 1)'(1);
      end
      if (drain_take) begin
        drain_head_r   <= drain_head_r + (SEG_W + 1)'(1);
        drain_active_r <= 1'b1;
        drain_index_r  <= '0;
      end else if (drain_read) begin
        drain_index_r <= drain_index_r + (CELL_W + 1)'(1);
        if (drain_index_r == drain_cur_r.top) begin
          drain_active_r <= 1'b0;
        end
      end
      drain_count_r <= drain_count_r + (SEG_W + 2)'(cap_last_r) - (SEG_W + 2)'(drain_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!drain_active_r && (drain_count_r != '0)) begin
      drain_cur_r <= drain_r[drain_head_r];
    end
    drain_read_index_r <= drain_index_r;
  end

  logic                sub_en;
  logic                sub_we;
  logic [  SUB_AW-1:0] sub_addr;
  logic [2*WORD_W-1:0] sub_wdata;
  logic [2*WORD_W-1:0] sub_rdata;

  logic [  SUB_AW-1:0] drain_addr;

  assign drain_addr = drain_cur_r.linear ? SUB_AW'(drain_index_r)
                                         : {drain_cur_r.seg, IDX_W'(drain_index_r)};

  assign sub_en = cap_valid_r || drain_read;
  assign sub_we = cap_valid_r;
  assign sub_addr = cap_valid_r ? cap_addr_r : drain_addr;
  assign sub_wdata = cap_data_r;

  ipk_ram_sp #(
      .DEPTH(1 << SUB_AW),
      .WIDTH(2 * WORD_W)
  ) u_subbuf (
      .i_clk  (i_clk),
      .i_en   (sub_en),
      .i_we   (sub_we),
      .i_addr (sub_addr),
      .i_wdata(sub_wdata),
      .o_rdata(sub_rdata)
  );

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------
  logic    wq_push;
  opaddr_t wq_push_addr;
  oword_t  wq_push_data;
  logic    wq_empty;

  always_comb begin
    wq_push      = 1'b0;
    wq_push_addr = direct_addr;
    wq_push_data = emit_word_r;
    if (direct_push) begin
      wq_push = 1'b1;
    end else if (drain_read_d_r) begin
      wq_push      = 1'b1;
      wq_push_addr = drain_cur_r.base + opaddr_t'(drain_read_index_r);
      wq_push_data = drain_cur_r.subtract ? sub_rdata[2*WORD_W-1:WORD_W] : sub_rdata[WORD_W-1:0];
    end
  end

  ipk_mont_wq #(
      .WORD_W(WORD_W),
      .DEPTH (WQ_DEPTH),
      .LANE_W(LANE_W)
  ) u_wq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (wq_push),
      .i_push_addr (wq_push_addr),
      .i_push_data (wq_push_data),
      .i_rd_banks  (i_rd_banks),
      .i_lane_valid(i_lane_valid),
      .i_lane_addr (i_lane_addr),
      .o_wr_valid  (o_wr_valid),
      .o_wr_addr   (o_wr_addr),
      .o_wr_data   (o_wr_data),
      .o_empty     (wq_empty),
      .o_overflow  (o_overflow)
  );

  assign o_busy = (train_count_r != '0) || emit_valid_r || half_valid_r || cap_valid_r || (drain_count_r != '0) || drain_active_r
               || drain_read_d_r || !wq_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_emit_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_valid_r |-> (train_count_r != '0))
  else $error("result word without a train");

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_push && drain_read_d_r))
  else $error("result word and final subtraction word in one cycle");

  a_drain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_last_r |-> (drain_count_r != (SEG_W + 2)'(TRAIN_MAX * 2)))
  else $error("final subtraction queue overflow");

  a_capture_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cap_valid_r && drain_active_r && !drain_cur_r.linear) |-> (cap_entry_r.seg != drain_cur_r.seg))
  else $error("capture overwrites words not yet written");

  a_mul_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cap_valid_r && drain_active_r && drain_cur_r.linear)
      |-> (cap_entry_r.linear && (cap_addr_r >= SUB_AW'(drain_index_r))))
  else $error("MUL word read from the buffer before it was captured");
`endif

endmodule
