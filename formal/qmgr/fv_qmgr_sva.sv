// =============================================================================
// fv_qmgr_sva.sv : queue-manager proof properties as concurrent SVA
// =============================================================================

module fv_qmgr_sva
  import ipk_pkg::*;
(
    input logic                                                             i_clk,
    input logic                                                             i_rst_n,
    input logic                                                             started,
    input logic         [RING_SIZE_W-1:0]                                   i_sq_size_0,
    input logic         [RING_SIZE_W-1:0]                                   i_sq_size_1,
    input logic         [RING_SIZE_W-1:0]                                   i_cq_size_0,
    input logic         [RING_SIZE_W-1:0]                                   i_cq_size_1,
    input logic         [            7:0]                                   i_weight_0,
    input logic         [            7:0]                                   i_weight_1,
    input queue_id_t                                                        i_enable_q,
    input logic                                                             i_sq_tail_wr,
    input queue_id_t                                                        i_sq_tail_q,
    input ring_idx_t                                                        i_sq_tail_val,
    input logic                                                             i_tag_wr,
    input queue_id_t                                                        i_tag_q,
    input logic                                                             i_cq_head_wr,
    input queue_id_t                                                        i_cq_head_q,
    input ring_idx_t                                                        i_cq_head_val,
    input logic                                                             i_rec_ready,
    input logic                                                             i_rec_done,
    input logic         [            1:0][RING_SIZE_W-1:0]                  sq_size,
    input logic         [            1:0][RING_SIZE_W-1:0]                  cq_size,
    input logic         [            1:0]                                   q_idle,
    input logic                                                             rec_out_r,
    input logic         [            3:0][RING_SIZE_W-1:0]                  sizes_r,
    input logic         [            1:0][            7:0]                  weights_r,
    input logic         [            1:0][            2:0]                  count_r,
    input ring_idx_t    [            1:0][            1:0]                  index_r,
    input ring_idx_t    [            1:0]                                   expect_head_r,
    input cycles_t      [            1:0]                                   job_count_r,
    input cycles_t      [            1:0]                                   job_count,
    input logic         [            1:0]                                   retire,
    input logic         [            1:0]                                   retired_r,
    input logic         [            1:0]                                   reserve,
    input logic         [            1:0]                                   q_inflight,
    input logic         [            1:0]                                   err_pending,
    input logic         [NUM_THREADS-1:0]                                   grant_valid,
    input job_grant_t   [NUM_THREADS-1:0]                                   grant,
    input logic                                                             reserve_valid,
    input queue_state_e [            1:0]                                   q_state,
    input ring_idx_t    [            1:0]                                   sq_head,
    input logic         [            1:0]                                   ring_reset,
    input logic                                                             rec_valid,
    input record_t                                                          record,
    input logic                                                             rec_q,
    input logic         [            1:0]                                   oldest,
    input logic         [            1:0][            1:0]                  busy,
    input logic         [            1:0][            1:0]                  finished,
    input logic         [            1:0]                                   alloc,
    input ring_idx_t    [            1:0][            1:0]                  expect_index,
    input ring_idx_t    [            1:0][            1:0]                  entry_index,
    input logic         [            1:0][            1:0][NUM_THREADS-1:0] holder,
    input logic         [NUM_THREADS-1:0]                                   holding_r,
    input job_grant_t   [NUM_THREADS-1:0]                                   job_r,
    input logic                                                             decide_valid,
    input queue_id_t                                                        decide_q,
    input logic                                                             decide_valid_2,
    input queue_id_t                                                        decide_q_2,
    input logic         [            1:0]                                   elig,
    input logic         [  NUM_THREADS:0]                                   slot_valid,
    input queue_id_t    [  NUM_THREADS:0]                                   slot_q,
    input logic         [            1:0]                                   rec_state,
    input logic                                                             sel,
    input dma_rec_cmd_t                                                     rec_held_cmd
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned SIZE_MAX = 4;

  // ---------------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------------
  m_sizes :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sq_size_0 inside {[2 : SIZE_MAX]}) && (i_sq_size_1 inside {[2 : SIZE_MAX]}) &&
    (i_cq_size_0 inside {[2 : SIZE_MAX]}) && (i_cq_size_1 inside {[2 : SIZE_MAX]}) &&
    (i_weight_0 inside {[1 : 3]}) && (i_weight_1 inside {[1 : 3]}));

  m_queue_ids :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(i_enable_q) < QUEUES) && (int'(i_sq_tail_q) < QUEUES) &&
    (int'(i_tag_q) < QUEUES) && (int'(i_cq_head_q) < QUEUES));

  m_ring_indices :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_sq_tail_wr || ({1'b0, i_sq_tail_val} < sq_size[i_sq_tail_q[0]])) &&
    (!i_cq_head_wr || ({1'b0, i_cq_head_val} < cq_size[i_cq_head_q[0]])));

  m_tag_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_wr |-> q_idle[i_tag_q[0]]);

  m_one_record :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_done |-> rec_out_r);

  m_sizes_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    !(q_idle[0] && q_idle[1]) |->
      (sizes_r == {i_cq_size_1, i_cq_size_0, i_sq_size_1, i_sq_size_0}) &&
      (weights_r == {i_weight_1, i_weight_0}));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    a_held_two :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) count_r[q] <= 3'd2);

    a_retire_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      retire[q] |-> (count_r[q] != '0));

    a_inflight_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      q_inflight[q] == ((count_r[q] != '0) || err_pending[q]));

    a_retire_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      job_count[q] == job_count_r[q] + {31'd0, retired_r[q]});

    a_grant_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      reserve[q] |-> (grant[0].sq_index == expect_head_r[q]));

    a_grant_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      reserve[q] |-> (q_state[q] == QS_ACTIVE));

    a_head_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      sq_head[q] == expect_head_r[q]);

    a_disabled_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      (q_state[q] == QS_DISABLED) |-> !q_inflight[q]);

    a_ring_reset_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      ring_reset[q] |-> !q_inflight[q]);
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    !(grant_valid[0] && grant_valid[1]));

  a_grant_reserves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    reserve_valid == (grant_valid != '0));

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    rec_valid && i_rec_ready |-> (count_r[rec_q] != '0));

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    rec_valid && i_rec_ready |-> (record.sq_index == 16'(index_r[rec_q][0])));

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_lemma
    l_count_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      count_r[q] == {2'b00, busy[q][0]} + {2'b00, busy[q][1]});

    l_decided_entry_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      decide_valid && (int'(decide_q) == q) |-> !busy[q][alloc[q]]);

    l_decisions_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      decide_valid && (int'(decide_q) == q) |-> !(decide_valid_2 && (int'(decide_q_2) == q)));

    l_eligible_entry_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      elig[q] && !(decide_valid_2 && (int'(decide_q_2) == q)) |-> !busy[q][alloc[q]]);

    for (genvar e = 0; e < 2; e++) begin : g_entry
      l_finished_index :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
        finished[q][e] |-> (entry_index[q][e] == expect_index[q][e]));

      for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
        l_holder_index :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
          holder[q][e][t] |-> (job_r[t].sq_index == expect_index[q][e]));
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_lemma
    l_held_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      holding_r[t] |-> (int'(job_r[t].queue) < QUEUES));
  end

  for (genvar s = 0; s < NUM_THREADS + 1; s++) begin : g_slot_lemma
    l_slot_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      slot_valid[s] |-> (q_state[slot_q[s][0]] != QS_DISABLED));
  end

  l_decided_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    (int'(decide_q) < QUEUES) && (int'(decide_q_2) < QUEUES));

  l_record_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    (rec_state == 2'd3) == rec_out_r);

  l_record_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    (rec_state == 2'd2) |->
      (rec_held_cmd.addr[21] == sel) &&
      (rec_held_cmd.data[15:0] == 16'(entry_index[sel][oldest[sel]])));

endmodule

bind ipk_qmgr_formal fv_qmgr_sva u_sva (.*);
