// =============================================================================
// fv_cmpl_sva.sv : completion acknowledgement properties as concurrent SVA
// =============================================================================

module fv_cmpl_sva
  import ipk_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            started,
    input logic                                            i_reserve_valid,
    input queue_id_t                                       i_reserve_q,
    input logic                                            i_reserve_thread,
    input logic         [            1:0]                  i_ring_reset,
    input status_e      [NUM_THREADS-1:0]                  i_status,
    input logic                                            i_rec_done,
    input logic         [            1:0]                  i_rec_resp,
    input logic                                            i_cq_head_wr,
    input queue_id_t                                       i_cq_head_q,
    input ring_idx_t                                       i_cq_head_val,
    input logic                                            rst_n_r,
    input logic         [            1:0][RING_SIZE_W-1:0] cq_size,
    input logic         [            1:0][RING_SIZE_W-1:0] size_r,
    input logic         [            1:0]                  ring_reset_r,
    input logic         [            1:0][     AXI_AW-1:0] cq_base,
    input logic         [            1:0][RING_SIZE_W-1:0] irq_count,
    input logic         [            1:0][           23:0] irq_timer,
    input logic         [            1:0]                  room,
    input logic         [            1:0]                  q_inflight,
    input logic         [            1:0]                  irq,
    input logic                                            rec_valid,
    input dma_rec_cmd_t                                    rec,
    input record_t                                         record,
    input logic                                            issue,
    input logic                                            issue_q,
    input logic         [NUM_THREADS-1:0]                  holding_r,
    input logic         [            1:0]                  reserve,
    input logic         [            1:0]                  head_hit,
    input logic         [            1:0]                  written,
    input logic         [            1:0]                  failed,
    input logic         [            1:0]                  open,
    input logic         [            1:0][RING_SIZE_W-1:0] distance,
    input logic         [            1:0][RING_SIZE_W-1:0] reach,
    input ring_idx_t    [            1:0]                  head_r,
    input ring_idx_t    [            1:0]                  tail_r,
    input ring_idx_t    [            1:0]                  tail_inc,
    input logic         [            1:0]                  phase_r,
    input logic         [            1:0][            2:0] unacked_r,
    input logic         [            1:0][            1:0] pending_r,
    input logic         [            1:0]                  issued_r,
    input logic         [            1:0]                  failed_r,
    input logic         [            1:0]                  ahead_r,
    input logic         [            1:0]                  run_r,
    input logic         [            1:0][           23:0] age_r,
    input logic         [            1:0]                  count_irq_r,
    input logic         [            1:0]                  timer_irq_r,
    input logic         [            1:0]                  room_rule,
    input logic         [            1:0][RING_SIZE_W-1:0] ring_used,
    input logic         [            1:0]                  rec_state,
    input logic                                            sel,
    input dma_rec_cmd_t                                    rec_held_cmd,
    input record_t                                         rec_held_record,
    input logic         [            1:0][            2:0] busy_count,
    input logic         [            1:0][RING_SIZE_W-1:0] unit_unacked,
    input ring_idx_t    [            1:0]                  unit_head,
    input ring_idx_t    [            1:0]                  unit_tail,
    input ring_idx_t    [            1:0]                  unit_resv_next,
    input ring_idx_t    [            1:0]                  resv_expect,
    input logic         [            1:0]                  unit_phase,
    input logic         [            1:0]                  unit_drop,
    input logic         [            1:0]                  unit_ahead,
    input logic         [            1:0]                  timer_run,
    input logic         [            1:0][           23:0] timer,
    input logic         [            1:0]                  count_hit,
    input logic         [            1:0]                  timer_hit
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned SIZE_MAX = 4;

  // ---------------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------------
  m_queue_ids :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(i_reserve_q) < QUEUES) && (int'(i_cq_head_q) < QUEUES));

  m_reserve_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reserve_valid |-> room[i_reserve_q[0]] && !holding_r[i_reserve_thread]);

  m_head_in_ring :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cq_head_wr |-> ({1'b0, i_cq_head_val} < cq_size[i_cq_head_q[0]]));

  m_head_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cq_head_wr |-> (distance[i_cq_head_q[0]] <= reach[i_cq_head_q[0]]));

  m_one_record :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_done |-> (issued_r != '0));

  m_write_response :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_done |-> (i_rec_resp != RESP_EXOKAY));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_rule
    m_thread_status :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_status[t] <= ST_UNSUPPORTED) || (i_status[t] inside {[ST_MALFORMED : ST_DMA_ERROR]}));
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_rule
    m_size :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) cq_size[q] inside {[2 : SIZE_MAX]});

    m_size_held :
    assume property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      rst_n_r && !ring_reset_r[q] |-> (cq_size[q] == size_r[q]));

    m_ring_reset_idle :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_reset[q] |-> !q_inflight[q]);

    m_ring_reset_alone :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_reset[q] |-> !reserve[q]);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    a_count_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      unit_unacked[q] == RING_SIZE_W'(unacked_r[q]));

    a_timer_runs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      timer_run[q] == (unacked_r[q] != '0));

    a_timer_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) timer[q] == age_r[q]);

    a_irq_raised :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      ((irq_count[q] != '0) && (RING_SIZE_W'(unacked_r[q]) >= irq_count[q]))
      || (run_r[q] && (irq_timer[q] != '0) && (age_r[q] >= irq_timer[q]))
      |=> irq[q]);

    a_irq_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      !((irq_count[q] != '0) && (RING_SIZE_W'(unacked_r[q]) >= irq_count[q]))
      && !(run_r[q] && (irq_timer[q] != '0) && (age_r[q] >= irq_timer[q]))
      |=> !irq[q]);

    a_irq_needs_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      (unacked_r[q] == '0) |=> !irq[q]);

    a_room_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      !failed_r[q] |-> (room[q] == room_rule[q]));

    a_ring_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      !failed_r[q] |-> (ring_used[q] < cq_size[q]));

    a_unacked_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      RING_SIZE_W'(unacked_r[q]) < cq_size[q]);

  end

  a_record_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) issue |-> (issued_r == '0));

  a_record_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    issue |-> (pending_r[issue_q] != '0) && !failed_r[issue_q]);

  a_record_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    issue |-> (rec.addr == cq_base[issue_q] + {48'd0, tail_r[issue_q], 4'd0}));

  a_record_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    issue |-> (record.phase == phase_r[issue_q]));

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_lemma
    l_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      (unit_head[q] == head_r[q]) && ({1'b0, head_r[q]} < cq_size[q]));

    l_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      (unit_tail[q] == tail_r[q]) && ({1'b0, tail_r[q]} < cq_size[q]));

    l_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) unit_phase[q] == phase_r[q]);

    l_drop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) unit_drop[q] == failed_r[q]);

    l_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) unit_ahead[q] == ahead_r[q]);

    l_irq_registers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      (count_hit[q] == count_irq_r[q]) && (timer_hit[q] == timer_irq_r[q]));

    l_run :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      run_r[q] == (unacked_r[q] != '0));

    l_ahead_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      ahead_r[q] |-> open[q] && (head_r[q] == tail_inc[q]) && (unacked_r[q] == '0));

    l_ring_distance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      !ahead_r[q] |->
        (((tail_r[q] >= head_r[q]) ? RING_SIZE_W'(tail_r[q]) - RING_SIZE_W'(head_r[q])
          : RING_SIZE_W'(tail_r[q]) + cq_size[q] - RING_SIZE_W'(head_r[q]))
         == RING_SIZE_W'(unacked_r[q])));

    l_failed_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      failed_r[q] && !ahead_r[q] |-> (RING_SIZE_W'(unacked_r[q]) + 1'b1 < cq_size[q]));

    l_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) pending_r[q] <= 2'd2);

    l_pending_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      !failed_r[q] |-> (busy_count[q] == 3'(pending_r[q])) && (unit_resv_next[q] == resv_expect[q]));

    l_issued_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      issued_r[q] |-> (pending_r[q] != '0) && !failed_r[q]);

    l_issued_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
      issued_r[q] == ((rec_state == 2'd3) && (int'(sel) == q)));

  end

  l_one_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started) !(issued_r[0] && issued_r[1]));

  l_record_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started)
    (rec_state == 2'd2) |->
      (rec_held_cmd.addr == cq_base[sel] + {48'd0, tail_r[sel], 4'd0}) &&
      (rec_held_record.phase == phase_r[sel]));

endmodule

bind ipk_cmpl_formal fv_cmpl_sva u_sva (.*);
