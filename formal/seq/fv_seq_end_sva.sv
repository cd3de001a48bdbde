// =============================================================================
// fv_seq_end_sva.sv : job end of both sequencer copies in one cycle
// =============================================================================

module fv_seq_end_sva (
    input logic       i_clk,
    input logic       rst_n,
    input logic [1:0] job_end
);

  // a_same_end of the pair's own bind file takes copy 0 first
  a_same_end_back :
  assert property (@(posedge i_clk) disable iff (!rst_n) job_end[1] |-> job_end[0]);

endmodule

bind fv_seq_pair fv_seq_end_sva u_end_sva (.*);
