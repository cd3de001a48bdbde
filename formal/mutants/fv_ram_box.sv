// =============================================================================
// fv_ram_box.sv : RAM array left as a box in equivalence proofs
// =============================================================================

(* blackbox *)
module fv_ram_box #(
    parameter int unsigned AW    = 8,
    parameter int unsigned WIDTH = 65
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);
endmodule
