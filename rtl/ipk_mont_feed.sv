// =============================================================================
// ipk_mont_feed.sv : train scheduler, row 0 feeder and modulus buffer
// =============================================================================

module ipk_mont_feed
  import ipk_pkg::mont_issue_t;
  import ipk_pkg::opaddr_t;
  import ipk_pkg::wcount_t;
  import ipk_pkg::MONT_MM;
  import ipk_pkg::MONT_MMX;
  import ipk_pkg::MONT_MUL;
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
    localparam int unsigned PE_W       = $clog2(NUM_PE)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_phase,
    // Issue
    input  logic                                 i_issue_valid,
    output logic                                 o_issue_ready,
    input  mont_issue_t                          i_issue,
    // Modulus buffer clear
    input  logic                                 i_clear,
    output logic                                 o_clear_busy,
    // Operand memory reads
    output logic        [       1:0]             o_rd_valid,
    output opaddr_t     [       1:0]             o_rd_addr,
    input  logic        [       1:0][WORD_W-1:0] i_rd_data,
    // Row 0 items
    output logic                                 o_feed_valid,
    output logic        [  PE_W-1:0]             o_feed_pe,
    output mont_ctrl_t                           o_feed_ctrl,
    output logic        [WORD_W-1:0]             o_feed_b,
    output logic        [WORD_W-1:0]             o_feed_m,
    output logic        [WORD_W-1:0]             o_feed_digit,
    output logic        [WORD_W-1:0]             o_feed_digit_next,
    output mont_chain_t                          o_feed_chain,
    // Last row of the train that a chained train follows
    output logic                                 o_chain_arm,
    output logic        [  PE_W-1:0]             o_chain_pe,
    // Train record for the result writer
    output logic                                 o_train_valid,
    output mont_train_t                          o_train,
    input  logic                                 i_train_room,
    output logic                                 o_busy
);

  localparam int unsigned MOD_AW = $clog2(MAX_WORDS + 2);
  localparam int unsigned MODBUF_W = 2 + MOD_AW;
  localparam int unsigned LEAD = 6;
  localparam int unsigned WRITE_TAIL = 8;
  localparam int unsigned GAP_LIMIT = LINK_DEPTH - 1;
  localparam int unsigned GROUP_N = (NUM_PE >= 4) ? 4 : NUM_PE;
  localparam int unsigned GROUPS = NUM_PE / GROUP_N;
  // Window of a chained train after the last row of the train before it, in
  // the scheduler's count, to which the PEs add one slot (7 to 21 slots at
  // the PE). Outside it the train reads the previous result from the operand
  // memory, DRAIN_WAIT slots after the write term of that train. The mark of
  // the last row goes out when the count to it reaches ARM_AT, so that it
  // meets the first item of the row at its PE.
  localparam int unsigned CHAIN_MIN = 6;
  localparam int unsigned CHAIN_MAX = 20;
  localparam int unsigned ARM_AT = 3;
  localparam int unsigned ARM_MIN = ARM_AT + 1;
  localparam int unsigned DRAIN_WAIT = 12;

  typedef logic [WORD_W-1:0] fword_t;
  typedef logic signed [TIME_W-1:0] stime_t;
  typedef enum logic [2:0] {
    SCH_IDLE,
    SCH_PREP,
    SCH_CAND,
    SCH_GROUP,
    SCH_PICK,
    SCH_WAIT,
    SCH_POST
  } sched_state_e;
  typedef logic [$clog2(GAP_LIMIT+1)-1:0] wait_t;

  logic step;
  assign step = (i_phase == THREAD);

  function automatic rtime_t dec(rtime_t value);
    return (value == '0) ? '0 : value - rtime_t'(1);
  endfunction

  function automatic stime_t smax(stime_t left, stime_t right);
    return (left > right) ? left : right;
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
  // Pending issue and derived sizes
  // ---------------------------------------------------------------------------
  sched_state_e                 state_r;
  mont_issue_t                  pend_r;
  cell_t                        pre_r;
  cell_t                        cells_r;
  cell_t                        seg_len_r;
  logic         [          8:0] row_len_r;
  spacing_t                     spacing_r;
  spacing_t                     gap_r;
  logic         [          8:0] period_r;
  cell_t                        bwords_r;
  cell_t                        mwords_r;
  rtime_t                       first_off_r;
  rtime_t                       last_off_r;
  logic         [     PE_W-1:0] pe_next_r;
  rtime_t                       busy_left_r     [NUM_PE];
  rtime_t                       fe_left_r;
  rtime_t                       write_left_r;
  stime_t                       cand_r          [NUM_PE];
  rtime_t                       busy_rot_r      [NUM_PE];
  stime_t                       group_r         [GROUPS];
  rtime_t                       busy_off_r      [NUM_PE];
  logic         [   NUM_PE-1:0] busy_upd_r;
  rtime_t                       tail_r;
  spacing_t                     slack_r;
  wait_t                        over_r          [NUM_PE];
  wait_t                        extra_r         [NUM_PE];
  wait_t                        extra_pe_r      [NUM_PE];
  logic                         post_train_r;
  spacing_t                     gaps_r          [NUM_PE];
  logic         [     PE_W-1:0] tail_place_r;

  // Previous train of the thread, which a chained train follows
  logic                         prev_valid_r;
  mont_op_e                     prev_op_r;
  logic         [          1:0] prev_count_r;
  wcount_t                      prev_words_r;
  wcount_t                      prev_rows_r;
  opaddr_t      [TRAIN_MAX-1:0] prev_d_base_r;
  rtime_t                       last_row_left_r;
  logic                         arm_wait_r;
  rtime_t                       arm_left_r;
  logic         [     PE_W-1:0] arm_pe_r;
  logic                         arm_r;

  // Train sizes
  cell_t                        pre_calc;
  cell_t                        cells_calc;
  cell_t                        seg_len_calc;
  logic         [          8:0] row_len_calc;
  spacing_t                     spacing_op;
  spacing_t                     spacing_fill;
  spacing_t                     spacing_calc;
  logic         [          8:0] period_calc;
  spacing_t                     gap_calc;
  spacing_t                     slack_calc;
  cell_t                        tail_row;
  rtime_t                       tail_calc;

  always_comb begin
    case (pend_r.op)
      MONT_MM: begin
        pre_calc   = cell_t'(PRE_MM);
        spacing_op = spacing_t'(SPACING_MM);
      end
      MONT_MMX: begin
        pre_calc   = cell_t'(PRE_MMX);
        spacing_op = spacing_t'(SPACING_MMX);
      end
      default: begin
        pre_calc   = cell_t'(PRE_MUL);
        spacing_op = spacing_t'(SPACING_MUL);
      end
    endcase
    cells_calc   = cell_t'(pend_r.words) + cell_t'(EXTRA_CELLS);
    seg_len_calc = pre_calc + cells_calc;
    case (pend_r.count_m1)
      2'd0:    row_len_calc = 9'(seg_len_calc);
      2'd1:    row_len_calc = 9'(seg_len_calc) << 1;
      2'd2:    row_len_calc = (9'(seg_len_calc) << 1) + 9'(seg_len_calc);
      default: row_len_calc = 9'(seg_len_calc) << 2;
    endcase
    // Least spacing that keeps the wait of a row that wraps onto a PE still
    // busy with the row NUM_PE places before within the PE queues
    spacing_fill = spacing_t'(LINK_DEPTH - 1);
    for (int d = LINK_DEPTH - 2; d >= 1; d--) begin
      if (int'(row_len_calc) <= (NUM_PE - 1) * d + GAP_LIMIT) begin
        spacing_fill = spacing_t'(d);
      end
    end
    spacing_calc = (spacing_fill > spacing_op) ? spacing_fill : spacing_op;
    period_calc  = 9'(spacing_calc) << PE_W;
    if (row_len_calc > period_calc) begin
      period_calc = row_len_calc;
    end
    // How far a row of the first pass may wait for its PE. The wait stays in
    // the PE queues, and it never pushes a row past the wrap of the ring.
    slack_calc = spacing_t'(GAP_LIMIT) - spacing_calc;
    if ((pend_r.rows > wcount_t'(NUM_PE))
        && ((period_calc - (9'(spacing_calc) << PE_W)) < 9'(slack_calc))) begin
      slack_calc = spacing_t'(period_calc - (9'(spacing_calc) << PE_W));
    end
  end

  assign gap_calc = spacing_t'(period_r - 9'(spacing_r) * 9'(NUM_PE - 1));

  // Start of the last row, relative to the train start. Rows of one pass over
  // the ring are spacing_r apart, and each pass starts period_r after the
  // previous one.
  cell_t tail_pass;
  cell_t tail_place;

  assign tail_row = cell_t'(pend_r.rows) - cell_t'(1);
  assign tail_pass = tail_row >> PE_W;
  assign tail_place = tail_row & cell_t'(NUM_PE - 1);
  assign tail_calc  = rtime_t'(tail_pass) * rtime_t'(period_r)
                    + rtime_t'(tail_place) * rtime_t'(spacing_r);

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  logic queued_valid_r;
  logic queued_chain_r;
  logic [TRAIN_MAX-1:0] queued_a_link_r;
  mont_issue_t queued_issue_r;
  rtime_t queued_left_r;
  logic [PE_W-1:0] queued_pe_r;
  cell_t queued_pre_r;
  cell_t queued_cells_r;
  cell_t queued_seg_len_r;
  logic [8:0] queued_row_len_r;
  cell_t queued_bwords_r;
  cell_t queued_mwords_r;

  logic pick_go;
  stime_t pick_time;
  stime_t best_r;
  logic stream_start;

  // Earliest start, in two registered halves. Every term counts down by one
  // per step, so the PE candidates are reduced to group maxima, and the feeder
  // and writer terms registered beside them, in the cycle after CAND. From
  // then on they only count down, and they meet LEAD in the cycle before each
  // PICK step. A saturated feeder or writer count differs from its term only
  // below LEAD.
  stime_t fe_term_r;
  stime_t write_term_r;
  stime_t chain_min_r;
  stime_t chain_max;
  logic window_fit_r;
  stime_t drain_term_r;

  assign chain_max = stime_t'(last_row_left_r) + stime_t'(CHAIN_MAX);

  always_ff @(posedge i_clk) begin
    if (!step && (state_r == SCH_GROUP)) begin
      for (int g = 0; g < GROUPS; g++) begin
        stime_t top;
        top = stime_t'(LEAD);
        if (pend_r.op != MONT_MLOAD) begin
          for (int i = 0; i < GROUP_N; i++) begin
            top = smax(top, cand_r[g*GROUP_N+i]);
          end
        end
        group_r[g] <= top;
      end
      fe_term_r <= stime_t'(fe_left_r);
      write_term_r <= (pend_r.op == MONT_MLOAD) ? stime_t'(LEAD)
                    : stime_t'(write_left_r) - stime_t'(first_off_r);
      chain_min_r <= stime_t'(last_row_left_r) + stime_t'(CHAIN_MIN);
      drain_term_r <= stime_t'(write_left_r) + stime_t'(DRAIN_WAIT);
      // Every term counts down at the same rate as the window, so whether it
      // fits the window is settled here, term by term
      window_fit_r <= (stime_t'(fe_left_r) <= chain_max)
                   && ((stime_t'(write_left_r) - stime_t'(first_off_r)) <= chain_max);
      for (int r = 0; r < NUM_PE; r++) begin
        if (cand_r[r] > chain_max) begin
          window_fit_r <= 1'b0;
        end
      end
    end else if (step && ((state_r == SCH_GROUP) || (state_r == SCH_PICK))) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_r[g] <= group_r[g] - stime_t'(1);
      end
      fe_term_r    <= fe_term_r - stime_t'(1);
      write_term_r <= write_term_r - stime_t'(1);
      chain_min_r  <= chain_min_r - stime_t'(1);
      drain_term_r <= drain_term_r - stime_t'(1);
    end
  end

  // A chained train takes the link only if every other term lets it start
  // inside the window after the last row of the train before it, and that row
  // has not yet started.
  logic   chain_fit;
  logic   chain_fit_r;
  stime_t chain_term;

  always_comb begin
    chain_fit = pend_r.b_chain && prev_valid_r && (prev_op_r == MONT_MM) && window_fit_r
             && (chain_min_r >= stime_t'(CHAIN_MIN + ARM_MIN));
    if (!pend_r.b_chain) begin
      chain_term = stime_t'(LEAD);
    end else if (chain_fit) begin
      chain_term = chain_min_r;
    end else begin
      chain_term = drain_term_r;
    end
    pick_time = smax(smax(stime_t'(LEAD), chain_term), smax(fe_term_r, write_term_r));
    for (int g = 0; g < GROUPS; g++) begin
      pick_time = smax(pick_time, group_r[g]);
    end
  end

  // The start is settled in the cycle between two steps, so that the step
  // only adds to it. No counter moves in that cycle.
  always_ff @(posedge i_clk) begin
    if (!step) begin
      best_r      <= pick_time;
      chain_fit_r <= chain_fit;
    end
  end

  assign pick_go = step && (state_r == SCH_PICK) && !queued_valid_r
                && ((pend_r.op == MONT_MLOAD) || i_train_room);

  assign o_issue_ready = (state_r == SCH_IDLE) && !clear_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SCH_IDLE;
      pe_next_r       <= '0;
      fe_left_r       <= '0;
      write_left_r    <= '0;
      prev_valid_r    <= 1'b0;
      last_row_left_r <= '0;
      arm_wait_r      <= 1'b0;
      arm_left_r      <= '0;
      arm_r           <= 1'b0;
      for (int p = 0; p < NUM_PE; p++) begin
        busy_left_r[p] <= '0;
      end
    end else begin
      if (step) begin
        fe_left_r       <= dec(fe_left_r);
        write_left_r    <= dec(write_left_r);
        last_row_left_r <= dec(last_row_left_r);
        arm_left_r      <= dec(arm_left_r);
        arm_r           <= arm_wait_r && (arm_left_r == rtime_t'(ARM_AT));
        if (arm_left_r == rtime_t'(ARM_AT)) begin
          arm_wait_r <= 1'b0;
        end
        for (int p = 0; p < NUM_PE; p++) begin
          busy_left_r[p] <= dec(busy_left_r[p]);
        end
      end
      case (state_r)
        SCH_IDLE: begin
          if (i_issue_valid && o_issue_ready) begin
            state_r <= SCH_PREP;
          end
        end
        SCH_PREP: begin
          state_r <= SCH_CAND;
        end
        SCH_CAND: begin
          if (step) begin
            state_r <= SCH_GROUP;
          end
        end
        SCH_GROUP: begin
          if (step) begin
            state_r <= SCH_PICK;
          end
        end
        SCH_WAIT: begin
          state_r <= SCH_POST;
        end
        // The waits of the first pass move the busy times, the last row and
        // the last write of the train, in the step after they are known
        SCH_POST: begin
          state_r <= SCH_IDLE;
          if (post_train_r) begin
            write_left_r    <= dec(write_left_r) + rtime_t'(extra_r[tail_place_r]);
            last_row_left_r <= dec(last_row_left_r) + rtime_t'(extra_r[tail_place_r]);
            for (int p = 0; p < NUM_PE; p++) begin
              busy_left_r[p] <= dec(busy_left_r[p]) + rtime_t'(extra_pe_r[p]);
            end
          end
        end
        SCH_PICK: begin
          if (pick_go) begin
            state_r <= SCH_WAIT;
            if (pend_r.op == MONT_MLOAD) begin
              fe_left_r <= rtime_t'(best_r) + rtime_t'(pend_r.words) + rtime_t'(3);
            end else begin
              fe_left_r    <= rtime_t'(best_r) + rtime_t'(row_len_r) + rtime_t'(3);
              write_left_r <= rtime_t'(best_r) + last_off_r + rtime_t'(1);
              pe_next_r    <= pe_next_r + PE_W'(pend_r.rows);
              last_row_left_r <= rtime_t'(best_r) + tail_r;
              prev_valid_r <= 1'b1;
              if (chain_fit_r) begin
                arm_wait_r <= 1'b1;
                arm_left_r <= last_row_left_r;
                arm_pe_r   <= pe_next_r - PE_W'(1);
              end
              for (int p = 0; p < NUM_PE; p++) begin
                if (busy_upd_r[p]) begin
                  busy_left_r[p] <= rtime_t'(best_r) + busy_off_r[p];
                end
              end
            end
          end
        end
        default: state_r <= SCH_IDLE;
      endcase

      // Every job starts its first train on PE 0, so its timing does not depend
      // on where the thread's previous job left the ring.
      if (i_clear) begin
        pe_next_r    <= '0;
        prev_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go && (pend_r.op != MONT_MLOAD)) begin
      prev_op_r     <= pend_r.op;
      prev_count_r  <= pend_r.count_m1;
      prev_words_r  <= pend_r.words;
      prev_rows_r   <= pend_r.rows;
      prev_d_base_r <= pend_r.d_base;
    end
  end

  // Wait of each row of the first pass beyond the spacing, once the start is
  // known. A row waits for its own PE and for the row before it, so the wait
  // is the running maximum of what each PE alone asks, taken in four levels.
  wait_t extra[NUM_PE];

  always_comb begin
    for (int r = 0; r < NUM_PE; r++) begin
      extra[r] = over_r[r];
    end
    for (int level = 1; level < NUM_PE; level = level * 2) begin
      for (int r = NUM_PE - 1; r >= level; r--) begin
        if (extra[r-level] > extra[r]) begin
          extra[r] = extra[r-level];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go) begin
      post_train_r <= pend_r.op != MONT_MLOAD;
      for (int r = 0; r < NUM_PE; r++) begin
        stime_t over;
        over = cand_r[r] + stime_t'(slack_r) - best_r;
        if ((r != 0) && (cell_t'(r) < cell_t'(pend_r.rows)) && (over > 0)) begin
          over_r[r] <= wait_t'(over);
        end else begin
          over_r[r] <= '0;
        end
      end
    end
    if (state_r == SCH_WAIT) begin
      for (int r = 0; r < NUM_PE; r++) begin
        extra_r[r] <= extra[r];
      end
      for (int p = 0; p < NUM_PE; p++) begin
        extra_pe_r[p] <= busy_upd_r[p] ? extra[PE_W'(p)-queued_pe_r] : '0;
      end
    end
  end

  // Gap of each row behind the row before it, by place in the pass. A row
  // that wraps onto the ring takes the wait of the last row of the pass out
  // of its gap.
  always_ff @(posedge i_clk) begin
    if (state_r == SCH_WAIT) begin
      for (int r = 0; r < NUM_PE; r++) begin
        if (r == 0) begin
          gaps_r[r] <= gap_r - spacing_t'(extra[NUM_PE-1]);
        end else begin
          gaps_r[r] <= spacing_r + spacing_t'(extra[r]) - spacing_t'(extra[r-1]);
        end
      end
    end
  end

  assign o_chain_arm = arm_r;
  assign o_chain_pe  = arm_pe_r;

  // The busy times, turned to start at the next PE, are sampled between steps.
  // Neither the times nor the next PE change before the following step, where
  // CAND reads them.
  always_ff @(posedge i_clk) begin
    if (!step) begin
      for (int r = 0; r < NUM_PE; r++) begin
        busy_rot_r[r] <= busy_left_r[pe_next_r+PE_W'(r)];
      end
    end
  end

  // Sizes in the cycle after the issue, then write offsets, candidate start
  // times and the busy time of every PE at the next step, so that no multiply
  // follows the spacing in one cycle. A PE keeps the busy time of the last row
  // of the train it holds.
  always_ff @(posedge i_clk) begin
    if ((state_r == SCH_IDLE) && i_issue_valid && o_issue_ready) begin
      pend_r <= i_issue;
    end
    if (state_r == SCH_PREP) begin
      pre_r     <= pre_calc;
      cells_r   <= cells_calc;
      seg_len_r <= seg_len_calc;
      row_len_r <= row_len_calc;
      spacing_r <= spacing_calc;
      period_r  <= period_calc;
      slack_r   <= slack_calc;
      case (pend_r.op)
        MONT_MM: begin
          bwords_r <= cell_t'(pend_r.words) + cell_t'(3);
          mwords_r <= cell_t'(pend_r.words) + cell_t'(2);
        end
        MONT_MMX: begin
          bwords_r <= cell_t'(pend_r.words);
          mwords_r <= cell_t'(pend_r.words);
        end
        default: begin
          bwords_r <= cell_t'(pend_r.words);
          mwords_r <= '0;
        end
      endcase
    end
    if (step && ((state_r == SCH_GROUP) || (state_r == SCH_PICK))) begin
      for (int r = 0; r < NUM_PE; r++) begin
        cand_r[r] <= cand_r[r] - stime_t'(1);
      end
    end
    if ((state_r == SCH_CAND) && step) begin
      gap_r <= gap_calc;
      tail_r <= tail_calc;
      tail_place_r <= PE_W'(tail_place);
      case (pend_r.op)
        MONT_MM: begin
          first_off_r <= tail_calc + rtime_t'(pre_r) + rtime_t'(1);
          last_off_r  <= tail_calc + rtime_t'(row_len_r) - rtime_t'(1);
        end
        MONT_MMX: begin
          first_off_r <= tail_calc + rtime_t'(pre_r) + rtime_t'(1);
          last_off_r  <= tail_calc + rtime_t'(row_len_r) + rtime_t'(pend_r.words)
                       + rtime_t'(3 + WRITE_TAIL);
        end
        default: begin
          first_off_r <= '0;
          last_off_r  <= tail_calc + rtime_t'(row_len_r) + rtime_t'(pend_r.rows)
                       + rtime_t'(3 + WRITE_TAIL);
        end
      endcase
      for (int r = 0; r < NUM_PE; r++) begin
        // Row 0 of a chained train pops its queue at the issue stage, so it
        // also waits for the last pop of the row before it on the PE.
        if ((r == 0) && pend_r.b_chain) begin
          cand_r[r] <= stime_t'(busy_rot_r[r]);
        end else if (r == 0) begin
          cand_r[r] <= stime_t'(busy_rot_r[r]) - stime_t'(1);
        end else if (cell_t'(r) < cell_t'(pend_r.rows)) begin
          cand_r[r] <= stime_t'(busy_rot_r[r]) - stime_t'(r * int'(spacing_r)) - stime_t'(1)
                     - stime_t'(slack_r);
        end else begin
          cand_r[r] <= '0;
        end
      end
      for (int p = 0; p < NUM_PE; p++) begin
        logic  [PE_W-1:0] position;
        cell_t            offset;
        cell_t            last_row;
        cell_t            last_pass;
        position = PE_W'(p) - pe_next_r;
        offset   = cell_t'(position);
        last_row = offset + (((cell_t'(pend_r.rows) - cell_t'(1) - offset) >> PE_W) << PE_W);
        busy_upd_r[p] <= offset < cell_t'(pend_r.rows);
        last_pass = last_row >> PE_W;
        busy_off_r[p] <= rtime_t'(last_pass) * rtime_t'(period_r)
                       + rtime_t'(offset) * rtime_t'(spacing_r) + rtime_t'(row_len_r) - rtime_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queued train, waiting for its start slot
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_valid_r <= 1'b0;
      queued_left_r  <= '0;
    end else if (pick_go) begin
      queued_valid_r <= 1'b1;
      queued_left_r  <= rtime_t'(best_r) - rtime_t'(1);
    end else begin
      if (step) begin
        queued_left_r <= dec(queued_left_r);
      end
      if (stream_start) begin
        queued_valid_r <= 1'b0;
      end
    end
  end

  // An operation of a chained train takes A from the link only when it
  // squares, that is when its A and B registers are the same.
  logic [TRAIN_MAX-1:0] a_link;

  always_comb begin
    for (int m = 0; m < TRAIN_MAX; m++) begin
      a_link[m] = (pend_r.a_base[m] == pend_r.b_base[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go) begin
      queued_issue_r <= pend_r;
      queued_chain_r <= chain_fit_r;
      for (int m = 0; m < TRAIN_MAX; m++) begin
        queued_a_link_r[m] <= chain_fit_r && a_link[m];
      end
      // A chained train that missed the link reads the previous result, and
      // A from its own register where that differs from B
      if (pend_r.b_chain && !chain_fit_r) begin
        queued_issue_r.b_base <= prev_d_base_r;
        for (int m = 0; m < TRAIN_MAX; m++) begin
          if (a_link[m]) begin
            queued_issue_r.a_base[m] <= prev_d_base_r[m];
          end
        end
      end
      queued_pe_r      <= pe_next_r;
      queued_pre_r     <= pre_r;
      queued_cells_r   <= cells_r;
      queued_seg_len_r <= seg_len_r;
      queued_row_len_r <= row_len_r;
      queued_bwords_r  <= bwords_r;
      queued_mwords_r  <= mwords_r;
    end
  end

  assign o_train_valid    = pick_go && (pend_r.op != MONT_MLOAD);
  assign o_train.op       = pend_r.op;
  assign o_train.count_m1 = pend_r.count_m1;
  assign o_train.words    = pend_r.words;
  assign o_train.rows     = pend_r.rows;
  assign o_train.d_base   = pend_r.d_base;

  // The stream generator takes its first step one slot after the start, four
  // slots ahead of the first item at the PE.
  assign stream_start     = step && queued_valid_r && (queued_left_r == rtime_t'(5));

  // ---------------------------------------------------------------------------
  // Row 0 stream
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [SEG_W-1:0]  seg;
    logic [1:0]        mod_sel;
    cell_t             pos;
    logic              pre;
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
  mont_issue_t              cur_issue_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                     cur_chain_r;
  logic        [TRAIN_MAX-1:0] cur_a_link_r;
  logic        [  PE_W-1:0] cur_pe_r;
  cell_t                    cur_pre_r;
  cell_t                    cur_cells_r;
  cell_t                    cur_seg_len_r;
  logic        [       8:0] cur_row_len_r;
  spacing_t                 cur_gaps_r      [NUM_PE];
  cell_t                    cur_bwords_r;
  cell_t                    cur_mwords_r;
  logic                     gen_active_r;
  logic        [       8:0] gen_count_r;
  logic        [ SEG_W-1:0] gen_seg_r;
  cell_t                    gen_pos_r;
  stage_t                   stage_gen;
  stage_t                   stage1_r;
  stage_t                   stage2_r;
  // The last stage only needs the item position, not the read requests
  // verilator lint_off UNUSEDSIGNAL
  stage_t                   stage3_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                     mload_active_r;
  cell_t                    mload_count_r;
  logic                     mload_wr_r;
  logic        [MOD_AW-1:0] mload_wr_word_r;
  logic                     cur_mload;

  assign cur_mload = (queued_issue_r.op == MONT_MLOAD);

  always_comb begin
    cell_t cell_index;
    cell_index = gen_pos_r - cur_pre_r;
    stage_gen.valid = gen_active_r;
    stage_gen.seg = gen_seg_r;
    stage_gen.mod_sel = cur_issue_r.mod_sel[gen_seg_r];
    stage_gen.pos = gen_pos_r;
    stage_gen.pre = gen_pos_r < cur_pre_r;
    stage_gen.seg_end = gen_pos_r == (cur_seg_len_r - cell_t'(1));
    stage_gen.b_read = stage_gen.pre || (cell_index < cur_bwords_r);
    stage_gen.digit = gen_pos_r < cell_t'(cur_issue_r.rows);
    stage_gen.next = (gen_pos_r + cell_t'(1)) < cell_t'(cur_issue_r.rows);
    stage_gen.gap = (gen_seg_r == '0) ? cur_gaps_r[PE_W'(gen_pos_r+cell_t'(1))] : '0;
    stage_gen.b_addr = cur_issue_r.b_base[gen_seg_r] + (stage_gen.pre ? '0 : opaddr_t'(cell_index));
    stage_gen.m_read = !stage_gen.pre && (cell_index < cur_mwords_r);
    stage_gen.m_word = MOD_AW'(cell_index);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r   <= 1'b0;
      gen_count_r    <= '0;
      gen_seg_r      <= '0;
      gen_pos_r      <= '0;
      stage1_r       <= '0;
      stage2_r       <= '0;
      stage3_r       <= '0;
      mload_active_r <= 1'b0;
      mload_count_r  <= '0;
      mload_wr_r     <= 1'b0;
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
        if (stage_gen.seg_end) begin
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
      if (stream_start && cur_mload) begin
        mload_active_r <= 1'b1;
        mload_count_r  <= '0;
      end else if (mload_active_r) begin
        mload_count_r <= mload_count_r + cell_t'(1);
        if (mload_count_r == cell_t'(cur_issue_r.words) - cell_t'(1)) begin
          mload_active_r <= 1'b0;
        end
      end
    end
  end

  // The first stream step reads the parameters straight from the queued train
  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      cur_issue_r   <= queued_issue_r;
      cur_chain_r   <= queued_chain_r;
      cur_a_link_r  <= queued_a_link_r;
      cur_pe_r      <= queued_pe_r;
      cur_pre_r     <= queued_pre_r;
      cur_cells_r   <= queued_cells_r;
      cur_seg_len_r <= queued_seg_len_r;
      cur_row_len_r <= queued_row_len_r;
      cur_gaps_r    <= gaps_r;
      cur_bwords_r  <= queued_bwords_r;
      cur_mwords_r  <= queued_mwords_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Digit reads, one cycle after the step, two slots ahead of use
  // ---------------------------------------------------------------------------
  logic    digit_req_r;
  logic    digit_real_r;
  opaddr_t digit_addr_r;
  logic    digit_d1_r;
  logic    digit_d1_real_r;
  logic    digit_d2_r;
  logic    digit_d2_real_r;
  fword_t  digit_new_r;
  fword_t  digit_old_r;
  logic    n0_req_r;
  logic    n0_d1_r;
  logic    n0_d2_r;
  fword_t  n0_r[4];
  logic [1:0] n0_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      digit_req_r     <= 1'b0;
      digit_real_r    <= 1'b0;
      digit_d1_r      <= 1'b0;
      digit_d1_real_r <= 1'b0;
      digit_d2_r      <= 1'b0;
      digit_d2_real_r <= 1'b0;
      n0_req_r        <= 1'b0;
      n0_d1_r         <= 1'b0;
      n0_d2_r         <= 1'b0;
    end else begin
      digit_req_r     <= step && stage_gen.valid;
      digit_real_r    <= step && stage_gen.valid && stage_gen.digit && !cur_a_link_r[gen_seg_r];
      digit_d1_r      <= digit_req_r;
      digit_d1_real_r <= digit_real_r;
      digit_d2_r      <= digit_d1_r;
      digit_d2_real_r <= digit_d1_real_r;
      n0_req_r        <= stream_start && cur_mload;
      n0_d1_r         <= n0_req_r;
      n0_d2_r         <= n0_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    digit_addr_r <= cur_issue_r.a_base[gen_seg_r] + opaddr_t'(gen_pos_r);
    if (digit_d2_r) begin
      digit_new_r <= digit_d2_real_r ? i_rd_data[1] : '0;
    end
    if (step) begin
      digit_old_r <= digit_new_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Modulus buffer
  // ---------------------------------------------------------------------------
  logic                  ram_en;
  logic                  ram_we;
  logic   [MODBUF_W-1:0] ram_addr;
  fword_t                ram_wdata;
  fword_t                ram_rdata;
  logic   [         1:0] mload_sel;
  logic                  m_read_now;

  assign mload_sel  = cur_issue_r.mod_sel[0];
  assign m_read_now = step && stage2_r.valid && stage2_r.m_read;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {stage2_r.mod_sel, stage2_r.m_word};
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
  always_comb begin
    o_rd_valid = '0;
    o_rd_addr  = '0;
    if (step && stage2_r.valid && stage2_r.b_read && !cur_chain_r) begin
      o_rd_valid[0] = 1'b1;
      o_rd_addr[0]  = stage2_r.b_addr;
    end else if (step && mload_active_r) begin
      o_rd_valid[0] = 1'b1;
      o_rd_addr[0]  = cur_issue_r.a_base[0] + opaddr_t'(mload_count_r);
    end
    if (digit_real_r) begin
      o_rd_valid[1] = 1'b1;
      o_rd_addr[1]  = digit_addr_r;
    end else if (n0_req_r) begin
      o_rd_valid[1] = 1'b1;
      o_rd_addr[1]  = cur_issue_r.b_base[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Item bus
  // ---------------------------------------------------------------------------
  logic   b_from_mem_r;
  logic   m_from_ram_r;
  fword_t n0_item_r;

  // The n0' word of the item's entry is picked a slot early, which keeps the
  // entry select out of the path into the item bus.
  always_ff @(posedge i_clk) begin
    if (step) begin
      b_from_mem_r <= stage2_r.valid && stage2_r.b_read;
      m_from_ram_r <= stage2_r.valid && stage2_r.m_read;
      n0_item_r    <= n0_r[stage2_r.mod_sel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_feed_valid <= 1'b0;
      o_feed_chain <= '0;
    end else if (step) begin
      o_feed_valid        <= stage3_r.valid;
      o_feed_chain.take   <= stage3_r.valid && cur_chain_r;
      o_feed_chain.a_link <= stage3_r.valid && cur_a_link_r[stage3_r.seg];
      o_feed_chain.b_head <= stage3_r.pre;
      o_feed_chain.b_prev <= !stage3_r.pre && stage3_r.b_read;
      o_feed_chain.next   <= stage3_r.next && !stage3_r.seg_end;
      o_feed_chain.pop    <= stage3_r.digit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      o_feed_pe <= cur_pe_r;
      o_feed_ctrl.op <= cur_issue_r.op;
      o_feed_ctrl.seg <= stage3_r.seg;
      o_feed_ctrl.pre <= stage3_r.pre;
      o_feed_ctrl.idx <= stage3_r.pre ? stage3_r.pos : stage3_r.pos - cur_pre_r;
      o_feed_ctrl.row <= '0;
      o_feed_ctrl.last_row <= cell_t'(cur_issue_r.rows) - cell_t'(1);
      o_feed_ctrl.cells_m1 <= cur_cells_r - cell_t'(1);
      o_feed_ctrl.gap <= stage3_r.gap;
      o_feed_b <= b_from_mem_r ? i_rd_data[0] : '0;
      o_feed_m <= stage3_r.pre ? n0_item_r : (m_from_ram_r ? ram_rdata : '0);
      o_feed_digit <= digit_old_r;
      o_feed_digit_next <= stage3_r.seg_end ? '0 : digit_new_r;
    end
  end

  assign o_busy = (state_r != SCH_IDLE) || queued_valid_r || gen_active_r || stage1_r.valid
               || stage2_r.valid || stage3_r.valid || mload_active_r || mload_wr_r || n0_req_r
               || n0_d1_r || n0_d2_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_chain_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_valid && o_issue_ready && i_issue.b_chain) |->
      ((i_issue.op == MONT_MM) && prev_valid_r && (prev_op_r == MONT_MM)))
  else $error("chained train is not an MM train after an MM train");

  a_chain_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_valid && o_issue_ready && i_issue.b_chain) |->
      ((i_issue.count_m1 == prev_count_r) && (i_issue.words == prev_words_r)
      && (i_issue.rows == prev_rows_r)))
  else $error("chained train differs in count, words or rows from the train before it");

  function automatic logic chain_source_ok(logic [1:0] count_m1,
                                           opaddr_t [TRAIN_MAX-1:0] b_base);
    for (int m = 0; m < TRAIN_MAX; m++) begin
      if ((m <= int'(count_m1)) && (b_base[m] != prev_d_base_r[m])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_chain_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_valid && o_issue_ready && i_issue.b_chain) |->
      chain_source_ok(i_issue.count_m1, i_issue.b_base))
  else $error("chained train does not take B from the result of the train before it");

  a_chain_a_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step && stage3_r.valid && cur_a_link_r[stage3_r.seg]) |->
      (cur_chain_r && (cur_issue_r.a_base[stage3_r.seg] == cur_issue_r.b_base[stage3_r.seg])))
  else $error("A taken from the link for an operation whose A is not its B");

  a_chain_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_go && chain_fit_r) |-> !arm_wait_r)
  else $error("two chain marks pending");

  a_issue_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_valid && o_issue_ready) |->
      ((i_issue.words >= wcount_t'(1)) && (i_issue.words <= wcount_t'(MAX_WORDS + 2))))
  else $error("word count out of range");

  a_issue_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_valid && o_issue_ready && (i_issue.op != MONT_MLOAD)) |->
      ((i_issue.rows >= wcount_t'(1)) && (i_issue.rows <= i_issue.words + wcount_t'(EXTRA_CELLS))))
  else $error("row count out of range");

  a_issue_mul :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_valid && o_issue_ready && (i_issue.op == MONT_MUL)) |-> (i_issue.count_m1 == '0))
  else $error("MUL trains carry one operation");

  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SCH_GROUP) |-> ((int'(spacing_r) < LINK_DEPTH) && (int'(gap_r) <= GAP_LIMIT)))
  else $error("row spacing exceeds the link queue");

  a_start_missed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step && queued_valid_r) |-> (queued_left_r >= rtime_t'(5)))
  else $error("queued train missed its start slot");

  a_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_start |-> !(gen_active_r || mload_active_r || stage1_r.valid))
  else $error("stream still busy at train start");

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_busy)
  else $error("modulus buffer cleared while a train is in flight");

  a_ram_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_read_now |-> !(clear_busy_r || mload_wr_r))
  else $error("modulus buffer read collides with a write");
`endif

endmodule
