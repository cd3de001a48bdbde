// =============================================================================
// fv_keystore_sva.sv : key store ownership properties for simulation
// =============================================================================

module fv_keystore_sva
  import ipk_pkg::*;
#(
    parameter int unsigned LEFT_W  = SLOT_AW + 1,
    parameter int unsigned GAP_W   = 3,
    parameter int unsigned GAP_MAX = 2
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic  [NUM_THREADS-1:0]             key_req_ready,
    input logic  [NUM_THREADS-1:0]             key_word_valid,
    input word_t [NUM_THREADS-1:0]             key_word,
    input logic  [NUM_THREADS-1:0]             key_done,
    input logic  [NUM_THREADS-1:0]             key_ok,
    input logic  [NUM_THREADS-1:0]             hold_r,
    input logic  [NUM_THREADS-1:0]             write_r,
    input logic  [NUM_THREADS-1:0]             kput_ready,
    input logic  [NUM_THREADS-1:0]             allowed_r,
    input logic  [NUM_THREADS-1:0]             closed_r,
    input logic  [NUM_THREADS-1:0][LEFT_W-1:0] left_r,
    input logic  [NUM_THREADS-1:0][ GAP_W-1:0] gap_r,
    input word_t [NUM_THREADS-1:0]             expect_word,
    input logic  [NUM_THREADS-1:0]             dut_tracked,
    input logic  [NUM_THREADS-1:0]             dut_echo,
    input logic  [NUM_THREADS-1:0]             dut_held,
    input logic  [NUM_THREADS-1:0]             dut_kind
);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_word_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      key_word_valid[t] |-> hold_r[t] && allowed_r[t] && !closed_r[t]);

    a_word_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      key_word_valid[t] |-> (left_r[t] != '0));

    a_word_from_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      key_word_valid[t] |-> (key_word[t] == expect_word[t]));

    a_word_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !key_word_valid[t] |-> (key_word[t] == '0));

    a_put_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kput_ready[t] |-> hold_r[t] && write_r[t] && allowed_r[t] && (left_r[t] != '0));

    a_ok_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      key_done[t] && key_ok[t] |-> allowed_r[t] && !closed_r[t] && (left_r[t] == '0));

    a_done_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) key_done[t] |-> hold_r[t]);

    a_dut_tracked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_tracked[t]);

    a_dut_echo :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_echo[t]);

    a_dut_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_held[t]);

    a_dut_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_kind[t]);

    a_one_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_r[t] && !key_done[t] |-> !key_req_ready[t]);

    a_burst_runs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_r[t] |-> (gap_r[t] <= GAP_W'(GAP_MAX)));
  end

endmodule

bind fv_keystore fv_keystore_sva u_sva (.*);
