// =============================================================================
// ipk_mont_sched.sv : train placement and PE busy times
// =============================================================================

module ipk_mont_sched
  import ipk_pkg::mont_issue_t;
  import ipk_pkg::opaddr_t;
  import ipk_pkg::wcount_t;
  import ipk_pkg::MONT_MM;
  import ipk_pkg::MONT_MMX;
  import ipk_pkg::MONT_MUL;
  import ipk_pkg::MONT_MLOAD;
  import ipk_pkg::mont_op_e;
  import ipk_pkg::TRAIN_MAX;
  import ipk_pkg::OPMEM_BANK_W;
  import ipk_mont_pkg::*;
#(
    parameter  int unsigned NUM_PE     = 16,
    parameter  int unsigned MAX_WORDS  = 64,
    parameter  int unsigned LINK_DEPTH = 16,
    parameter  bit          THREAD     = 1'b0,
    localparam int unsigned PE_W       = $clog2(NUM_PE)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_phase,
    // Issue
    input  logic                        i_issue_valid,
    output logic                        o_issue_ready,
    input  mont_issue_t                 i_issue,
    // Modulus buffer clear
    input  logic                        i_clear,
    input  logic                        i_clear_busy,
    // Placed train, held by the feeder until its start slot
    output logic                        o_pick_valid,
    input  logic                        i_queued_valid,
    input  logic        [     PE_W-1:0] i_queued_pe,
    output rtime_t                      o_pick_start,
    output mont_issue_t                 o_pick_issue,
    output logic                        o_pick_chain,
    output logic        [TRAIN_MAX-1:0] o_pick_a_link,
    output logic                        o_pick_two,
    output logic        [     PE_W-1:0] o_pick_pe,
    output cell_t                       o_pick_pre,
    output cell_t                       o_pick_cells,
    output cell_t                       o_pick_seg_len,
    output logic        [          8:0] o_pick_row_len,
    output cell_t                       o_pick_bwords,
    output cell_t                       o_pick_mwords,
    output spacing_t                    o_pick_gaps   [NUM_PE],
    // Last row of the train that a chained train follows
    output logic                        o_chain_arm,
    output logic                        o_chain_two,
    output logic        [     PE_W-1:0] o_chain_pe,
    // Train record for the result writer
    output logic                        o_train_valid,
    output mont_train_t                 o_train,
    input  logic                        i_train_room,
    output logic                        o_busy
);

  localparam int unsigned LEAD = 6;
  localparam int unsigned WRITE_TAIL = 8;
  localparam int unsigned GAP_LIMIT = LINK_DEPTH - 1;
  localparam int unsigned GROUP_N = (NUM_PE >= 4) ? 4 : NUM_PE;
  localparam int unsigned GROUPS = NUM_PE / GROUP_N;
  // Trains of two or more operations with at most LANE_ROWS rows run on two
  // lanes, the second LANE_ROWS PEs after the first
  localparam int unsigned LANE_ROWS = NUM_PE / 2;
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
  localparam int unsigned MLOAD_GAP = 3;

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
  logic                         two_r;
  rtime_t                       first_off_r;
  rtime_t                       last_off_r;
  logic         [     PE_W-1:0] pe_next_r;
  logic         [     PE_W-1:0] pe_chain_r;
  logic         [     PE_W-1:0] pe_base;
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
  logic                         prev_two_r;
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
  logic                         arm_two_r;

  // Train sizes
  logic                         lanes_apart;
  logic                         two_calc;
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

  // ---------------------------------------------------------------------------
  // Lanes that would read one bank in one cycle
  // ---------------------------------------------------------------------------
  // Both lanes read at the same word offset in the same cycle, so operations
  // 2k and 2k + 1 meet when their registers start in one bank. The assembler
  // refuses such trains. A train that meets anyway runs on one lane, which
  // keeps its result right, and the choice follows from register numbers
  // alone. A chained train keeps the lanes of the train it follows, and it
  // reads that train's result through the memory when its own reads would
  // meet on either path.
  function automatic logic pairs_meet(opaddr_t [TRAIN_MAX-1:0] base, logic [TRAIN_MAX-1:0] reads,
                                      logic [1:0] count_m1);
    logic meet;
    meet = 1'b0;
    for (int k = 0; k < TRAIN_MAX / 2; k++) begin
      if ((2 * k + 1 <= int'(count_m1)) && reads[2*k] && reads[2*k+1]
          && (base[2*k][OPMEM_BANK_W-1:0] == base[2*k+1][OPMEM_BANK_W-1:0])) begin
        meet = 1'b1;
      end
    end
    return meet;
  endfunction

  logic    [TRAIN_MAX-1:0] square;
  opaddr_t [TRAIN_MAX-1:0] a_memory;

  always_comb begin
    for (int m = 0; m < TRAIN_MAX; m++) begin
      square[m]   = (pend_r.a_base[m] == pend_r.b_base[m]);
      a_memory[m] = square[m] ? prev_d_base_r[m] : pend_r.a_base[m];
    end
    if (pend_r.b_chain) begin
      lanes_apart = prev_two_r && !pairs_meet(pend_r.a_base, ~square, pend_r.count_m1) &&
          !pairs_meet(prev_d_base_r, '1, pend_r.count_m1) &&
          !pairs_meet(a_memory, '1, pend_r.count_m1);
    end else begin
      lanes_apart = !pairs_meet(pend_r.b_base, '1, pend_r.count_m1) &&
          !pairs_meet(pend_r.a_base, '1, pend_r.count_m1);
    end
  end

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
    cells_calc = cell_t'(pend_r.words) + cell_t'(EXTRA_CELLS);
    seg_len_calc = pre_calc + cells_calc;
    two_calc     = (pend_r.op != MONT_MLOAD) && (pend_r.op != MONT_MUL) && (pend_r.count_m1 != '0)
                && (pend_r.rows <= wcount_t'(LANE_ROWS)) && lanes_apart;
    // A row of a two-lane train holds the operations of its own lane only
    case ({
      two_calc, pend_r.count_m1
    })
      3'b0_00, 3'b1_01: row_len_calc = 9'(seg_len_calc);
      3'b0_01, 3'b1_10, 3'b1_11: row_len_calc = 9'(seg_len_calc) << 1;
      3'b0_10: row_len_calc = (9'(seg_len_calc) << 1) + 9'(seg_len_calc);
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
  // Start search
  // ---------------------------------------------------------------------------
  logic   pick_go;
  stime_t pick_time;
  stime_t best_r;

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
  logic   window_fit_r;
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
      // The feeder count holds the first free slot after the pick step, like
      // the busy time of a PE, and the start is counted before it. An MLOAD
      // reads on the port that the B words of the train before it use until
      // two slots after its last item.
      fe_term_r <= stime_t'(fe_left_r) - stime_t'(1)
                 + ((pend_r.op == MONT_MLOAD) ? stime_t'(MLOAD_GAP) : '0);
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
             && (chain_min_r >= stime_t'(CHAIN_MIN + ARM_MIN)) && (two_r == prev_two_r);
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

  assign pick_go = step && (state_r == SCH_PICK) && !i_queued_valid
                && ((pend_r.op == MONT_MLOAD) || i_train_room);

  assign o_issue_ready = (state_r == SCH_IDLE) && !i_clear_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SCH_IDLE;
      pe_next_r       <= '0;
      pe_chain_r      <= '0;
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
              fe_left_r <= rtime_t'(best_r) + rtime_t'(pend_r.words) + rtime_t'(MLOAD_GAP);
            end else begin
              fe_left_r    <= rtime_t'(best_r) + rtime_t'(row_len_r);
              write_left_r <= rtime_t'(best_r) + last_off_r + rtime_t'(1);
              pe_next_r    <= pe_base + (two_r ? PE_W'(LANE_ROWS) : PE_W'(pend_r.rows));
              pe_chain_r   <= pe_base + PE_W'(pend_r.rows);
              last_row_left_r <= rtime_t'(best_r) + tail_r;
              prev_valid_r <= 1'b1;
              if (chain_fit_r) begin
                arm_wait_r <= 1'b1;
                arm_left_r <= last_row_left_r;
                arm_pe_r   <= pe_base - PE_W'(1);
                arm_two_r  <= two_r;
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
        pe_chain_r   <= '0;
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
      prev_two_r    <= two_r;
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
        logic [PE_W-1:0] place;
        place = PE_W'(p) - i_queued_pe;
        if (two_r) begin
          place = place & PE_W'(LANE_ROWS - 1);
        end
        extra_pe_r[p] <= busy_upd_r[p] ? extra[place] : '0;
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
  assign o_chain_two = arm_two_r;
  assign o_chain_pe = arm_pe_r;

  // The busy times, turned to start at the next PE, are sampled between steps.
  // Neither the times nor the next PE change before the following step, where
  // CAND reads them.
  // A train after a two-lane train starts on the PE of its lane 1 row 0,
  // where the rows of each lane find the PEs of the other lane's rows free.
  // A chained train starts after the last row of lane 0 of the train it
  // follows, as the link requires.
  assign pe_base = pend_r.b_chain ? pe_chain_r : pe_next_r;

  // Row r of a two-lane train runs on the PEs r and r + LANE_ROWS places
  // after the next PE, in the same slots, so it waits for the later of both.
  always_ff @(posedge i_clk) begin
    if (!step) begin
      for (int r = 0; r < NUM_PE; r++) begin
        rtime_t own;
        rtime_t other;
        own   = busy_left_r[pe_base+PE_W'(r)];
        other = busy_left_r[pe_base+PE_W'(r+LANE_ROWS)];
        busy_rot_r[r] <= (two_calc && (r < LANE_ROWS) && (other > own)) ? other : own;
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
      two_r     <= two_calc;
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
        // The final subtraction writes one word per slot. On two lanes the
        // words of every operation wait for the captures of the last row.
        MONT_MMX: begin
          first_off_r <= tail_calc + rtime_t'(pre_r) + rtime_t'(1);
          if (two_r) begin
            last_off_r <= tail_calc + rtime_t'(row_len_r)
                        + (rtime_t'(pend_r.count_m1) + rtime_t'(1)) * (rtime_t'(pend_r.words) + rtime_t'(3))
                        + rtime_t'(3 + WRITE_TAIL);
          end else begin
            last_off_r <= tail_calc + rtime_t'(row_len_r) + rtime_t'(pend_r.words)
                        + rtime_t'(3 + WRITE_TAIL);
          end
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
        position = PE_W'(p) - pe_base;
        offset   = two_r ? cell_t'(position) & cell_t'(LANE_ROWS - 1) : cell_t'(position);
        last_row = offset + (((cell_t'(pend_r.rows) - cell_t'(1) - offset) >> PE_W) << PE_W);
        busy_upd_r[p] <= offset < cell_t'(pend_r.rows);
        last_pass = last_row >> PE_W;
        busy_off_r[p] <= rtime_t'(last_pass) * rtime_t'(period_r)
                       + rtime_t'(offset) * rtime_t'(spacing_r) + rtime_t'(row_len_r) - rtime_t'(1);
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Placed train
  // ---------------------------------------------------------------------------
  assign o_pick_valid   = pick_go;
  assign o_pick_start   = rtime_t'(best_r);
  assign o_pick_chain   = chain_fit_r;
  assign o_pick_pe      = pe_base;
  assign o_pick_pre     = pre_r;
  assign o_pick_cells   = cells_r;
  assign o_pick_seg_len = seg_len_r;
  assign o_pick_row_len = row_len_r;
  assign o_pick_bwords  = bwords_r;
  assign o_pick_mwords  = mwords_r;
  assign o_pick_gaps    = gaps_r;

  // An operation of a chained train takes A from the link only when it
  // squares, that is when its A and B registers are the same.
  logic [TRAIN_MAX-1:0] a_link;

  always_comb begin
    for (int m = 0; m < TRAIN_MAX; m++) begin
      a_link[m] = (pend_r.a_base[m] == pend_r.b_base[m]);
    end
  end

  assign o_pick_a_link = {TRAIN_MAX{chain_fit_r}} & a_link;
  assign o_pick_two    = two_r;

  // A chained train that missed the link reads the previous result, and A
  // from its own register where that differs from B
  always_comb begin
    o_pick_issue = pend_r;
    if (pend_r.b_chain && !chain_fit_r) begin
      o_pick_issue.b_base = prev_d_base_r;
      for (int m = 0; m < TRAIN_MAX; m++) begin
        if (a_link[m]) begin
          o_pick_issue.a_base[m] = prev_d_base_r[m];
        end
      end
    end
  end

  assign o_train_valid    = pick_go && (pend_r.op != MONT_MLOAD);
  assign o_train.op       = pend_r.op;
  assign o_train.count_m1 = pend_r.count_m1;
  assign o_train.words    = pend_r.words;
  assign o_train.rows     = pend_r.rows;
  assign o_train.d_base   = pend_r.d_base;

  assign o_busy           = (state_r != SCH_IDLE);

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

  function automatic logic chain_source_ok(logic [1:0] count_m1, opaddr_t [TRAIN_MAX-1:0] b_base);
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
      chain_source_ok(
      i_issue.count_m1, i_issue.b_base
  ))
  else $error("chained train does not take B from the result of the train before it");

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

`endif

endmodule
