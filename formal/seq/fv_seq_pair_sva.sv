// =============================================================================
// fv_seq_pair_sva.sv : sequencer timing isolation properties for simulation
// =============================================================================

module fv_seq_pair_sva
  import ipk_ucode_pkg::*;
#(
    parameter int unsigned COPIES = 2
) (
    input logic                         i_clk,
    input logic                         rst_n,
    input logic [COPIES-1:0][UC_AW-1:0] rom_addr,
    input logic [COPIES-1:0]            idle_ack,
    input logic [COPIES-1:0]            alu_valid,
    input logic [COPIES-1:0]            mont_valid,
    input logic [COPIES-1:0]            sys_valid,
    input logic [COPIES-1:0]            job_end,
    input logic                         alu_same,
    input logic                         mont_same,
    input logic                         sys_same
);

  a_same_fetch :
  assert property (@(posedge i_clk) disable iff (!rst_n) rom_addr[0] == rom_addr[1]);

  a_same_issue :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (alu_valid[0] == alu_valid[1]) && (mont_valid[0] == mont_valid[1]) &&
    (sys_valid[0] == sys_valid[1]) && (idle_ack[0] == idle_ack[1]));

  a_alu_public :
  assert property (@(posedge i_clk) disable iff (!rst_n) alu_valid[0] |-> alu_same);

  a_mont_public :
  assert property (@(posedge i_clk) disable iff (!rst_n) mont_valid[0] |-> mont_same);

  a_sys_public :
  assert property (@(posedge i_clk) disable iff (!rst_n) sys_valid[0] |-> sys_same);

  a_same_end :
  assert property (@(posedge i_clk) disable iff (!rst_n) job_end[0] |-> job_end[1]);

endmodule

bind fv_seq_pair fv_seq_pair_sva u_sva (.*);
