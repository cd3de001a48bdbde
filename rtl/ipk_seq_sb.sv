// =============================================================================
// ipk_seq_sb.sv : sequencer scoreboard of written words per register
// =============================================================================

module ipk_seq_sb
  import ipk_pkg::*;
  import ipk_ucode_pkg::*;
#(
    parameter int unsigned EARLY_WORDS = 2,
    parameter int unsigned TRAIN_NUM_W = 3
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic         [2:0] i_stride_log,
    // Write strobes of the units
    input  logic               i_arr_wr_valid,
    input  opaddr_t            i_arr_wr_addr,
    input  logic         [1:0] i_alu_wr_valid,
    input  opaddr_t      [1:0] i_alu_wr_addr,
    // Destination of an issued instruction
    input  logic               i_set,
    input  uc_reg_id_t         i_set_id,
    input  uc_words_t          i_set_words,
    input  uc_stream_e         i_set_stream,
    // First result of a two-operation train, at the train's issue
    input  logic               i_two_fire,
    input  uc_reg_id_t         i_two_id,
    // Registers read by issued work
    input  logic               i_mont_read,
    input  uc_reg_mask_t       i_mont_read_mask,
    input  logic               i_mont_src_done,
    input  logic               i_alu_read,
    input  uc_reg_mask_t       i_alu_read_mask,
    input  logic               i_alu_quiet,
    // Register state
    output uc_reg_mask_t       o_ready,
    output uc_reg_mask_t       o_early,
    output uc_reg_mask_t       o_rd_arr,
    output uc_reg_mask_t       o_rd_alu
);

  localparam int unsigned PORTS = 3;
  localparam int unsigned WIDE_ID_W = REG_ID_W + 1;

  logic                     pend_r   [NUM_REGS];
  uc_words_t                count_r  [NUM_REGS];
  uc_words_t                target_r [NUM_REGS];
  uc_stream_e               stream_r [NUM_REGS];
  uc_reg_mask_t             rd_arr_r;
  uc_reg_mask_t             rd_alu_r;
  logic         [PORTS-1:0] wr_vld_r;
  uc_reg_id_t               wr_id_r  [   PORTS];

  // ---------------------------------------------------------------------------
  // Write strobes
  // ---------------------------------------------------------------------------
  // Returns {valid, id}; addresses in the slack between registers of the top
  // stride belong to no register.
  function automatic logic [WIDE_ID_W:0] strobe_id(opaddr_t addr, logic [2:0] stride_log);
    logic [WIDE_ID_W-1:0] id;
    if (addr >= opaddr_t'(REGION1_BASE)) begin
      return {1'b1, WIDE_ID_W'(REGION1_ID)};
    end
    if (addr >= opaddr_t'(REGION0_BASE)) begin
      return {1'b1, WIDE_ID_W'(REGION0_ID)};
    end
    id = WIDE_ID_W'(addr >> stride_log);
    return {(id < WIDE_ID_W'(REGION0_ID)), id};
  endfunction

  always_ff @(posedge i_clk) begin
    logic [WIDE_ID_W:0] decoded[PORTS];
    decoded[0] = strobe_id(i_arr_wr_addr, i_stride_log);
    decoded[1] = strobe_id(i_alu_wr_addr[0], i_stride_log);
    decoded[2] = strobe_id(i_alu_wr_addr[1], i_stride_log);
    if (!i_rst_n) begin
      wr_vld_r <= '0;
      for (int port = 0; port < PORTS; port++) begin
        wr_id_r[port] <= '0;
      end
    end else begin
      wr_vld_r[0] <= i_arr_wr_valid && decoded[0][WIDE_ID_W];
      wr_vld_r[1] <= i_alu_wr_valid[0] && decoded[1][WIDE_ID_W];
      wr_vld_r[2] <= i_alu_wr_valid[1] && decoded[2][WIDE_ID_W];
      for (int port = 0; port < PORTS; port++) begin
        wr_id_r[port] <= decoded[port][REG_ID_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word counts
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int index = 0; index < NUM_REGS; index++) begin
      o_ready[index] = !pend_r[index];
      case (stream_r[index])
        STREAM_ONE: o_early[index] = count_r[index] >= uc_words_t'(EARLY_WORDS);
        STREAM_TWO:
        o_early[index] = count_r[index] >= (target_r[index] >> 1) + uc_words_t'(EARLY_WORDS);
        default: o_early[index] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int index = 0; index < NUM_REGS; index++) begin
        pend_r[index]   <= 1'b0;
        stream_r[index] <= STREAM_NONE;
        count_r[index]  <= '0;
        target_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_REGS; index++) begin
        uc_words_t count_next;
        count_next = count_r[index];
        for (int port = 0; port < PORTS; port++) begin
          if (wr_vld_r[port] && (wr_id_r[port] == uc_reg_id_t'(index))) begin
            count_next = count_next + uc_words_t'(1);
          end
        end
        if (i_set && (i_set_id == uc_reg_id_t'(index))) begin
          pend_r[index]   <= (i_set_words != '0);
          stream_r[index] <= i_set_stream;
          count_r[index]  <= '0;
          target_r[index] <= i_set_words;
        end else begin
          count_r[index] <= count_next;
          if (count_next >= target_r[index]) begin
            pend_r[index] <= 1'b0;
          end
          if (i_two_fire && (i_two_id == uc_reg_id_t'(index))) begin
            stream_r[index] <= STREAM_TWO;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Array reads
  // ---------------------------------------------------------------------------
  // Trains are numbered in issue order, and the array reports the end of their
  // source reads in the same order. A register keeps the number of the last
  // train that reads it and is released by that train's report. Only reset
  // clears the numbers, because only reset drops the array's reports.
  typedef logic [TRAIN_NUM_W-1:0] train_num_t;

  train_num_t issued_r;
  train_num_t reported_r;
  train_num_t reader_r[NUM_REGS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r   <= '0;
      reported_r <= '0;
    end else begin
      if (i_mont_read) begin
        issued_r <= issued_r + train_num_t'(1);
      end
      if (i_mont_src_done) begin
        reported_r <= reported_r + train_num_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_REGS; index++) begin
        reader_r[index] <= '0;
      end
    end else if (i_mont_read) begin
      for (int index = 0; index < NUM_REGS; index++) begin
        if (i_mont_read_mask[index]) begin
          reader_r[index] <= issued_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_arr_r <= '0;
    end else begin
      for (int index = 0; index < NUM_REGS; index++) begin
        if (i_mont_read && i_mont_read_mask[index]) begin
          rd_arr_r[index] <= 1'b1;
        end else if (i_mont_src_done && (reader_r[index] == reported_r)) begin
          rd_arr_r[index] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALU reads
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_alu_r <= '0;
    end else if (i_alu_read) begin
      rd_alu_r <= rd_alu_r | i_alu_read_mask;
    end else if (i_alu_quiet) begin
      rd_alu_r <= '0;
    end
  end

  assign o_rd_arr = rd_arr_r;
  assign o_rd_alu = rd_alu_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  uc_reg_mask_t pend_vec;
  uc_reg_mask_t strobe_hit;

  always_comb begin
    for (int index = 0; index < NUM_REGS; index++) begin
      pend_vec[index]   = pend_r[index];
      strobe_hit[index] = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if (wr_vld_r[port] && (wr_id_r[port] == uc_reg_id_t'(index))) begin
          strobe_hit[index] = 1'b1;
        end
      end
    end
  end

  // Every counted write belongs to an outstanding writer of its register
  a_strobe_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (strobe_hit & ~pend_vec) == '0);

  // A new writer only follows a complete one
  a_set_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_set |-> !pend_r[i_set_id]);

  // Trains waiting for their report keep distinct numbers, and every report
  // belongs to one of them
  train_num_t unreported;
  assign unreported = issued_r - reported_r;

  a_train_numbers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mont_read |-> unreported != '1);
  a_report_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mont_src_done |-> unreported != '0);
`endif

endmodule
