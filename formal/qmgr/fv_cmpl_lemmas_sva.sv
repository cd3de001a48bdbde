// =============================================================================
// fv_cmpl_lemmas_sva.sv : shared completion-buffer lemmas as concurrent SVA
// =============================================================================

module fv_cmpl_lemmas_sva
  import ipk_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            started,
    input logic      [          1:0]                       oldest,
    input logic      [          1:0]                       alloc,
    input logic      [          1:0][1:0]                  busy,
    input logic      [          1:0][1:0]                  finished,
    input logic      [          1:0][2:0]                  busy_count,
    input logic      [          1:0][1:0][NUM_THREADS-1:0] holder,
    input logic      [NUM_THREADS:0]                       slot_valid,
    input queue_id_t [NUM_THREADS:0]                       slot_q,
    input queue_id_t                                       sel_q,
    input logic                                            sel,
    input logic      [          1:0]                       rec_state,
    input logic                                            rec_held,
    input logic      [          1:0]                       drop
);

  localparam int unsigned QUEUES = 2;

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_lemma
    l_alloc_after_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      alloc[q] == (oldest[q] ^ (busy_count[q] == 3'd1)));

    l_oldest_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      (busy_count[q] != '0) |-> busy[q][oldest[q]]);

    for (genvar e = 0; e < 2; e++) begin : g_entry
      l_finished_busy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
        finished[q][e] |-> busy[q][e]);

      l_open_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
        busy[q][e] && !finished[q][e] |-> (holder[q][e] != '0));

      l_one_holder :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
        !(holder[q][e][0] && holder[q][e][1]));

      for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
        l_holder_open :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
          holder[q][e][t] |-> busy[q][e] && !finished[q][e]);
      end
    end
  end

  for (genvar s = 0; s < NUM_THREADS + 1; s++) begin : g_slot_lemma
    l_slot_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      slot_valid[s] |-> (int'(slot_q[s]) < QUEUES));
  end

  l_selected_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) int'(sel_q) < QUEUES);

  l_record_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    (rec_state != 2'd0) |-> busy[sel][oldest[sel]] && finished[sel][oldest[sel]]);

  l_record_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    (rec_state == 2'd2) == rec_held);

  l_record_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    (rec_state >= 2'd2) |-> !drop[sel]);

endmodule

bind ipk_cmpl_lemmas fv_cmpl_lemmas_sva u_sva (.*);
