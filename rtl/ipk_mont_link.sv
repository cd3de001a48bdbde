// =============================================================================
// ipk_mont_link.sv : PE queues from the previous PE
// =============================================================================

module ipk_mont_link
  import ipk_pkg::NUM_THREADS;
  import ipk_mont_pkg::*;
#(
    parameter  int unsigned WORD_W     = 64,
    parameter  int unsigned LINK_DEPTH = 16,
    localparam int unsigned LINK_AW    = $clog2(LINK_DEPTH)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_thread,
    input  logic                    i_cmp_thread,
    // Items from the previous PE
    input  logic                    i_link_valid,
    input  logic                    i_link_thread,
    input  mont_ctrl_t              i_link_ctrl,
    input  stamp_t                  i_link_stamp,
    input  logic       [WORD_W-1:0] i_link_b,
    input  logic       [WORD_W-1:0] i_link_m,
    input  logic       [WORD_W-1:0] i_link_digit,
    input  logic                    i_link_pop,
    output logic       [ LINK_AW:0] o_link_count,
    output mont_ctrl_t              o_head_ctrl,
    output stamp_t                  o_head_stamp,
    output logic       [WORD_W-1:0] o_head_b,
    output logic       [WORD_W-1:0] o_head_m,
    output logic       [WORD_W-1:0] o_head_digit,
    output spacing_t                o_second_gap,
    output logic       [WORD_W-1:0] o_second_digit,
    // Partial result words from the previous PE
    input  logic                    i_tlink_valid,
    input  logic                    i_tlink_thread,
    input  logic       [WORD_W-1:0] i_tlink_word,
    input  logic                    i_tq_pop,
    input  logic                    i_chain_pop,
    output logic       [ LINK_AW:0] o_tq_count,
    output logic       [ LINK_AW:0] o_tq_cmp_count,
    output logic       [WORD_W-1:0] o_tq_word,
    output logic       [WORD_W-1:0] o_chain_head,
    output logic       [WORD_W-1:0] o_chain_second,
    // MM quotients from the previous PE
    input  logic                    i_qlink_valid,
    input  logic                    i_qlink_thread,
    input  logic       [WORD_W-1:0] i_qlink_word,
    input  logic                    i_q_take,
    output logic                    o_q_bypass,
    output logic       [WORD_W-1:0] o_qq_word
);

  localparam int unsigned NT = NUM_THREADS;
  localparam int unsigned QQ_DEPTH = 4;
  localparam int unsigned QQ_AW = $clog2(QQ_DEPTH);

  typedef logic [WORD_W-1:0] pword_t;
  typedef logic [LINK_AW-1:0] lptr_t;
  typedef logic [LINK_AW:0] lcount_t;

  function automatic lptr_t ptr_inc(lptr_t ptr);
    return (ptr == lptr_t'(LINK_DEPTH - 1)) ? '0 : ptr + lptr_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Item queue
  // ---------------------------------------------------------------------------
  mont_ctrl_t             link_ctrl_r [NT] [LINK_DEPTH];
  stamp_t                 link_stamp_r[NT] [LINK_DEPTH];
  pword_t                 link_b_r    [NT] [LINK_DEPTH];
  pword_t                 link_m_r    [NT] [LINK_DEPTH];
  pword_t                 link_digit_r[NT] [LINK_DEPTH];
  lptr_t                  link_head_r [NT];
  lptr_t                  link_tail_r [NT];
  lcount_t                link_count_r[NT];

  // ---------------------------------------------------------------------------
  // Partial result queue
  // ---------------------------------------------------------------------------
  pword_t                 tq_word_r   [NT] [LINK_DEPTH];
  lptr_t                  tq_head_r   [NT];
  lptr_t                  tq_tail_r   [NT];
  lcount_t                tq_count_r  [NT];

  // ---------------------------------------------------------------------------
  // MM quotient queue
  // ---------------------------------------------------------------------------
  pword_t                 qq_word_r   [NT] [  QQ_DEPTH];
  logic       [QQ_AW-1:0] qq_head_r   [NT];
  logic       [QQ_AW-1:0] qq_tail_r   [NT];
  logic       [  QQ_AW:0] qq_count_r  [NT];

  // ---------------------------------------------------------------------------
  // Heads of the issuing thread
  // ---------------------------------------------------------------------------
  lptr_t                  head;
  lptr_t                  second;
  lptr_t                  tq_head;

  assign head           = link_head_r[i_thread];
  assign second         = ptr_inc(head);
  assign o_link_count   = link_count_r[i_thread];
  assign o_head_ctrl    = link_ctrl_r[i_thread][head];
  assign o_head_stamp   = link_stamp_r[i_thread][head];
  assign o_head_b       = link_b_r[i_thread][head];
  assign o_head_m       = link_m_r[i_thread][head];
  assign o_head_digit   = link_digit_r[i_thread][head];
  assign o_second_gap   = link_ctrl_r[i_thread][second].gap;
  assign o_second_digit = link_digit_r[i_thread][second];

  assign tq_head        = tq_head_r[i_thread];
  assign o_tq_count     = tq_count_r[i_thread];
  assign o_chain_head   = tq_word_r[i_thread][tq_head];
  assign o_chain_second = tq_word_r[i_thread][ptr_inc(tq_head)];

  assign o_q_bypass     = (qq_count_r[i_thread] == '0);
  assign o_qq_word      = qq_word_r[i_thread][qq_head_r[i_thread]];

  // Head of the thread in the compress stage
  assign o_tq_cmp_count = tq_count_r[i_cmp_thread];
  assign o_tq_word      = tq_word_r[i_cmp_thread][tq_head_r[i_cmp_thread]];

  // ---------------------------------------------------------------------------
  // Queue pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NT; t++) begin
        link_head_r[t]  <= '0;
        link_tail_r[t]  <= '0;
        link_count_r[t] <= '0;
        tq_head_r[t]    <= '0;
        tq_tail_r[t]    <= '0;
        tq_count_r[t]   <= '0;
        qq_head_r[t]    <= '0;
        qq_tail_r[t]    <= '0;
        qq_count_r[t]   <= '0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        logic link_push;
        logic link_take;
        logic tq_push;
        logic tq_take;
        logic qq_push;
        logic qq_take;
        link_push = i_link_valid && (i_link_thread == t[0]);
        link_take = i_link_pop && (i_thread == t[0]);
        tq_push   = i_tlink_valid && (i_tlink_thread == t[0]);
        tq_take   = (i_tq_pop && (i_cmp_thread == t[0])) || (i_chain_pop && (i_thread == t[0]));
        if (link_push) begin
          link_tail_r[t] <= ptr_inc(link_tail_r[t]);
        end
        if (link_take) begin
          link_head_r[t] <= ptr_inc(link_head_r[t]);
        end
        link_count_r[t] <= link_count_r[t] + lcount_t'(link_push) - lcount_t'(link_take);
        if (tq_push) begin
          tq_tail_r[t] <= ptr_inc(tq_tail_r[t]);
        end
        if (tq_take) begin
          tq_head_r[t] <= ptr_inc(tq_head_r[t]);
        end
        tq_count_r[t] <= tq_count_r[t] + lcount_t'(tq_push) - lcount_t'(tq_take);
        qq_take = i_q_take && (i_thread == t[0]) && !o_q_bypass;
        qq_push = i_qlink_valid && (i_qlink_thread == t[0])
                && !(i_q_take && (i_thread == t[0]) && o_q_bypass);
        if (qq_push) begin
          qq_tail_r[t] <= qq_tail_r[t] + QQ_AW'(1);
        end
        if (qq_take) begin
          qq_head_r[t] <= qq_head_r[t] + QQ_AW'(1);
        end
        qq_count_r[t] <= qq_count_r[t] + (QQ_AW + 1)'(qq_push) - (QQ_AW + 1)'(qq_take);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_link_valid) begin
      link_ctrl_r[i_link_thread][link_tail_r[i_link_thread]]  <= i_link_ctrl;
      link_stamp_r[i_link_thread][link_tail_r[i_link_thread]] <= i_link_stamp;
      link_b_r[i_link_thread][link_tail_r[i_link_thread]]     <= i_link_b;
      link_m_r[i_link_thread][link_tail_r[i_link_thread]]     <= i_link_m;
      link_digit_r[i_link_thread][link_tail_r[i_link_thread]] <= i_link_digit;
    end
    if (i_tlink_valid) begin
      tq_word_r[i_tlink_thread][tq_tail_r[i_tlink_thread]] <= i_tlink_word;
    end
    if (i_qlink_valid) begin
      qq_word_r[i_qlink_thread][qq_tail_r[i_qlink_thread]] <= i_qlink_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert ((1 << LINK_AW) == LINK_DEPTH)
    else $fatal(1, "link queue depth must be a power of two");
  end

  a_link_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_valid |-> (link_count_r[i_link_thread] != lcount_t'(LINK_DEPTH)))
  else $error("item queue overflow");

  a_tq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tlink_valid |-> (tq_count_r[i_tlink_thread] != lcount_t'(LINK_DEPTH)))
  else $error("partial result queue overflow");

  a_qq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qlink_valid |-> (qq_count_r[i_qlink_thread] != (QQ_AW + 1)'(QQ_DEPTH)))
  else $error("MM quotient queue overflow");
`endif

endmodule
