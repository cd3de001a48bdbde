// =============================================================================
// ipk_thread_wrq.sv : write queue in front of the thread port
// =============================================================================

module ipk_thread_wrq
  import ipk_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic    i_push,
    input  opaddr_t i_push_addr,
    input  word_t   i_push_data,

    output logic    o_valid,
    input  logic    i_pop,
    output opaddr_t o_addr,
    output word_t   o_data,

    output logic o_full,
    output logic o_empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  opaddr_t               addr_mem [DEPTH];
  word_t                 data_mem [DEPTH];
  logic    [  PTR_W-1:0] wr_ptr_r;
  logic    [  PTR_W-1:0] rd_ptr_r;
  logic    [COUNT_W-1:0] count_r;
  logic                  push;
  logic                  pop;

  assign push = i_push && !o_full;
  assign pop  = i_pop && o_valid;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (push) begin
      addr_mem[wr_ptr_r] <= i_push_addr;
      data_mem[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_valid = (count_r != '0);
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == DEPTH[COUNT_W-1:0]);
  assign o_addr  = addr_mem[rd_ptr_r];
  assign o_data  = data_mem[rd_ptr_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> !o_full)
  else $error("thread write queue overflow");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= DEPTH[COUNT_W-1:0])
  else $error("thread write queue count out of range");
`endif

endmodule
