// =============================================================================
// fv_mul.sv : word multiplier against a four-stage product
// =============================================================================

module fv_mul #(
    parameter  int unsigned FV_WORD_W = 8,
    localparam int unsigned W         = FV_WORD_W
) (
    input logic         i_clk,
    input logic [W-1:0] i_a,
    input logic [W-1:0] i_b
);

  localparam int unsigned LATENCY = 4;

  logic [2*W-1:0] product;
  logic [2*W-1:0] expect_r[LATENCY];
  logic [    2:0] fill_r = '0;

  ipk_mul64 #(
      .WORD_W(W)
  ) u_mul (
      .i_clk(i_clk),
      .i_a  (i_a),
      .i_b  (i_b),
      .o_p  (product)
  );

  always_ff @(posedge i_clk) begin
    expect_r[0] <= (2 * W)'(i_a) * (2 * W)'(i_b);
    for (int stage = 1; stage < int'(LATENCY); stage++) begin
      expect_r[stage] <= expect_r[stage-1];
    end
    if (fill_r != 3'(LATENCY)) begin
      fill_r <= fill_r + 3'd1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (fill_r == 3'(LATENCY)) begin
      assert (product == expect_r[LATENCY-1]);
    end
  end
`else
  a_product :
  assert property (@(posedge i_clk) (fill_r == 3'(LATENCY)) |-> (product == expect_r[LATENCY-1]))
  else $error("multiplier product differs from a·b four cycles earlier");
`endif

endmodule
