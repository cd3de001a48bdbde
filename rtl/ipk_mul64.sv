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

  // The partial products are reduced in carry-save form over the first two
  // stages, and the final add is split over the last three, so that no stage
  // holds more than a 48-bit add.
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = WORD_W / GROUP;
  localparam int unsigned GROUP_W = WORD_W + GROUP;
  localparam int unsigned PROD_W = 2 * WORD_W;
  localparam int unsigned LOW_W = WORD_W / 2;
  localparam int unsigned UPPER_W = 2 * WORD_W - LOW_W;
  localparam int unsigned MID_W = 3 * WORD_W / 4;
  localparam int unsigned HIGH_W = UPPER_W - MID_W;
  localparam int unsigned VECTORS = 2 * GROUPS;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PROD_W-1:0] prod_t;

  // ---------------------------------------------------------------------------
  // Stage 1: eight bit rows per group reduced to two vectors
  // ---------------------------------------------------------------------------
  group_t group_sum_r  [GROUPS];
  group_t group_carry_r[GROUPS];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_t row[GROUP];
      group_t sum_a;
      group_t carry_a;
      group_t sum_b;
      group_t carry_b;
      group_t sum_c;
      group_t carry_c;
      group_t sum_d;
      group_t carry_d;
      for (int i = 0; i < GROUP; i++) begin
        row[i] = i_a[g*GROUP+i] ? (GROUP_W'(i_b) << i) : '0;
      end
      // 8 to 6
      sum_a   = row[0] ^ row[1] ^ row[2];
      carry_a = ((row[0] & row[1]) | (row[0] & row[2]) | (row[1] & row[2])) << 1;
      sum_b   = row[3] ^ row[4] ^ row[5];
      carry_b = ((row[3] & row[4]) | (row[3] & row[5]) | (row[4] & row[5])) << 1;
      // 6 to 4
      sum_c   = sum_a ^ carry_a ^ sum_b;
      carry_c = ((sum_a & carry_a) | (sum_a & sum_b) | (carry_a & sum_b)) << 1;
      sum_d   = carry_b ^ row[6] ^ row[7];
      carry_d = ((carry_b & row[6]) | (carry_b & row[7]) | (row[6] & row[7])) << 1;
      // 4 to 3 to 2
      sum_a   = sum_c ^ carry_c ^ sum_d;
      carry_a = ((sum_c & carry_c) | (sum_c & sum_d) | (carry_c & sum_d)) << 1;
      group_sum_r[g]   <= sum_a ^ carry_a ^ carry_d;
      group_carry_r[g] <= ((sum_a & carry_a) | (sum_a & carry_d) | (carry_a & carry_d)) << 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: all group vectors reduced to two, low quarter added
  // ---------------------------------------------------------------------------

  logic [  LOW_W-1:0] low_r;
  logic               low_carry_r;
  logic [UPPER_W-1:0] upper_sum_r;
  logic [UPPER_W-1:0] upper_carry_r;

  always_ff @(posedge i_clk) begin
    prod_t vector[VECTORS];
    prod_t tree_sum;
    prod_t tree_carry;
    int    count;
    for (int g = 0; g < GROUPS; g++) begin
      vector[2*g]   = prod_t'(group_sum_r[g]) << (g * GROUP);
      vector[2*g+1] = prod_t'(group_carry_r[g]) << (g * GROUP);
    end
    count = VECTORS;
    for (int level = 0; level < VECTORS; level++) begin
      if (count > 2) begin
        int next;
        next = 0;
        for (int i = 0; i + 2 < count; i += 3) begin
          prod_t first;
          prod_t second;
          prod_t third;
          first          = vector[i];
          second         = vector[i+1];
          third          = vector[i+2];
          vector[next]   = first ^ second ^ third;
          vector[next+1] = ((first & second) | (first & third) | (second & third)) << 1;
          next           = next + 2;
        end
        for (int i = count - (count % 3); i < count; i++) begin
          vector[next] = vector[i];
          next         = next + 1;
        end
        count = next;
      end
    end
    tree_sum   = vector[0];
    tree_carry = (count > 1) ? vector[1] : '0;
    {low_carry_r, low_r} <= (LOW_W + 1)'(tree_sum[LOW_W-1:0]) + (LOW_W + 1)'(tree_carry[LOW_W-1:0]);
    upper_sum_r <= tree_sum[PROD_W-1:LOW_W];
    upper_carry_r <= tree_carry[PROD_W-1:LOW_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 3: middle part
  // ---------------------------------------------------------------------------
  logic [ LOW_W-1:0] low_hold_r;
  logic [ MID_W-1:0] mid_r;
  logic              mid_carry_r;
  logic [HIGH_W-1:0] high_sum_r;
  logic [HIGH_W-1:0] high_carry_r;

  always_ff @(posedge i_clk) begin
    low_hold_r <= low_r;
    {mid_carry_r, mid_r} <= (MID_W + 1)'(upper_sum_r[MID_W-1:0])
                          + (MID_W + 1)'(upper_carry_r[MID_W-1:0]) + (MID_W + 1)'(low_carry_r);
    high_sum_r <= upper_sum_r[UPPER_W-1:MID_W];
    high_carry_r <= upper_carry_r[UPPER_W-1:MID_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 4: high part
  // ---------------------------------------------------------------------------
  prod_t product_r;

  always_ff @(posedge i_clk) begin
    product_r <= {high_sum_r + high_carry_r + HIGH_W'(mid_carry_r), mid_r, low_hold_r};
  end

  assign o_p = product_r;

`ifndef SYNTHESIS
  initial begin
    assert (WORD_W % GROUP == 0)
    else $fatal(1, "word width must be a multiple of eight");
  end
`endif

endmodule
