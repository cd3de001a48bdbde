// =============================================================================
// ipk_sha_pkg.sv : command and stream types of the SHA-512 core
// =============================================================================

package ipk_sha_pkg;

  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------
  localparam int unsigned SHA_SEGMENTS = 2;
  localparam int unsigned SHA_SEG_WORDS_W = 4;
  localparam int unsigned SHA_MSG_BYTES_MAX = 16384;
  localparam int unsigned SHA_MSG_BYTES_W = 15;
  localparam int unsigned SHA_MSG_WORDS_W = SHA_MSG_BYTES_W - 3;

  // Whole input: both segments at their largest and the longest message
  localparam int unsigned SHA_INPUT_BYTES_W = 15;
  localparam int unsigned SHA_BITLEN_W = SHA_INPUT_BYTES_W + 3;

  // ---------------------------------------------------------------------------
  // Block and schedule
  // ---------------------------------------------------------------------------
  localparam int unsigned SHA_BLOCK_WORDS = 16;
  localparam int unsigned SHA_POS_W = 4;
  localparam int unsigned SHA_ROUND_W = 7;
  localparam int unsigned SHA_BUF_COUNT_W = SHA_POS_W + 1;
  localparam int unsigned SHA_DIGEST_WORDS = 8;
  localparam int unsigned SHA_DIGEST_IDX_W = 3;
  localparam int unsigned SHA_LEN_HI_POS = SHA_BLOCK_WORDS - 2;

  // Rounds that take the block's own words rather than the schedule
  localparam int unsigned SHA_LOAD_WORDS = 2;
  localparam int unsigned SHA_LAST_POP = SHA_BLOCK_WORDS - SHA_LOAD_WORDS - 1;
  localparam int unsigned SHA_LAST_PUSH = 80 - SHA_LOAD_WORDS - 1;

  typedef logic [SHA_SEG_WORDS_W-1:0] seg_words_t;
  typedef logic [SHA_MSG_BYTES_W-1:0] msg_bytes_t;
  typedef logic [SHA_MSG_WORDS_W-1:0] msg_words_t;
  typedef logic [SHA_INPUT_BYTES_W-1:0] input_bytes_t;
  typedef logic [SHA_BITLEN_W-1:0] bitlen_t;
  typedef logic [SHA_POS_W-1:0] block_pos_t;
  typedef logic [SHA_ROUND_W-1:0] round_t;
  typedef logic [SHA_BUF_COUNT_W-1:0] buf_count_t;
  typedef logic [2:0] byte_idx_t;
  typedef logic [1:0][WORD_W-1:0] word_pair_t;

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  typedef struct packed {
    opaddr_t    base;
    seg_words_t words;
  } sha_segment_t;

  // Segment 0 is hashed first, and a segment of zero words is skipped.
  typedef struct packed {
    sha_segment_t [SHA_SEGMENTS-1:0] seg;
    opaddr_t                         msg_base;
    msg_bytes_t                      msg_bytes;
    opaddr_t                         dst_base;
  } sha_cmd_t;

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SRC_SEG0   = 3'd0,
    SRC_SEG1   = 3'd1,
    SRC_MSG    = 3'd2,
    SRC_PAD    = 3'd3,
    SRC_ZERO   = 3'd4,
    SRC_LEN_HI = 3'd5,
    SRC_LEN_LO = 3'd6,
    SRC_DONE   = 3'd7
  } sha_src_e;

  // How the word issued in one cycle is formed two cycles later. tail counts
  // the bytes kept from memory (0 keeps all eight) and places the 0x80 byte.
  typedef struct packed {
    logic      valid;
    logic      mem;
    logic      pad;
    logic      len;
    byte_idx_t tail;
  } sha_word_tag_t;

  // ---------------------------------------------------------------------------
  // Compression steps
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    STEP_IDLE  = 3'd0,
    STEP_WAIT  = 3'd1,
    STEP_LOAD0 = 3'd2,
    STEP_LOAD1 = 3'd3,
    STEP_ROUND = 3'd4,
    STEP_FINAL = 3'd5,
    STEP_WRITE = 3'd6
  } sha_step_e;

  // Working variables a to h
  localparam int unsigned ST_A = 0;
  localparam int unsigned ST_B = 1;
  localparam int unsigned ST_C = 2;
  localparam int unsigned ST_D = 3;
  localparam int unsigned ST_E = 4;
  localparam int unsigned ST_F = 5;
  localparam int unsigned ST_G = 6;
  localparam int unsigned ST_H = 7;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------
  function automatic word_t rotr(word_t x, int unsigned n);
    return (x >> n) | (x << (WORD_W - n));
  endfunction

  function automatic word_t big_sigma0(word_t x);
    return rotr(x, 28) ^ rotr(x, 34) ^ rotr(x, 39);
  endfunction

  function automatic word_t big_sigma1(word_t x);
    return rotr(x, 14) ^ rotr(x, 18) ^ rotr(x, 41);
  endfunction

  function automatic word_t small_sigma0(word_t x);
    return rotr(x, 1) ^ rotr(x, 8) ^ (x >> 7);
  endfunction

  function automatic word_t small_sigma1(word_t x);
    return rotr(x, 19) ^ rotr(x, 61) ^ (x >> 6);
  endfunction

  function automatic word_t choose(word_t x, word_t y, word_t z);
    return (x & y) ^ (~x & z);
  endfunction

  function automatic word_t majority(word_t x, word_t y, word_t z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  // Carry-save step, sum in word 0 and carries in word 1
  function automatic word_pair_t carry_save(word_t x, word_t y, word_t z);
    word_pair_t result;
    result[0] = x ^ y ^ z;
    result[1] = majority(x, y, z) << 1;
    return result;
  endfunction

  // Carry-propagate add as a parallel prefix of six levels. A plain sum was
  // built as a ripple chain that missed the clock in the round.
  function automatic word_t prefix_add(word_t x, word_t y);
    word_t generate_bits;
    word_t propagate_bits;
    word_t half_sum;
    generate_bits  = x & y;
    propagate_bits = x ^ y;
    half_sum       = propagate_bits;
    for (int span = 1; span < WORD_W; span = span * 2) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
    end
    return half_sum ^ (generate_bits << 1);
  endfunction

  // Bytes of the last message word kept from memory
  function automatic word_t tail_keep(byte_idx_t tail);
    case (tail)
      3'd1:    return 64'hff00_0000_0000_0000;
      3'd2:    return 64'hffff_0000_0000_0000;
      3'd3:    return 64'hffff_ff00_0000_0000;
      3'd4:    return 64'hffff_ffff_0000_0000;
      3'd5:    return 64'hffff_ffff_ff00_0000;
      3'd6:    return 64'hffff_ffff_ffff_0000;
      3'd7:    return 64'hffff_ffff_ffff_ff00;
      default: return '1;
    endcase
  endfunction

  // The 0x80 byte right after the kept bytes
  function automatic word_t tail_pad(byte_idx_t tail);
    return 64'h8000_0000_0000_0000 >> {tail, 3'b000};
  endfunction

  function automatic msg_words_t msg_words(msg_bytes_t n_bytes);
    return msg_words_t'(n_bytes[SHA_MSG_BYTES_W-1:3]) + msg_words_t'(n_bytes[2:0] != '0);
  endfunction

endpackage
