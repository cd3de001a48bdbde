// =============================================================================
// ipk_thread_decode.sv : descriptor checks and word count
// =============================================================================

module ipk_thread_decode
  import ipk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_valid,
    input logic [ 7:0] i_opcode,
    input logic [ 7:0] i_flags,
    input logic [12:0] i_reserved0,
    input logic [15:0] i_n_bytes,
    input logic [15:0] i_e_bytes,
    input logic        i_reserved_nonzero,

    output logic    o_valid,
    output logic    o_malformed,
    output wcount_t o_words
);

  // ---------------------------------------------------------------------------
  // Job classes
  // ---------------------------------------------------------------------------
  logic [ 7:0] opcode;
  logic [15:0] n_bytes;
  logic [15:0] e_bytes;
  logic [16:0] n_bytes_x2;
  logic        key_slot;
  logic        gen_point;

  logic        op_known;
  logic        op_mod;
  logic        op_ecc;
  logic        op_x25519;
  logic        op_ed25519;
  logic        key_slot_allowed;
  logic        gen_point_allowed;

  assign opcode = i_opcode;
  assign n_bytes = i_n_bytes;
  assign e_bytes = i_e_bytes;
  assign n_bytes_x2 = {n_bytes, 1'b0};
  assign key_slot = i_flags[FLAG_KEY_SLOT];
  assign gen_point = i_flags[FLAG_GEN_POINT];

  assign op_mod = (opcode >= OP_MODEXP) && (opcode <= OP_MODINV);
  assign op_ecc = (opcode >= OP_ECDSA_SIGN) && (opcode <= OP_ECDH);
  assign op_x25519 = (opcode == OP_X25519);
  assign op_ed25519 = (opcode == OP_ED25519_SIGN) || (opcode == OP_ED25519_PUBKEY);
  assign op_known = op_mod || op_ecc || op_x25519 || op_ed25519;

  assign key_slot_allowed  = (opcode == OP_RSA_CRT) || (opcode == OP_ECDSA_SIGN) ||
                             (opcode == OP_ECDH) || op_ed25519;
  assign gen_point_allowed = (opcode == OP_ECDH);

  // ---------------------------------------------------------------------------
  // Field checks
  // ---------------------------------------------------------------------------
  logic flags_ok;
  logic n_ok;
  logic e_ok;
  logic malformed;

  assign flags_ok = (i_flags[7:2] == '0) &&
                    (!key_slot || key_slot_allowed) &&
                    (!gen_point || gen_point_allowed);

  always_comb begin
    n_ok = 1'b0;
    if (op_mod) begin
      n_ok = (n_bytes >= 16'd16) && (n_bytes <= 16'd512);
      if (opcode == OP_RSA_CRT) begin
        n_ok = n_ok && !n_bytes[0];
      end
    end else if (op_ecc) begin
      n_ok = (n_bytes >= 16'd24) && (n_bytes <= 16'd66);
    end else if (op_x25519 || op_ed25519) begin
      n_ok = (n_bytes == 16'd32);
    end
  end

  // The exponent length is checked only where the job type reads it. MODRED
  // is also capped at 512 bytes, the longest string one load can carry.
  always_comb begin
    case (opcode)
      OP_MODEXP, OP_DH: e_ok = (e_bytes != '0) && (e_bytes <= 16'd512);
      OP_RSA_CRT: e_ok = key_slot || ((e_bytes != '0) && (e_bytes <= 16'd512));
      OP_MODRED: e_ok = (e_bytes != '0) && (e_bytes <= 16'd512) && ({1'b0, e_bytes} <= n_bytes_x2);
      OP_ECDSA_SIGN, OP_ECDSA_VERIFY: e_ok = (e_bytes != '0) && (e_bytes <= 16'd66);
      OP_ED25519_SIGN: e_ok = (e_bytes <= ED25519_MSG_MAX_BYTES);
      default: e_ok = 1'b1;
    endcase
  end

  assign malformed = !op_known || (i_reserved0 != '0) || !flags_ok || !n_ok || !e_ok ||
                     i_reserved_nonzero;

  // ---------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------
  // Words are ceil(L/8) with a floor of two. Lengths beyond 512 are malformed,
  // so only the low ten bits of L matter.
  wcount_t words;

  assign words = job_words(n_bytes[BYTES_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid     <= 1'b0;
      o_malformed <= 1'b0;
      o_words     <= '0;
    end else begin
      o_valid <= i_valid;
      if (i_valid) begin
        o_malformed <= malformed;
        o_words     <= words;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_words_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !o_malformed |-> (o_words >= 2) && (o_words <= wcount_t'(MAX_WORDS)))
  else $error("decoded word count out of range");
`endif

endmodule
