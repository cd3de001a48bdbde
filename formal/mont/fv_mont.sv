// =============================================================================
// fv_mont.sv : Montgomery array against its row recurrence
// =============================================================================

module fv_mont
  import ipk_pkg::*;
#(
    parameter  int unsigned FV_WORD_W = 8,
    parameter  int unsigned FV_NUM_PE = 2,
    parameter  int unsigned FV_WORDS  = 2,
    parameter  int unsigned FV_ROWS   = 2,
    parameter  bit          FV_MMX    = 1'b1,
    parameter  int unsigned FV_BOUND  = 220,
    parameter  int unsigned FV_LANES  = 1,
    localparam int unsigned W         = FV_WORD_W,
    localparam int unsigned REG       = FV_WORDS + 3,
    localparam int unsigned MW        = FV_WORDS + 2
) (
    input logic                  i_clk,
    input logic                  i_restart,
    input logic [FV_WORDS*W-1:0] i_n,
    input logic [       2*W-1:0] i_n0,
    input logic [     REG*W-1:0] i_a,
    input logic [     REG*W-1:0] i_b
);

  localparam int unsigned X_BITS = W * (FV_WORDS + 2) + W / 4;
  localparam int unsigned R_BITS = W * FV_ROWS;
  localparam int unsigned MM_BITS = W * (FV_WORDS + 1) + W / 2;
  localparam int unsigned CELLS = FV_WORDS + 4;
  localparam opaddr_t MOD_BASE = 12'h000;
  localparam opaddr_t N0_BASE = 12'h010;
  localparam opaddr_t A_BASE = 12'h020;
  localparam opaddr_t B_BASE = 12'h040;
  localparam opaddr_t D_BASE = 12'h060;
  // Operation 1 of a two-lane train reads copies of A and B in other banks
  localparam opaddr_t A1_BASE = 12'h081;
  localparam opaddr_t B1_BASE = 12'h0a1;
  localparam opaddr_t D1_BASE = 12'h0c1;

  typedef logic [W-1:0] fword_t;
  typedef logic [W+2:0] fcell_t;
  typedef logic [2*W-1:0] fprod_t;

  // ---------------------------------------------------------------------------
  // Operands, taken in the first cycle
  // ---------------------------------------------------------------------------
  logic [           7:0] cycle_r = '0;
  logic [FV_WORDS*W-1:0] n_r;
  logic [       2*W-1:0] n0_r;
  logic [     REG*W-1:0] a_r;
  logic [     REG*W-1:0] b_r;
  logic [      MW*W-1:0] nhat_r;
  logic [      MW*W-1:0] m_r;
  logic                  rst_n;

  // A restart lets the simulation run several operand sets on one instance
  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      cycle_r <= '0;
    end else if (cycle_r != 8'hff) begin
      cycle_r <= cycle_r + 8'd1;
    end
    if (cycle_r == '0) begin
      n_r    <= i_n;
      n0_r   <= i_n0;
      a_r    <= i_a;
      b_r    <= i_b;
      nhat_r <= (MW * W)'(i_n0) * (MW * W)'(i_n);
      m_r    <= FV_MMX ? (MW * W)'(i_n) : (MW * W)'(i_n0) * (MW * W)'(i_n);
    end
  end

  assign rst_n = (cycle_r > 8'd1);

  // ---------------------------------------------------------------------------
  // Array, thread 0 only
  // ---------------------------------------------------------------------------
  logic        [NUM_THREADS-1:0]               issue_valid;
  logic        [NUM_THREADS-1:0]               issue_ready;
  mont_issue_t [NUM_THREADS-1:0]               issue;
  logic        [NUM_THREADS-1:0]               idle;
  logic        [NUM_THREADS-1:0][  1:0]        rd_valid;
  opaddr_t     [NUM_THREADS-1:0][  1:0]        rd_addr;
  logic        [NUM_THREADS-1:0][  1:0][W-1:0] rd_data;
  logic        [NUM_THREADS-1:0]               wr_valid;
  opaddr_t     [NUM_THREADS-1:0]               wr_addr;
  logic        [NUM_THREADS-1:0][W-1:0]        wr_data;
  logic        [NUM_THREADS-1:0]               clear_busy;

  ipk_mont_array #(
      .WORD_W    (W),
      .NUM_PE    (FV_NUM_PE),
      .MAX_WORDS (FV_WORDS),
      .LINK_DEPTH(16)
  ) u_array (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_issue_valid(issue_valid),
      .o_issue_ready(issue_ready),
      .i_issue      (issue),
      .o_idle       (idle),
      .o_src_done   (),
      .o_rd_valid   (rd_valid),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .o_wr_valid   (wr_valid),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .i_lane_valid ('0),
      .i_lane_addr  ('0),
      .i_clear      ('0),
      .o_clear_busy (clear_busy),
      .o_wq_overflow()
  );

  // ---------------------------------------------------------------------------
  // Operand memory of thread 0
  // ---------------------------------------------------------------------------
  function automatic fword_t mem_word(opaddr_t addr);
    int offset;
    offset = int'(addr);
    if (offset < int'(MW)) begin
      return m_r[offset*W+:W];
    end
    if (addr == N0_BASE) begin
      return n0_r[W-1:0];
    end
    offset = int'(addr) - int'(A_BASE);
    if (offset >= 0 && offset < int'(REG)) begin
      return a_r[offset*W+:W];
    end
    offset = int'(addr) - int'(B_BASE);
    if (offset >= 0 && offset < int'(REG)) begin
      return b_r[offset*W+:W];
    end
    offset = int'(addr) - int'(A1_BASE);
    if (offset >= 0 && offset < int'(REG)) begin
      return a_r[offset*W+:W];
    end
    offset = int'(addr) - int'(B1_BASE);
    if (offset >= 0 && offset < int'(REG)) begin
      return b_r[offset*W+:W];
    end
    return '0;
  endfunction

  fword_t rd_stage_r[  2];
  fword_t result_r  [REG];
  logic   write_hit;
  int     write_index;
  logic   write_lane;
  int     write_offset;

  // Words of operation 1 are checked against the same reference
  assign write_lane   = (FV_LANES > 1) && (wr_addr[0] >= D1_BASE);
  assign write_offset = int'(wr_addr[0]) - int'(write_lane ? D1_BASE : D_BASE);
  assign write_index  = write_offset;
  assign write_hit    = wr_valid[0] && write_index >= 0 && write_index < int'(REG);

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < 2; port++) begin
      rd_stage_r[port] <= mem_word(rd_addr[0][port]);
      rd_data[0][port] <= rd_stage_r[port];
      rd_data[1][port] <= '0;
    end
    if (write_hit && !write_lane) begin
      result_r[write_index] <= wr_data[0];
    end
    if (i_restart) begin
      for (int i = 0; i < REG; i++) begin
        result_r[i] <= 'x;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: load the modulus entry, then one operation
  // ---------------------------------------------------------------------------
  logic [1:0] step_r;
  logic       done_r;

  always_comb begin
    issue_valid = '0;
    issue       = '0;
    if (step_r == 2'd0) begin
      issue_valid[0]     = 1'b1;
      issue[0].op        = MONT_MLOAD;
      issue[0].words     = wcount_t'(FV_MMX ? FV_WORDS : MW);
      issue[0].a_base[0] = MOD_BASE;
      issue[0].b_base[0] = N0_BASE;
    end else if (step_r == 2'd1) begin
      issue_valid[0]     = 1'b1;
      issue[0].op        = FV_MMX ? MONT_MMX : MONT_MM;
      issue[0].words     = wcount_t'(FV_WORDS);
      issue[0].rows      = wcount_t'(FV_ROWS);
      issue[0].a_base[0] = A_BASE;
      issue[0].b_base[0] = B_BASE;
      issue[0].d_base[0] = D_BASE;
      if (FV_LANES > 1) begin
        issue[0].count_m1  = 2'd1;
        issue[0].a_base[1] = A1_BASE;
        issue[0].b_base[1] = B1_BASE;
        issue[0].d_base[1] = D1_BASE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_restart) begin
      step_r <= '0;
      done_r <= 1'b0;
    end else begin
      if (issue_valid[0] && issue_ready[0]) begin
        step_r <= step_r + 2'd1;
      end
      if (step_r == 2'd2 && idle[0]) begin
        done_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input bounds
  // ---------------------------------------------------------------------------
  // n0 = -N^-1 mod 2^(2W), N odd. MMX takes B below N, and A below N when it
  // runs s rows. Every other operand is below X.
  logic input_ok;

  always_comb begin
    input_ok = n_r[0] && (((2 * W)'(n0_r) * (2 * W)'(n_r)) == {(2 * W) {1'b1}});
    if (FV_MMX) begin
      input_ok = input_ok && ((REG * W)'(b_r) < (REG * W)'(n_r));
      if (FV_ROWS == FV_WORDS) begin
        input_ok = input_ok && ((REG * W)'(a_r) < (REG * W)'(n_r));
      end else begin
        input_ok = input_ok && ((REG * W)'(a_r) < ((REG * W)'(1) << X_BITS));
      end
    end else begin
      input_ok = input_ok && ((REG * W)'(a_r) < ((REG * W)'(1) << X_BITS))
              && ((REG * W)'(b_r) < ((REG * W)'(1) << X_BITS));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference rows
  // ---------------------------------------------------------------------------
  logic   [FV_ROWS-1:0][CELLS-1:0][W-1:0] ref_word;
  logic   [FV_ROWS-1:0][CELLS-1:0][  2:0] ref_carry;
  logic   [FV_ROWS-1:0][CELLS-1:0][2*W-1:0] ref_ab;
  logic   [FV_ROWS-1:0][CELLS-1:0][2*W-1:0] ref_qm;
  logic   [FV_ROWS-1:0][    W-1:0]        ref_guess;
  logic   [FV_ROWS-1:0][  2*W-1:0]        ref_guess_n0;
  logic   [FV_ROWS-1:0][    W-1:0]        ref_quot;
  logic   [  REG*W-1:0]                   ref_sum;
  logic   [  REG*W-1:0]                   ref_result;
  fcell_t                                 ref_cell_r  [FV_ROWS][CELLS];
  fword_t                                 ref_quot_r  [FV_ROWS];
  fword_t                                 ref_guess_r [FV_ROWS];
  fprod_t                                 ref_ab_r    [FV_ROWS][CELLS];
  fprod_t                                 ref_qm_r    [FV_ROWS][CELLS];
  fprod_t                                 ref_guess_n0_r[FV_ROWS];
  logic   [  REG*W-1:0]                   ref_result_r;

  fv_mont_ref #(
      .WORD_W(W),
      .WORDS (FV_WORDS),
      .ROWS  (FV_ROWS),
      .MMX   (FV_MMX)
  ) u_ref (
      .i_t       ('0),
      .i_a       (a_r),
      .i_b       (b_r),
      .i_m       (m_r),
      .i_n0      (n0_r[W-1:0]),
      .o_word    (ref_word),
      .o_carry   (ref_carry),
      .o_ab      (ref_ab),
      .o_qm      (ref_qm),
      .o_guess   (ref_guess),
      .o_guess_n0(ref_guess_n0),
      .o_quot    (ref_quot),
      .o_sum     (ref_sum),
      .o_result  (ref_result)
  );

  // Taken once, so that the unrolled steps share one copy of the rows
  always_ff @(posedge i_clk) begin
    if (cycle_r == 8'd1) begin
      for (int row = 0; row < int'(FV_ROWS); row++) begin
        ref_quot_r[row]     <= ref_quot[row];
        ref_guess_r[row]    <= ref_guess[row];
        ref_guess_n0_r[row] <= ref_guess_n0[row];
        for (int column = 0; column < int'(CELLS); column++) begin
          ref_cell_r[row][column] <= {ref_carry[row][column], ref_word[row][column]};
          ref_ab_r[row][column]   <= ref_ab[row][column];
          ref_qm_r[row][column]   <= ref_qm[row][column];
        end
      end
      ref_result_r <= ref_result;
    end
  end

  function automatic fword_t ref_digit(int row);
    return (row < int'(FV_ROWS)) ? a_r[row*W+:W] : '0;
  endfunction

  function automatic fword_t ref_b(int index);
    return (index < int'(REG)) ? b_r[index*W+:W] : '0;
  endfunction

  function automatic fword_t ref_m(int index);
    return (index < int'(MW)) ? m_r[index*W+:W] : '0;
  endfunction

  function automatic fword_t ref_q(int row);
    return (row < int'(FV_ROWS)) ? ref_quot_r[row] : '0;
  endfunction

  function automatic fword_t ref_y(int row);
    return (row < int'(FV_ROWS)) ? ref_guess_r[row] : '0;
  endfunction

  function automatic fprod_t ref_product_ab(int row, int column);
    return (row < int'(FV_ROWS) && column < int'(CELLS)) ? ref_ab_r[row][column] : '0;
  endfunction

  function automatic fprod_t ref_product_qm(int row, int column);
    return (row < int'(FV_ROWS) && column < int'(CELLS)) ? ref_qm_r[row][column] : '0;
  endfunction

  function automatic fprod_t ref_product_yn(int row);
    return (row < int'(FV_ROWS)) ? ref_guess_n0_r[row] : '0;
  endfunction

  function automatic fcell_t ref_cell(int row, int column);
    return (row < int'(FV_ROWS) && column < int'(CELLS)) ? ref_cell_r[row][column] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cut points in every PE
  // ---------------------------------------------------------------------------
  // The multiplier operands of every item are compared at issue, and the word
  // and carry of every cell at the add stage. Pre-cells are compared on the
  // operands whose products are used: a_i·b_0 and, for MM, a_(i+1)·b_0, and
  // for MMX y·n0 at the quotient pre-cell.
  logic [FV_NUM_PE-1:0] issue_cell;
  logic [FV_NUM_PE-1:0] issue_ok;
  logic [FV_NUM_PE-1:0] add_cell;
  logic [FV_NUM_PE-1:0] add_ok;
  logic [FV_NUM_PE-1:0] product_cell;
  logic [FV_NUM_PE-1:0] product_ok;
  logic                 write_ok;

  for (genvar p = 0; p < FV_NUM_PE; p++) begin : g_pe_check
    ipk_mont_pkg::mont_ctrl_t iss_ctrl;
    ipk_mont_pkg::mont_ctrl_t cmp_ctrl;
    ipk_mont_pkg::mont_ctrl_t acc_ctrl;
    int                       iss_row;
    int                       iss_index;
    int                       cmp_row;
    int                       cmp_index;
    logic                     qm_off;
    logic                     a_ok;
    logic                     b_ok;
    logic                     q_ok;
    logic                     m_ok;
    logic                     ab_ok;
    logic                     qm_ok;

    assign iss_ctrl  = u_array.g_pe[p].u_pe.iss_ctrl_r;
    assign cmp_ctrl  = u_array.g_pe[p].u_pe.cmp_ctrl;
    assign acc_ctrl  = u_array.g_pe[p].u_pe.acc_ctrl_r;
    assign iss_row   = int'(iss_ctrl.row);
    assign iss_index = int'(iss_ctrl.idx);
    assign cmp_row   = int'(cmp_ctrl.row);
    assign cmp_index = int'(cmp_ctrl.idx);
    assign qm_off    = !FV_MMX && iss_index < 2;

    // Operands at issue
    always_comb begin
      a_ok = u_array.g_pe[p].u_pe.mul_a_r == ref_digit(iss_row);
      b_ok = u_array.g_pe[p].u_pe.mul_b_r == ref_b(iss_ctrl.pre ? 0 : iss_index);
      q_ok = u_array.g_pe[p].u_pe.mul_q_r == (qm_off ? '0 : ref_q(iss_row));
      m_ok = u_array.g_pe[p].u_pe.mul_m_r == (qm_off ? '0 : ref_m(iss_index));
      if (iss_ctrl.pre && !FV_MMX) begin
        q_ok = (iss_row + 1 >= int'(FV_ROWS))
            || (u_array.g_pe[p].u_pe.mul_q_r == ref_digit(iss_row + 1));
        m_ok = (iss_row + 1 >= int'(FV_ROWS)) || (u_array.g_pe[p].u_pe.mul_m_r == ref_b(0));
      end else if (iss_ctrl.pre) begin
        a_ok = a_ok || (iss_index != 0);
        b_ok = b_ok || (iss_index != 0);
        q_ok = (iss_index != int'(ipk_mont_pkg::MMX_Q_PRE))
            || (u_array.g_pe[p].u_pe.mul_q_r == ref_y(iss_row));
        m_ok = (iss_index != int'(ipk_mont_pkg::MMX_Q_PRE))
            || (u_array.g_pe[p].u_pe.mul_m_r == n0_r[W-1:0]);
      end
    end

    assign issue_cell[p] = u_array.g_pe[p].u_pe.iss_valid_r && !u_array.g_pe[p].u_pe.iss_thread_r;
    assign issue_ok[p] = iss_row < int'(FV_ROWS) && iss_index < int'(CELLS)
                      && a_ok && b_ok && q_ok && m_ok;

    // Products at the compress stage, as the operands checked at issue give
    always_comb begin
      ab_ok = u_array.g_pe[p].u_pe.prod_ab
           == ref_product_ab(cmp_row, cmp_ctrl.pre ? 0 : cmp_index);
      qm_ok = u_array.g_pe[p].u_pe.prod_qm == ref_product_qm(cmp_row, cmp_index);
      if (cmp_ctrl.pre && !FV_MMX) begin
        qm_ok = (cmp_row + 1 >= int'(FV_ROWS))
             || (u_array.g_pe[p].u_pe.prod_qm == ref_product_ab(cmp_row + 1, 0));
      end else if (cmp_ctrl.pre) begin
        ab_ok = ab_ok || (cmp_index != 0);
        qm_ok = (cmp_index != int'(ipk_mont_pkg::MMX_Q_PRE))
             || (u_array.g_pe[p].u_pe.prod_qm == ref_product_yn(cmp_row));
      end
    end

    assign product_cell[p] = u_array.g_pe[p].u_pe.cmp_valid && !u_array.g_pe[p].u_pe.cmp_thread;
    assign product_ok[p] = ab_ok && qm_ok;

    // Word and carry at the add stage
    assign add_cell[p] = u_array.g_pe[p].u_pe.acc_valid_r && !u_array.g_pe[p].u_pe.acc_thread_r;
    assign add_ok[p] = int'(acc_ctrl.row) < int'(FV_ROWS) && int'(acc_ctrl.idx) < int'(CELLS)
                    && ({u_array.g_pe[p].u_pe.cell_carry, u_array.g_pe[p].u_pe.cell_word}
                        == ref_cell(int'(acc_ctrl.row), int'(acc_ctrl.idx)));
  end

  assign write_ok = write_index >= 0 && write_index < int'(REG)
                 && (wr_data[0] == ref_result_r[write_index*W+:W]);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    assume (!i_restart);
    if (cycle_r == 8'd1) begin
      assume (input_ok);
    end
    if (rst_n) begin
      for (int p = 0; p < FV_NUM_PE; p++) begin
`ifdef FV_MUL_CUT
        if (product_cell[p]) begin
          assume (product_ok[p]);
        end
`endif
        if (issue_cell[p]) begin
          assert (issue_ok[p]);
        end
        if (add_cell[p]) begin
          assert (add_ok[p]);
        end
      end
      if (write_hit) begin
        assert (write_ok);
      end
    end
    if (cycle_r >= 8'(FV_BOUND)) begin
      assert (done_r);
    end
  end
`else
  // The composed property: P·R ≡ A·B (mod N) and P below its bound
  localparam int unsigned NB = W * FV_WORDS;
  localparam int unsigned RB = W * REG;

  logic [RB-1:0] product;
  logic [NB-1:0] a_mod;
  logic [NB-1:0] b_mod;
  logic [NB-1:0] p_mod;
  logic [NB-1:0] r_mod;
  logic [2*NB-1:0] left;
  logic [2*NB-1:0] right;
  logic            result_ok;

  always_comb begin
    for (int i = 0; i < REG; i++) begin
      product[i*W+:W] = result_r[i];
    end
  end

  assign a_mod = NB'(a_r % RB'(n_r));
  assign b_mod = NB'(b_r % RB'(n_r));
  assign p_mod = NB'(product % RB'(n_r));
  assign r_mod = NB'(((RB + 1)'(1) << (FV_MMX ? R_BITS : RB)) % (RB + 1)'(n_r));
  assign left  = ((2 * NB)'(p_mod) * (2 * NB)'(r_mod)) % (2 * NB)'(n_r);
  assign right = ((2 * NB)'(a_mod) * (2 * NB)'(b_mod)) % (2 * NB)'(n_r);
  assign result_ok = (left == right)
                  && (FV_MMX ? (product < RB'(n_r)) : (product < (RB'(1) << MM_BITS) + RB'(nhat_r)));

  for (genvar p = 0; p < FV_NUM_PE; p++) begin : g_pe_sva
    a_product :
    assert property (@(posedge i_clk) disable iff (!rst_n) product_cell[p] |-> product_ok[p])
    else $error("PE %0d multiplier product differs from the reference", p);

    a_issue_operands :
    assert property (@(posedge i_clk) disable iff (!rst_n) issue_cell[p] |-> issue_ok[p])
    else $error("PE %0d issued an operand that differs from the reference", p);

    a_cell_word :
    assert property (@(posedge i_clk) disable iff (!rst_n) add_cell[p] |-> add_ok[p])
    else $error("PE %0d added a cell that differs from the reference", p);
  end

  a_write_word :
  assert property (@(posedge i_clk) disable iff (!rst_n) write_hit |-> write_ok)
  else $error("result word %0d differs from the reference", write_index);

  a_finished :
  assert property (@(posedge i_clk) (cycle_r >= 8'(FV_BOUND)) |-> done_r)
  else $error("array did not finish within %0d cycles", FV_BOUND);

  a_result :
  assert property (@(posedge i_clk) done_r |-> result_ok)
  else $error("array result wrong at small size");
`endif

endmodule
