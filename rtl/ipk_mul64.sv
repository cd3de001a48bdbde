// =============================================================================
// ipk_mul64.sv : four-stage pipelined word multiplier
// =============================================================================

module ipk_mul64 #(
    parameter int unsigned WORD_W = 64
) (
    input  logic                i_clk,
    input  logic [  WORD_W-1:0] i_a,
    input  logic [  WORD_W-1:0] i_b,
    output logic [2*WORD_W-1:0] o_p
);

  localparam int unsigned LIMBS = 8;
  localparam int unsigned LIMB_W = WORD_W / LIMBS;
  localparam int unsigned ROW_W = WORD_W + LIMB_W;
  localparam int unsigned PAIR_W = WORD_W + 2 * LIMB_W;
  localparam int unsigned QUAD_W = WORD_W + 4 * LIMB_W;

  // ---------------------------------------------------------------------------
  // Stage 1: one row per limb of a
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] row_r[LIMBS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LIMBS; i++) begin
      row_r[i] <= ROW_W'(i_a[i*LIMB_W+:LIMB_W]) * ROW_W'(i_b);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: pairs of rows
  // ---------------------------------------------------------------------------
  logic [PAIR_W-1:0] pair_r[LIMBS/2];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LIMBS / 2; i++) begin
      pair_r[i] <= PAIR_W'(row_r[2*i]) + (PAIR_W'(row_r[2*i+1]) << LIMB_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: quads of rows
  // ---------------------------------------------------------------------------
  logic [QUAD_W-1:0] quad_r[LIMBS/4];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LIMBS / 4; i++) begin
      quad_r[i] <= QUAD_W'(pair_r[2*i]) + (QUAD_W'(pair_r[2*i+1]) << (2 * LIMB_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: product
  // ---------------------------------------------------------------------------
  logic [2*WORD_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r <= (2 * WORD_W)'(quad_r[0]) + ((2 * WORD_W)'(quad_r[1]) << (4 * LIMB_W));
  end

  assign o_p = product_r;

`ifndef SYNTHESIS
  initial begin
    assert (WORD_W % LIMBS == 0)
    else $fatal(1, "word width must be a multiple of eight");
  end
`endif

endmodule
