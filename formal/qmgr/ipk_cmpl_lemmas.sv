// =============================================================================
// ipk_cmpl_lemmas.sv : completion-buffer lemmas shared by both harnesses
// =============================================================================

module ipk_cmpl_lemmas
  import ipk_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            started,
    input logic      [          1:0]                       oldest,
    input logic      [          1:0]                       alloc,
    input logic      [          1:0][1:0]                  busy,
    input logic      [          1:0][1:0]                  finished,
    input logic      [          1:0][1:0][NUM_THREADS-1:0] holder,
    input logic      [NUM_THREADS:0]                       slot_valid,
    input queue_id_t [NUM_THREADS:0]                       slot_q,
    input queue_id_t                                       sel_q,
    input logic      [          1:0]                       rec_state,
    input logic                                            rec_held,
    input logic      [          1:0]                       drop
);

  localparam int unsigned QUEUES = 2;

  logic [QUEUES-1:0][2:0] busy_count;
  logic                   sel;

  assign sel = sel_q[0];

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      busy_count[q] = 3'(busy[q][0]) + 3'(busy[q][1]);
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // The same lemmas run as concurrent SVA in fv_cmpl_lemmas_sva, which both
  // harness benches bind into this module for the simulator.
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        assert (alloc[q] == (oldest[q] ^ (busy_count[q] == 3'd1)));
        assert ((busy_count[q] == '0) || busy[q][oldest[q]]);
        for (int e = 0; e < 2; e++) begin
          assert (!finished[q][e] || busy[q][e]);
          assert (!(busy[q][e] && !finished[q][e]) || (holder[q][e] != '0));
          assert (!(holder[q][e][0] && holder[q][e][1]));
          for (int t = 0; t < NUM_THREADS; t++) begin
            assert (!holder[q][e][t] || (busy[q][e] && !finished[q][e]));
          end
        end
      end
      for (int s = 0; s < NUM_THREADS + 1; s++) begin
        assert (!slot_valid[s] || (int'(slot_q[s]) < QUEUES));
      end
      assert (int'(sel_q) < QUEUES);
      assert ((rec_state == 2'd0) || (busy[sel][oldest[sel]] && finished[sel][oldest[sel]]));
      assert ((rec_state == 2'd2) == rec_held);
      assert ((rec_state < 2'd2) || !drop[sel]);
    end
  end
`endif

endmodule
