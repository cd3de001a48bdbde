// =============================================================================
// ipk_mont_feed.sv : row 0 feeder and modulus buffer
// =============================================================================

module ipk_mont_feed
  import ipk_pkg::mont_issue_t;
  import ipk_pkg::opaddr_t;
  import ipk_pkg::OPMEM_BANK_W;
  import ipk_pkg::MONT_MLOAD;
  import ipk_pkg::mont_op_e;
  import ipk_pkg::TRAIN_MAX;
  import ipk_mont_pkg::*;
#(
    parameter  int unsigned WORD_W     = 64,
    parameter  int unsigned NUM_PE     = 16,
    parameter  int unsigned MAX_WORDS  = 64,
    parameter  int unsigned LINK_DEPTH = 16,
    parameter  bit          THREAD     = 1'b0,
    localparam int unsigned PE_W       = $clog2(NUM_PE),
    localparam int unsigned BANKS      = 1 << OPMEM_BANK_W
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_phase,
    // Issue
    input  logic                                i_issue_valid,
    output logic                                o_issue_ready,
    input  mont_issue_t                         i_issue,
    // Modulus buffer clear
    input  logic                                i_clear,
    output logic                                o_clear_busy,
    // Operand memory reads
    output logic        [      1:0]             o_rd_valid,
    output opaddr_t     [      1:0]             o_rd_addr,
    input  logic        [      1:0][WORD_W-1:0] i_rd_data,
    // Banks of this cycle's reads, one bit a bank, registered
    output logic        [BANKS-1:0]             o_rd_banks,
    // Row 0 items of both lanes, lane 1 on the PE NUM_PE / 2 after lane 0
    output logic        [      1:0]             o_feed_valid,
    output logic        [ PE_W-1:0]             o_feed_pe,
    output mont_ctrl_t  [      1:0]             o_feed_ctrl,
    output logic        [      1:0][WORD_W-1:0] o_feed_b,
    output logic        [      1:0][WORD_W-1:0] o_feed_m,
    output logic        [      1:0][WORD_W-1:0] o_feed_digit,
    output logic        [      1:0][WORD_W-1:0] o_feed_digit_next,
    output mont_chain_t [      1:0]             o_feed_chain,
    // Last row of the train that a chained train follows
    output logic                                o_chain_arm,
    output logic                                o_chain_two,
    output logic        [ PE_W-1:0]             o_chain_pe,
    // Train record for the result writer
    output logic                                o_train_valid,
    output mont_train_t                         o_train,
    input  logic                                i_train_room,
    // Source reads of the oldest open train have ended
    output logic                                o_src_done,
    output logic                                o_busy
);

  localparam int unsigned MOD_AW = $clog2(MAX_WORDS + 2);
  localparam int unsigned MODBUF_W = 2 + MOD_AW;

  typedef logic [WORD_W-1:0] fword_t;

  logic step;
  assign step = (i_phase == THREAD);

  function automatic rtime_t dec(rtime_t value);
    return (value == '0) ? '0 : value - rtime_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Modulus buffer clear
  // ---------------------------------------------------------------------------
  logic                clear_busy_r;
  logic [MODBUF_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b1;
      clear_addr_r <= '0;
    end else if (i_clear) begin
      clear_busy_r <= 1'b1;
      clear_addr_r <= '0;
    end else if (clear_busy_r) begin
      clear_addr_r <= clear_addr_r + MODBUF_W'(1);
      if (clear_addr_r == '1) begin
        clear_busy_r <= 1'b0;
      end
    end
  end

  assign o_clear_busy = clear_busy_r;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  logic                        sched_busy;
  logic                        pick_go;
  rtime_t                      pick_start;
  mont_issue_t                 pick_issue;
  logic                        pick_chain;
  logic        [TRAIN_MAX-1:0] pick_a_link;
  logic                        pick_two;
  logic        [     PE_W-1:0] pick_pe;
  cell_t                       pick_pre;
  cell_t                       pick_cells;
  cell_t                       pick_seg_len;
  logic        [          8:0] pick_row_len;
  cell_t                       pick_bwords;
  cell_t                       pick_mwords;
  spacing_t                    gaps             [NUM_PE];

  logic                        queued_valid_r;
  logic                        queued_chain_r;
  logic        [TRAIN_MAX-1:0] queued_a_link_r;
  logic                        queued_two_r;
  mont_issue_t                 queued_issue_r;
  rtime_t                      queued_left_r;
  logic        [     PE_W-1:0] queued_pe_r;
  cell_t                       queued_pre_r;
  cell_t                       queued_cells_r;
  cell_t                       queued_seg_len_r;
  logic        [          8:0] queued_row_len_r;
  cell_t                       queued_bwords_r;
  cell_t                       queued_mwords_r;
  logic                        stream_start;

  ipk_mont_sched #(
      .NUM_PE    (NUM_PE),
      .MAX_WORDS (MAX_WORDS),
      .LINK_DEPTH(LINK_DEPTH),
      .THREAD    (THREAD)
  ) u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_phase       (i_phase),
      .i_issue_valid (i_issue_valid),
      .o_issue_ready (o_issue_ready),
      .i_issue       (i_issue),
      .i_clear       (i_clear),
      .i_clear_busy  (clear_busy_r),
      .o_pick_valid  (pick_go),
      .i_queued_valid(queued_valid_r),
      .i_queued_pe   (queued_pe_r),
      .o_pick_start  (pick_start),
      .o_pick_issue  (pick_issue),
      .o_pick_chain  (pick_chain),
      .o_pick_a_link (pick_a_link),
      .o_pick_two    (pick_two),
      .o_pick_pe     (pick_pe),
      .o_pick_pre    (pick_pre),
      .o_pick_cells  (pick_cells),
      .o_pick_seg_len(pick_seg_len),
      .o_pick_row_len(pick_row_len),
      .o_pick_bwords (pick_bwords),
      .o_pick_mwords (pick_mwords),
      .o_pick_gaps   (gaps),
      .o_chain_arm   (o_chain_arm),
      .o_chain_two   (o_chain_two),
      .o_chain_pe    (o_chain_pe),
      .o_train_valid (o_train_valid),
      .o_train       (o_train),
      .i_train_room  (i_train_room),
      .o_busy        (sched_busy)
  );

  // ---------------------------------------------------------------------------
  // Queued train, waiting for its start slot
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_valid_r <= 1'b0;
      queued_left_r  <= '0;
    end else if (pick_go) begin
      queued_valid_r <= 1'b1;
      queued_left_r  <= pick_start - rtime_t'(1);
    end else begin
      if (step) begin
        queued_left_r <= dec(queued_left_r);
      end
      if (stream_start) begin
        queued_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go) begin
      queued_issue_r   <= pick_issue;
      queued_chain_r   <= pick_chain;
      queued_a_link_r  <= pick_a_link;
      queued_two_r     <= pick_two;
      queued_pe_r      <= pick_pe;
      queued_pre_r     <= pick_pre;
      queued_cells_r   <= pick_cells;
      queued_seg_len_r <= pick_seg_len;
      queued_row_len_r <= pick_row_len;
      queued_bwords_r  <= pick_bwords;
      queued_mwords_r  <= pick_mwords;
    end
  end

  // The stream generator takes its first step one slot after the start, four
  // slots ahead of the first item at the PE.
  assign stream_start = step && queued_valid_r && (queued_left_r == rtime_t'(5));

  // ---------------------------------------------------------------------------
  // Row 0 stream
  // ---------------------------------------------------------------------------
  // Both lanes step through the same positions. Lane 0 takes operations 0 and
  // 2 of a two-lane train and lane 1 operations 1 and 3. A one-lane train runs
  // every operation on lane 0.
  typedef struct packed {
    logic              valid;
    mont_op_e          op;
    logic              chain;
    logic              a_link;
    logic [PE_W-1:0]   pe;
    logic [SEG_W-1:0]  seg;
    logic              lead;
    logic [1:0]        mod_sel;
    logic              pre;
    cell_t             idx;
    cell_t             last_row;
    cell_t             cells_m1;
    logic              seg_end;
    logic              b_read;
    logic              digit;
    logic              next;
    spacing_t          gap;
    opaddr_t           b_addr;
    logic              m_read;
    logic [MOD_AW-1:0] m_word;
  } stage_t;

  // Destinations and train length are used by the result writer, not here
  // verilator lint_off UNUSEDSIGNAL
  mont_issue_t                 cur_issue_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                        cur_chain_r;
  logic        [TRAIN_MAX-1:0] cur_a_link_r;
  logic                        cur_two_r;
  logic        [     PE_W-1:0] cur_pe_r;
  cell_t                       cur_pre_r;
  cell_t                       cur_cells_r;
  cell_t                       cur_seg_len_r;
  logic        [          8:0] cur_row_len_r;
  spacing_t                    cur_gaps_r       [NUM_PE];
  cell_t                       cur_bwords_r;
  cell_t                       cur_mwords_r;
  logic                        gen_active_r;
  logic        [          8:0] gen_count_r;
  logic        [    SEG_W-1:0] gen_seg_r;
  cell_t                       gen_pos_r;
  stage_t      [          1:0] stage_gen;
  opaddr_t     [          1:0] digit_addr;
  stage_t      [          1:0] stage1_r;
  stage_t      [          1:0] stage2_r;
  stage_t      [          1:0] stage3_r;
  logic                        mload_active_r;
  cell_t                       mload_count_r;
  logic                        mload_active_nxt;
  cell_t                       mload_count_nxt;
  logic                        mload_wr_r;
  logic        [   MOD_AW-1:0] mload_wr_word_r;
  logic                        cur_mload;

  assign cur_mload = (queued_issue_r.op == MONT_MLOAD);

  always_comb begin
    cell_t cell_index;
    logic  pre;
    cell_index = gen_pos_r - cur_pre_r;
    pre        = gen_pos_r < cur_pre_r;
    for (int l = 0; l < 2; l++) begin
      logic [SEG_W-1:0] seg;
      seg = cur_two_r ? ((gen_seg_r << 1) | SEG_W'(l)) : gen_seg_r;
      stage_gen[l].valid = gen_active_r
                        && ((l == 0) || (cur_two_r && (seg <= cur_issue_r.count_m1)));
      stage_gen[l].op = cur_issue_r.op;
      stage_gen[l].chain = cur_chain_r;
      stage_gen[l].a_link = cur_a_link_r[seg];
      stage_gen[l].pe = cur_pe_r;
      stage_gen[l].seg = seg;
      stage_gen[l].lead = (gen_seg_r == '0);
      stage_gen[l].mod_sel = cur_issue_r.mod_sel[seg];
      stage_gen[l].pre = pre;
      stage_gen[l].idx = pre ? gen_pos_r : cell_index;
      stage_gen[l].last_row = cell_t'(cur_issue_r.rows) - cell_t'(1);
      stage_gen[l].cells_m1 = cur_cells_r - cell_t'(1);
      stage_gen[l].seg_end = gen_pos_r == (cur_seg_len_r - cell_t'(1));
      stage_gen[l].b_read = pre || (cell_index < cur_bwords_r);
      stage_gen[l].digit = gen_pos_r < cell_t'(cur_issue_r.rows);
      stage_gen[l].next = (gen_pos_r + cell_t'(1)) < cell_t'(cur_issue_r.rows);
      stage_gen[l].gap = (gen_seg_r == '0) ? cur_gaps_r[PE_W'(gen_pos_r+cell_t'(1))] : '0;
      stage_gen[l].b_addr = cur_issue_r.b_base[seg] + (pre ? '0 : opaddr_t'(cell_index));
      stage_gen[l].m_read = !pre && (cell_index < cur_mwords_r);
      stage_gen[l].m_word = MOD_AW'(cell_index);
      digit_addr[l] = cur_issue_r.a_base[seg] + opaddr_t'(gen_pos_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      gen_count_r  <= '0;
      gen_seg_r    <= '0;
      gen_pos_r    <= '0;
      stage1_r     <= '0;
      stage2_r     <= '0;
      stage3_r     <= '0;
      mload_wr_r   <= 1'b0;
    end else if (step) begin
      stage1_r <= stage_gen;
      stage2_r <= stage1_r;
      stage3_r <= stage2_r;
      if (stream_start && !cur_mload) begin
        gen_active_r <= 1'b1;
        gen_count_r  <= '0;
        gen_seg_r    <= '0;
        gen_pos_r    <= '0;
      end else if (gen_active_r) begin
        gen_count_r <= gen_count_r + 9'd1;
        if (stage_gen[0].seg_end) begin
          gen_pos_r <= '0;
          gen_seg_r <= gen_seg_r + SEG_W'(1);
        end else begin
          gen_pos_r <= gen_pos_r + cell_t'(1);
        end
        if (gen_count_r == cur_row_len_r - 9'd1) begin
          gen_active_r <= 1'b0;
        end
      end
      mload_wr_r      <= mload_active_r;
      mload_wr_word_r <= MOD_AW'(mload_count_r);
    end
  end

  // Modulus load count, in next-state form for the read banks below
  always_comb begin
    mload_active_nxt = mload_active_r;
    mload_count_nxt  = mload_count_r;
    if (step) begin
      if (stream_start && cur_mload) begin
        mload_active_nxt = 1'b1;
        mload_count_nxt  = '0;
      end else if (mload_active_r) begin
        mload_count_nxt = mload_count_r + cell_t'(1);
        if (mload_count_r == cell_t'(cur_issue_r.words) - cell_t'(1)) begin
          mload_active_nxt = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mload_active_r <= 1'b0;
      mload_count_r  <= '0;
    end else begin
      mload_active_r <= mload_active_nxt;
      mload_count_r  <= mload_count_nxt;
    end
  end

  // The first stream step reads the parameters straight from the queued train
  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      cur_issue_r   <= queued_issue_r;
      cur_chain_r   <= queued_chain_r;
      cur_a_link_r  <= queued_a_link_r;
      cur_two_r     <= queued_two_r;
      cur_pe_r      <= queued_pe_r;
      cur_pre_r     <= queued_pre_r;
      cur_cells_r   <= queued_cells_r;
      cur_seg_len_r <= queued_seg_len_r;
      cur_row_len_r <= queued_row_len_r;
      cur_gaps_r    <= gaps;
      cur_bwords_r  <= queued_bwords_r;
      cur_mwords_r  <= queued_mwords_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Digit reads, one cycle after the step, two slots ahead of use
  // ---------------------------------------------------------------------------
  // Lane 0 reads its digits on port 1 and lane 1 on port 0, in the cycle in
  // which the B words of the other lane use the opposite port.
  logic    [1:0] digit_req_r;
  logic    [1:0] digit_real_r;
  opaddr_t [1:0] digit_addr_r;
  logic    [1:0] digit_d1_r;
  logic    [1:0] digit_d1_real_r;
  logic    [1:0] digit_d2_r;
  logic    [1:0] digit_d2_real_r;
  fword_t  [1:0] digit_new_r;
  fword_t  [1:0] digit_old_r;
  logic          n0_req_r;
  logic          n0_d1_r;
  logic          n0_d2_r;
  fword_t        n0_r            [4];
  logic    [1:0] n0_sel_r;
  logic    [1:0] digit_real_nxt;
  logic          n0_req_nxt;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      digit_real_nxt[l] = step && stage_gen[l].valid && stage_gen[l].digit && !stage_gen[l].a_link;
    end
  end

  assign n0_req_nxt = stream_start && cur_mload;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      digit_req_r     <= '0;
      digit_real_r    <= '0;
      digit_d1_r      <= '0;
      digit_d1_real_r <= '0;
      digit_d2_r      <= '0;
      digit_d2_real_r <= '0;
      n0_req_r        <= 1'b0;
      n0_d1_r         <= 1'b0;
      n0_d2_r         <= 1'b0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        digit_req_r[l] <= step && stage_gen[l].valid;
      end
      digit_real_r    <= digit_real_nxt;
      digit_d1_r      <= digit_req_r;
      digit_d1_real_r <= digit_real_r;
      digit_d2_r      <= digit_d1_r;
      digit_d2_real_r <= digit_d1_real_r;
      n0_req_r        <= n0_req_nxt;
      n0_d1_r         <= n0_req_r;
      n0_d2_r         <= n0_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    digit_addr_r <= digit_addr;
    if (digit_d2_r[0]) begin
      digit_new_r[0] <= digit_d2_real_r[0] ? i_rd_data[1] : '0;
    end
    if (digit_d2_r[1]) begin
      digit_new_r[1] <= digit_d2_real_r[1] ? i_rd_data[0] : '0;
    end
    if (step) begin
      digit_old_r <= digit_new_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Modulus buffer
  // ---------------------------------------------------------------------------
  // Lane 0 reads its modulus word in the thread's cycle and lane 1 in the
  // cycle before, so the single port serves both lanes. Each word is held
  // until the item leaves, because the read of the other lane replaces it.
  logic                  ram_en;
  logic                  ram_we;
  logic   [MODBUF_W-1:0] ram_addr;
  fword_t                ram_wdata;
  fword_t                ram_rdata;
  fword_t [         1:0] m_hold_r;
  logic   [         1:0] mload_sel;
  logic                  m_read_now;
  logic                  m_read_early;

  assign mload_sel    = cur_issue_r.mod_sel[0];
  assign m_read_now   = step && stage2_r[0].valid && stage2_r[0].m_read;
  assign m_read_early = !step && stage2_r[1].valid && stage2_r[1].m_read;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {stage2_r[0].mod_sel, stage2_r[0].m_word};
    ram_wdata = '0;
    if (clear_busy_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = clear_addr_r;
    end else if (step && mload_wr_r) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = {mload_sel, mload_wr_word_r};
      ram_wdata = i_rd_data[0];
    end else if (m_read_now) begin
      ram_en = 1'b1;
    end else if (m_read_early) begin
      ram_en   = 1'b1;
      ram_addr = {stage2_r[1].mod_sel, stage2_r[1].m_word};
    end
  end

  ipk_ram_sp #(
      .DEPTH(1 << MODBUF_W),
      .WIDTH(WORD_W)
  ) u_modbuf (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (step) begin
      m_hold_r[1] <= ram_rdata;
    end else begin
      m_hold_r[0] <= ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int e = 0; e < 4; e++) begin
        n0_r[e] <= '0;
      end
    end else if (n0_d2_r) begin
      n0_r[n0_sel_r] <= i_rd_data[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (n0_req_r) begin
      n0_sel_r <= mload_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Operand memory requests
  // ---------------------------------------------------------------------------
  // In the thread's cycle port 0 reads the B word of lane 0 (or a modulus
  // word of MLOAD) and port 1 that of lane 1. In the other cycle port 1 reads
  // the digit of lane 0 (or the n0' word) and port 0 that of lane 1.
  typedef struct packed {
    logic [1:0]    valid;
    opaddr_t [1:0] addr;
  } reads_t;

  function automatic reads_t select_reads(logic step_now, stage_t [1:0] stage, logic mload_now,
                                          opaddr_t mload_addr, logic [1:0] digit_now,
                                          opaddr_t [1:0] digit_at, logic n0_now, opaddr_t n0_addr);
    reads_t reads;
    reads = '0;
    if (step_now && stage[0].valid && stage[0].b_read && !stage[0].chain) begin
      reads.valid[0] = 1'b1;
      reads.addr[0]  = stage[0].b_addr;
    end else if (step_now && mload_now) begin
      reads.valid[0] = 1'b1;
      reads.addr[0]  = mload_addr;
    end else if (digit_now[1]) begin
      reads.valid[0] = 1'b1;
      reads.addr[0]  = digit_at[1];
    end
    if (step_now && stage[1].valid && stage[1].b_read && !stage[1].chain) begin
      reads.valid[1] = 1'b1;
      reads.addr[1]  = stage[1].b_addr;
    end else if (digit_now[0]) begin
      reads.valid[1] = 1'b1;
      reads.addr[1]  = digit_at[0];
    end else if (n0_now) begin
      reads.valid[1] = 1'b1;
      reads.addr[1]  = n0_addr;
    end
    return reads;
  endfunction

  function automatic logic [BANKS-1:0] bank_mask(reads_t reads);
    logic [BANKS-1:0] mask;
    mask = '0;
    for (int port = 0; port < 2; port++) begin
      if (reads.valid[port]) begin
        mask[reads.addr[port][OPMEM_BANK_W-1:0]] = 1'b1;
      end
    end
    return mask;
  endfunction

  reads_t reads_now;

  assign reads_now = select_reads(
      step,
      stage2_r,
      mload_active_r,
      cur_issue_r.a_base[0] + opaddr_t'(mload_count_r),
      digit_real_r,
      digit_addr_r,
      n0_req_r,
      cur_issue_r.b_base[0]
  );
  assign o_rd_valid = reads_now.valid;
  assign o_rd_addr = reads_now.addr;

  // Read banks of the next cycle
  // The result writer compares its candidates with these banks, and the read
  // select above sits behind the ring's phase register, which fans out to
  // every PE. The banks are therefore formed a cycle early from the next
  // state of the same registers and registered.
  stage_t  [      1:0] stage2_nxt;
  opaddr_t             issue_a_nxt;
  opaddr_t             issue_b_nxt;
  reads_t              reads_nxt;
  logic    [BANKS-1:0] rd_banks_r;

  assign stage2_nxt = step ? stage1_r : stage2_r;
  assign issue_a_nxt = stream_start ? queued_issue_r.a_base[0] : cur_issue_r.a_base[0];
  assign issue_b_nxt = stream_start ? queued_issue_r.b_base[0] : cur_issue_r.b_base[0];
  assign reads_nxt = select_reads(
      !step,
      stage2_nxt,
      mload_active_nxt,
      issue_a_nxt + opaddr_t'(mload_count_nxt),
      digit_real_nxt,
      digit_addr,
      n0_req_nxt,
      issue_b_nxt
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_banks_r <= '0;
    end else begin
      rd_banks_r <= bank_mask(reads_nxt);
    end
  end

  assign o_rd_banks = rd_banks_r;

  // ---------------------------------------------------------------------------
  // Item buses
  // ---------------------------------------------------------------------------
  logic   [1:0] b_from_mem_r;
  logic   [1:0] m_from_ram_r;
  fword_t [1:0] n0_item_r;

  // The n0' word of the item's entry is picked a slot early, which keeps the
  // entry select out of the path into the item bus.
  always_ff @(posedge i_clk) begin
    if (step) begin
      for (int l = 0; l < 2; l++) begin
        b_from_mem_r[l] <= stage2_r[l].valid && stage2_r[l].b_read;
        m_from_ram_r[l] <= stage2_r[l].valid && stage2_r[l].m_read;
        n0_item_r[l]    <= n0_r[stage2_r[l].mod_sel];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_feed_valid <= '0;
      o_feed_chain <= '0;
    end else if (step) begin
      for (int l = 0; l < 2; l++) begin
        o_feed_valid[l]        <= stage3_r[l].valid;
        o_feed_chain[l].take   <= stage3_r[l].valid && stage3_r[l].chain;
        o_feed_chain[l].a_link <= stage3_r[l].valid && stage3_r[l].a_link;
        o_feed_chain[l].b_head <= stage3_r[l].pre;
        o_feed_chain[l].b_prev <= !stage3_r[l].pre && stage3_r[l].b_read;
        o_feed_chain[l].next   <= stage3_r[l].next && !stage3_r[l].seg_end;
        o_feed_chain[l].pop    <= stage3_r[l].digit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      o_feed_pe <= stage3_r[0].pe;
      for (int l = 0; l < 2; l++) begin
        o_feed_ctrl[l].op <= stage3_r[l].op;
        o_feed_ctrl[l].seg <= stage3_r[l].seg;
        o_feed_ctrl[l].lead <= stage3_r[l].lead;
        o_feed_ctrl[l].pre <= stage3_r[l].pre;
        o_feed_ctrl[l].idx <= stage3_r[l].idx;
        o_feed_ctrl[l].row <= '0;
        o_feed_ctrl[l].last_row <= stage3_r[l].last_row;
        o_feed_ctrl[l].cells_m1 <= stage3_r[l].cells_m1;
        o_feed_ctrl[l].gap <= stage3_r[l].gap;
        o_feed_b[l] <= b_from_mem_r[l] ? i_rd_data[l] : '0;
        o_feed_m[l] <= stage3_r[l].pre ? n0_item_r[l] : (m_from_ram_r[l] ? m_hold_r[l] : '0);
        o_feed_digit[l] <= digit_old_r[l];
        o_feed_digit_next[l] <= stage3_r[l].seg_end ? '0 : digit_new_r[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source reads ended
  // ---------------------------------------------------------------------------
  // The report of a train leaves SRC_DONE_DELAY cycles after the step of its
  // last row 0 item, which is one cycle after the PE takes that item and with
  // it the last link word of a chained train. MLOAD uses the same delay from
  // its last read, so the reports keep the order of the streams.
  localparam int unsigned SRC_DONE_DELAY = 9;

  logic                      src_last;
  logic [SRC_DONE_DELAY-1:0] src_pipe_r;

  assign src_last = step && ((gen_active_r && (gen_count_r == cur_row_len_r - 9'd1))
                          || (mload_active_r && (mload_count_r == cell_t'(cur_issue_r.words) - cell_t'(1))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_pipe_r <= '0;
    end else begin
      src_pipe_r <= {src_pipe_r[SRC_DONE_DELAY-2:0], src_last};
    end
  end

  assign o_src_done = src_pipe_r[SRC_DONE_DELAY-1];

  assign o_busy = sched_busy || queued_valid_r || gen_active_r || stage1_r[0].valid
               || stage2_r[0].valid || stage3_r[0].valid || mload_active_r || mload_wr_r || n0_req_r
               || n0_d1_r || n0_d2_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar l = 0; l < 2; l++) begin : g_lane_check
    a_chain_a_link :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (step && stage3_r[l].valid && stage3_r[l].a_link) |-> stage3_r[l].chain)
    else $error("A taken from the link by a train that is not chained");
  end

  a_lane_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_gen[1].valid |-> stage_gen[0].valid)
  else $error("lane 1 item without a lane 0 item");

  a_start_missed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step && queued_valid_r) |-> (queued_left_r >= rtime_t'(5)))
  else $error("queued train missed its start slot");

  a_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_start |-> !((gen_active_r && (gen_count_r != cur_row_len_r - 9'd1)) || mload_active_r))
  else $error("stream still busy at train start");

  a_start_mload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stream_start && cur_mload) |-> !(gen_active_r || stage1_r[0].valid || stage2_r[0].valid))
  else $error("modulus load starts while a train still reads");

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_busy)
  else $error("modulus buffer cleared while a train is in flight");

  a_ram_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_read_now |-> !(clear_busy_r || mload_wr_r))
  else $error("modulus buffer read collides with a write");

  a_read_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_banks == bank_mask(reads_now))
  else $error("registered read banks differ from the reads");

  a_ram_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_read_early |-> !clear_busy_r)
  else $error("modulus buffer read of lane 1 during the clear");
`endif

endmodule
