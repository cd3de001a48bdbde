// =============================================================================
// ipk_tb_gate_mem.sv : stand-in memories for the netlist's fault scripts
// =============================================================================

// The netlist has no RAM arrays by these names, so the top-level bench's
// fault scripts write here instead. Only scripts without fault injection run
// on the netlist.
`define IPK_TB_OPMEM_MEM(thread, bank) tb_top.u_gate_mem.opmem[thread][bank]
`define IPK_TB_KEYSTORE_MEM tb_top.u_gate_mem.keystore
`define IPK_TB_STAGE_MEM(thread) tb_top.u_gate_mem.stage[thread]

module ipk_tb_gate_mem;
  import ipk_pkg::*;

  localparam int unsigned BANK_ROWS = OPMEM_WORDS / OPMEM_BANKS;

  logic [WORD_W:0] opmem   [NUM_THREADS][OPMEM_BANKS][BANK_ROWS];
  logic [WORD_W:0] stage   [NUM_THREADS][64];
  logic [WORD_W:0] keystore[2048];
endmodule

bind tb_top ipk_tb_gate_mem u_gate_mem ();
