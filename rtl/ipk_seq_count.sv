// =============================================================================
// ipk_seq_count.sv : public job counts of the sequencer
// =============================================================================

module ipk_seq_count
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
#(
    parameter int unsigned WIN_MIN = 2,
    parameter int unsigned WIN_MAX = 5
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_idle,
    input  logic              i_setup,
    input  logic              i_start,
    input  job_params_t       i_params,
    output job_op_e           o_opcode,
    output logic        [7:0] o_flags,
    output wcount_t           o_s,
    output nbytes_t           o_e_bytes,
    output wcount_t           o_ew,
    output wcount_t           o_xw,
    output logic        [2:0] o_stride_log,
    output uc_count_t         o_nwin_e    [WIN_MIN:WIN_MAX],
    output uc_count_t         o_nwin_x    [WIN_MIN:WIN_MAX],
    input  wcount_t           i_s_eff,
    output uc_count_t         o_dbl,
    output uc_count_t         o_sqr,
    output uc_count_t         o_ladder,
    output uc_count_t         o_lpairs,
    output uc_count_t         o_fermat,
    output uc_count_t         o_ebits
);

  localparam int unsigned RECIP3 = 21846;
  localparam int unsigned RECIP5 = 13108;

  job_op_e opcode_r;
  logic [7:0] flags_r;
  wcount_t s_r;
  nbytes_t e_bytes_r;
  wcount_t ew_r, xw_r;
  logic [2:0] stride_log_r;
  logic [12:0] nbits_e_r, nbits_x_r;
  uc_count_t nwin_e_r[WIN_MIN:WIN_MAX];
  uc_count_t nwin_x_r[WIN_MIN:WIN_MAX];
  uc_count_t ladder_r, lpairs_r, fermat_r, ebits_r;

  // ceil(bits / width) for widths 2 to 5, by multiplying with a reciprocal
  // that is exact for every bit count below 2^13
  function automatic uc_count_t window_count(logic [12:0] bits, logic [2:0] width);
    case (width)
      3'd2:    return uc_count_t'((bits + 13'd1) >> 1);
      3'd3:    return uc_count_t'(((32'(bits) + 32'd2) * RECIP3) >> 16);
      3'd4:    return uc_count_t'((bits + 13'd3) >> 2);
      default: return uc_count_t'(((32'(bits) + 32'd4) * RECIP5) >> 16);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Latched sizes and derived counts
  // ---------------------------------------------------------------------------
  // Only the opcode, the flags and the sizes are used here.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_params;
  assign unused_params = ^i_params;
  // verilator lint_on UNUSEDSIGNAL

  // The R^2 derivation doubles up from 2^(64(e-1)), e the modulus' own word
  // count, and squares with e-row products, so u = 2s + 6 - e fixes both
  // counts: u = o x 2^v with o odd gives 64 + o x 2^(v mod 2) doublings and
  // 3 + floor(v/2) pairs of squarings.
  logic [WCOUNT_W:0] u_value;
  logic [2:0] u_tz;
  logic [WCOUNT_W:0] u_odd;
  logic [12:0] nbits_s1;

  always_comb begin
    u_value = ({1'b0, s_r} << 1) + (WCOUNT_W + 1)'(6) - {1'b0, i_s_eff};
    u_tz    = 3'd7;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (u_value[bit_index]) begin
        u_tz = 3'(bit_index);
      end
    end
    u_odd    = u_value >> u_tz;
    nbits_s1 = 13'({1'b0, s_r} + 8'd1) << 6;
  end

  assign o_dbl = uc_count_t'(64) + (uc_count_t'(u_odd) << u_tz[0]);
  assign o_sqr = uc_count_t'(3) + uc_count_t'(u_tz[2:1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opcode_r     <= OP_MODEXP;
      flags_r      <= '0;
      s_r          <= '0;
      e_bytes_r    <= '0;
      ew_r         <= '0;
      xw_r         <= '0;
      stride_log_r <= 3'd5;
      nbits_e_r    <= '0;
      nbits_x_r    <= '0;
      ladder_r     <= '0;
      lpairs_r     <= '0;
      fermat_r     <= '0;
      ebits_r      <= '0;
      for (int width = WIN_MIN; width <= WIN_MAX; width++) begin
        nwin_e_r[width] <= '0;
        nwin_x_r[width] <= '0;
      end
    end else if (i_idle) begin
      if (i_start) begin
        opcode_r  <= i_params.opcode;
        flags_r   <= i_params.flags;
        s_r       <= i_params.words;
        e_bytes_r <= i_params.e_bytes;
      end
    end else if (i_setup) begin
      // Three registered steps; every value settles within SETUP_CYCLES.
      ew_r         <= wcount_t'((e_bytes_r + nbytes_t'(7)) >> 3);
      nbits_e_r    <= {e_bytes_r, 3'b000};
      stride_log_r <= (s_r <= 7'd14) ? 3'd5 : (s_r <= 7'd46) ? 3'd6 : 3'd7;
      xw_r         <= ((ew_r > s_r) ? ew_r : (s_r + 7'd1)) + 7'd1;
      nbits_x_r    <= ((nbits_e_r > nbits_s1) ? nbits_e_r : nbits_s1) + 13'd1;
      ladder_r     <= uc_count_t'(nbits_s1);
      lpairs_r     <= uc_count_t'(nbits_s1 >> 1);
      fermat_r     <= uc_count_t'(s_r) << 4;
      ebits_r      <= uc_count_t'(nbits_e_r) + uc_count_t'(1);
      for (int width = WIN_MIN; width <= WIN_MAX; width++) begin
        nwin_e_r[width] <= window_count(nbits_e_r, 3'(width));
        nwin_x_r[width] <= window_count(nbits_x_r, 3'(width));
      end
    end
  end

  assign o_opcode     = opcode_r;
  assign o_flags      = flags_r;
  assign o_s          = s_r;
  assign o_e_bytes    = e_bytes_r;
  assign o_ew         = ew_r;
  assign o_xw         = xw_r;
  assign o_stride_log = stride_log_r;
  assign o_nwin_e     = nwin_e_r;
  assign o_nwin_x     = nwin_x_r;
  assign o_ladder     = ladder_r;
  assign o_lpairs     = lpairs_r;
  assign o_fermat     = fermat_r;
  assign o_ebits      = ebits_r;

endmodule
