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

  localparam int unsigned LIMBS = 4;
  localparam int unsigned LIMB_W = WORD_W / LIMBS;
  localparam int unsigned PP_W = 2 * LIMB_W;
  localparam int unsigned ROW_W = WORD_W + LIMB_W;
  localparam int unsigned HALF_W = WORD_W + 2 * LIMB_W;

  // ---------------------------------------------------------------------------
  // Stage 1: limb products
  // ---------------------------------------------------------------------------
  logic [PP_W-1:0] part_r[LIMBS][LIMBS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LIMBS; i++) begin
      for (int j = 0; j < LIMBS; j++) begin
        part_r[i][j] <= PP_W'(i_a[i*LIMB_W+:LIMB_W]) * PP_W'(i_b[j*LIMB_W+:LIMB_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: one row per limb of a
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] row_r[LIMBS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LIMBS; i++) begin
      row_r[i] <= (ROW_W'(part_r[i][0]))
                + (ROW_W'(part_r[i][1]) << LIMB_W)
                + (ROW_W'(part_r[i][2]) << (2 * LIMB_W))
                + (ROW_W'(part_r[i][3]) << (3 * LIMB_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: pairs of rows
  // ---------------------------------------------------------------------------
  logic [HALF_W-1:0] half_r[2];

  always_ff @(posedge i_clk) begin
    half_r[0] <= HALF_W'(row_r[0]) + (HALF_W'(row_r[1]) << LIMB_W);
    half_r[1] <= HALF_W'(row_r[2]) + (HALF_W'(row_r[3]) << LIMB_W);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: product
  // ---------------------------------------------------------------------------
  logic [2*WORD_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r <= (2 * WORD_W)'(half_r[0]) + ((2 * WORD_W)'(half_r[1]) << (2 * LIMB_W));
  end

  assign o_p = product_r;

`ifndef SYNTHESIS
  initial begin
    assert (WORD_W % LIMBS == 0)
    else $fatal(1, "word width must be a multiple of four");
  end
`endif

endmodule
