// =============================================================================
// ipk_dma_rd_ctx.sv : per-thread read bursts, reorder buffer and packing
// =============================================================================

module ipk_dma_rd_ctx
  import ipk_pkg::*;
#(
    localparam int unsigned REGIONS  = RD_IDS_PER_THREAD,
    localparam int unsigned REGION_W = $clog2(RD_IDS_PER_THREAD)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_cmd_valid,
    output logic     o_cmd_ready,
    input  dma_cmd_t i_cmd,

    output logic            o_word_valid,
    input  logic            i_word_ready,
    output dma_widx_t       o_word_index,
    output word_t           o_word,
    output logic            o_done,
    output logic      [1:0] o_resp,

    output logic                o_ar_req,
    output logic [REGION_W-1:0] o_ar_region,
    output logic [  AXI_AW-1:0] o_ar_addr,
    output logic [         7:0] o_ar_len,
    input  logic                i_ar_take,

    input logic                i_r_valid,
    input logic [REGION_W-1:0] i_r_region,
    input logic [  AXI_DW-1:0] i_r_data,
    input logic [         1:0] i_r_resp,
    input logic                i_r_last
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned BEAT_B = AXI_DW / 8;
  localparam int unsigned BADDR_W = AXI_AW - $clog2(BEAT_B);
  localparam int unsigned NBEATS_W = 11;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned BIDX_W = 4;
  localparam int unsigned BANK_AW = REGION_W + BIDX_W - 1;
  localparam int unsigned BANK_D = 1 << BANK_AW;
  localparam int unsigned QBYTES = 32;
  localparam int unsigned QCNT_W = 6;
  localparam int unsigned NWORDS_W = 12;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Command entries
  logic [   ENTRIES-1:0]                ent_valid_r;
  logic [   ENTRIES-1:0]                ent_valid_nxt;
  logic [   ENTRIES-1:0]                ent_pend_r;
  logic [   ENTRIES-1:0]                ent_pend_nxt;
  logic [   ENTRIES-1:0]                ent_err_r;
  logic [   ENTRIES-1:0]                ent_err_nxt;
  logic [   ENTRIES-1:0][          1:0] ent_resp_r;
  logic [   ENTRIES-1:0][          1:0] ent_resp_nxt;
  logic [   ENTRIES-1:0][  BADDR_W-1:0] ent_baddr_r;
  logic [   ENTRIES-1:0][  BADDR_W-1:0] ent_baddr_nxt;
  logic [   ENTRIES-1:0][ NBEATS_W-1:0] ent_rem_r;
  logic [   ENTRIES-1:0][ NBEATS_W-1:0] ent_rem_nxt;
  logic [   ENTRIES-1:0][ NBEATS_W-1:0] ent_nbeats_r;
  logic [   ENTRIES-1:0][ NBEATS_W-1:0] ent_nbeats_nxt;
  logic [   ENTRIES-1:0][          3:0] ent_off_r;
  logic [   ENTRIES-1:0][          3:0] ent_off_nxt;
  logic [   ENTRIES-1:0][DMA_LEN_W-1:0] ent_len_m1_r;
  logic [   ENTRIES-1:0][DMA_LEN_W-1:0] ent_len_m1_nxt;
  logic [   ENTRIES-1:0]                ent_raw_r;
  logic [   ENTRIES-1:0]                ent_raw_nxt;
  logic [   ENTRIES-1:0]                ent_stream_r;
  logic [   ENTRIES-1:0]                ent_stream_nxt;
  logic [   ENTRIES-1:0]                ent_empty_r;
  logic [   ENTRIES-1:0]                ent_empty_nxt;
  logic [   ENTRY_W-1:0]                acc_ptr_r;
  logic [   ENTRY_W-1:0]                acc_ptr_nxt;
  logic [   ENTRY_W-1:0]                iss_ptr_r;
  logic [   ENTRY_W-1:0]                iss_ptr_nxt;
  logic [   ENTRY_W-1:0]                del_ptr_r;
  logic [   ENTRY_W-1:0]                del_ptr_nxt;
  logic [   ENTRIES-1:0]                ent_rdone_r;
  logic [   ENTRIES-1:0]                ent_rdone_nxt;

  // Reorder regions, one per read ID
  logic [   REGIONS-1:0]                reg_busy_r;
  logic [   REGIONS-1:0]                reg_busy_nxt;
  logic [   REGIONS-1:0][   BIDX_W-1:0] reg_len_m1_r;
  logic [   REGIONS-1:0][   BIDX_W-1:0] reg_len_m1_nxt;
  logic [   REGIONS-1:0][  BURST_W-1:0] reg_cnt_r;
  logic [   REGIONS-1:0][  BURST_W-1:0] reg_cnt_nxt;
  logic [   REGIONS-1:0][  ENTRY_W-1:0] reg_entry_r;
  logic [   REGIONS-1:0][  ENTRY_W-1:0] reg_entry_nxt;
  logic [  REGION_W-1:0]                alloc_ptr_r;
  logic [  REGION_W-1:0]                alloc_ptr_nxt;

  // Reader
  logic [   ENTRY_W-1:0]                rd_ptr_r;
  logic [   ENTRY_W-1:0]                rd_ptr_nxt;
  logic [  REGION_W-1:0]                rd_region_r;
  logic [  REGION_W-1:0]                rd_region_nxt;
  logic [    BIDX_W-1:0]                rd_beat_r;
  logic [    BIDX_W-1:0]                rd_beat_nxt;
  logic [  NBEATS_W-1:0]                rd_cmd_beat_r;
  logic [  NBEATS_W-1:0]                rd_cmd_beat_nxt;

  // Beat stage at the bank outputs
  logic                                 bs_valid_r;
  logic                                 bs_valid_nxt;
  logic                                 bs_bank_r;
  logic                                 bs_bank_nxt;
  logic [   ENTRY_W-1:0]                bs_entry_r;
  logic [   ENTRY_W-1:0]                bs_entry_nxt;
  logic [           3:0]                bs_lo_r;
  logic [           3:0]                bs_lo_nxt;
  logic [           4:0]                bs_hi_r;
  logic [           4:0]                bs_hi_nxt;
  logic [           2:0]                bs_tail_r;
  logic [           2:0]                bs_tail_nxt;

  // Packer
  logic                                 pk_active_r;
  logic                                 pk_active_nxt;
  logic [    QBYTES-1:0][          7:0] pk_q_r;
  logic [    QBYTES-1:0][          7:0] pk_q_nxt;
  logic [    QCNT_W-1:0]                pk_cnt_r;
  logic [    QCNT_W-1:0]                pk_cnt_nxt;
  logic [  NWORDS_W-1:0]                pk_left_r;
  logic [  NWORDS_W-1:0]                pk_left_nxt;
  logic [DMA_WIDX_W-1:0]                pk_index_r;
  logic [DMA_WIDX_W-1:0]                pk_index_nxt;

  logic                                 done_r;
  logic                                 done_nxt;
  logic [           1:0]                resp_r;
  logic [           1:0]                resp_nxt;

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  logic                                 accept;
  logic                                 cmd_empty;
  logic [  NBEATS_W-1:0]                cmd_nbeats;

  assign o_cmd_ready = i_rst_n && !ent_valid_r[acc_ptr_r];
  assign accept = i_cmd_valid && o_cmd_ready;
  assign cmd_empty = &i_cmd.len_m1;
  assign cmd_nbeats = cmd_empty ? '0 :
      NBEATS_W'(((DMA_LEN_W + 1)'(i_cmd.addr[3:0]) + (DMA_LEN_W + 1)'(i_cmd.len_m1)) >> 4) +
      NBEATS_W'(1);

  // ---------------------------------------------------------------------------
  // Burst sizing
  // ---------------------------------------------------------------------------
  logic [ BADDR_W-1:0] iss_baddr;
  logic [NBEATS_W-1:0] iss_rem;
  logic [ BADDR_W-1:0] next_baddr;
  logic [ BURST_W-1:0] burst_beats;
  logic                iss_last;

  assign iss_baddr = ent_baddr_r[iss_ptr_r];
  assign iss_rem   = ent_rem_r[iss_ptr_r];

  ipk_dma_burst #(
      .BADDR_W (BADDR_W),
      .NBEATS_W(NBEATS_W),
      .BURST_W (BURST_W)
  ) u_burst (
      .i_baddr     (iss_baddr),
      .i_rem       (iss_rem),
      .o_beats     (burst_beats),
      .o_next_baddr(next_baddr),
      .o_last      (iss_last)
  );

  assign o_ar_req    = ent_valid_r[iss_ptr_r] && ent_pend_r[iss_ptr_r] &&
                       !ent_err_r[iss_ptr_r] && !reg_busy_r[alloc_ptr_r];

  // Entries from the issue pointer up to the accept pointer have bursts to
  // issue, except empty ones, which the pointer steps over one per cycle.
  logic iss_skip;

  assign iss_skip = ent_valid_r[iss_ptr_r] && ent_empty_r[iss_ptr_r] && (iss_ptr_r != acc_ptr_r);
  assign o_ar_region = alloc_ptr_r;
  assign o_ar_addr = {iss_baddr, 4'h0};
  assign o_ar_len = 8'(burst_beats - BURST_W'(1));

  // ---------------------------------------------------------------------------
  // Read data side
  // ---------------------------------------------------------------------------
  logic               r_error;
  logic [ENTRY_W-1:0] r_entry;
  logic               wr_bank;
  logic [BANK_AW-1:0] wr_addr;
  logic [BURST_W-1:0] r_cnt;

  assign r_cnt   = reg_cnt_r[i_r_region];
  assign r_entry = reg_entry_r[i_r_region];
  assign r_error = i_r_valid && i_r_resp[1];

  // A command accepted while an earlier one has failed is failed as well
  logic       poison;
  logic [1:0] poison_resp;

  always_comb begin
    poison      = r_error;
    poison_resp = r_error ? i_r_resp : RESP_OKAY;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_valid_r[e] && ent_err_r[e]) begin
        poison      = 1'b1;
        poison_resp = poison_resp | ent_resp_r[e];
      end
    end
  end

  assign wr_bank = r_cnt[0];
  assign wr_addr = {i_r_region, r_cnt[BIDX_W-1:1]};

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  // The reader runs ahead of the packer by up to one beat, so the first beat
  // of the next command is waiting when the current one ends.
  logic                rd_active;
  logic                rd_err;
  logic                rd_region_ok;
  logic                rd_avail;
  logic                rd_fire;
  logic                rd_last;
  logic                rd_region_end;
  logic                drain_fire;
  logic                rd_busy;
  logic                rd_drained;
  logic                push;
  logic [         3:0] rd_off;
  logic [         3:0] last_off;
  logic [         4:0] last_hi;
  logic [NBEATS_W-1:0] rd_nbeats;
  logic [         2:0] rd_tail;

  assign rd_active = ent_valid_r[rd_ptr_r] && !ent_rdone_r[rd_ptr_r];
  assign rd_err = ent_err_r[rd_ptr_r];
  assign rd_off = ent_off_r[rd_ptr_r];
  assign rd_nbeats = ent_nbeats_r[rd_ptr_r];
  assign last_off = rd_off + ent_len_m1_r[rd_ptr_r][3:0];
  assign last_hi = {1'b0, last_off} + 5'd1;
  assign rd_tail = ent_stream_r[rd_ptr_r] ? ~ent_len_m1_r[rd_ptr_r][2:0] : 3'd0;
  assign rd_region_ok = reg_busy_r[rd_region_r] && (reg_entry_r[rd_region_r] == rd_ptr_r);
  assign rd_avail = rd_region_ok && (reg_cnt_r[rd_region_r] > BURST_W'(rd_beat_r));
  assign rd_region_end = (rd_beat_r == reg_len_m1_r[rd_region_r]);
  assign rd_last = (rd_cmd_beat_r == rd_nbeats - NBEATS_W'(1));

  assign rd_fire = rd_active && !rd_err && rd_avail && (!bs_valid_r || push) &&
                   !(i_r_valid && (wr_bank == rd_beat_r[0]));

  // Regions of a failed command are released only once their last beat is in.
  assign drain_fire = rd_active && rd_err && rd_region_ok &&
                      (reg_cnt_r[rd_region_r] == BURST_W'(reg_len_m1_r[rd_region_r]) + BURST_W'(1));

  always_comb begin
    rd_busy = 1'b0;
    for (int r = 0; r < REGIONS; r++) begin
      if (reg_busy_r[r] && (reg_entry_r[r] == rd_ptr_r)) begin
        rd_busy = 1'b1;
      end
    end
  end

  assign rd_drained = rd_active && (rd_err || ent_empty_r[rd_ptr_r]) && !ent_pend_r[rd_ptr_r] &&
                      !rd_busy;

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  logic  [   AXI_DW-1:0]      bank_rdata [2];
  logic  [   BEAT_B-1:0][7:0] beat_bytes;
  logic                       pop;
  logic                       word_done;
  logic  [   QCNT_W-1:0]      ins_pos;
  logic  [          4:0]      ins_len;
  logic  [   QBYTES-1:0][7:0] q_shift;
  logic  [   QBYTES-1:0][7:0] q_ins;
  word_t                      word_be;

  logic                       del_err;
  logic  [DMA_LEN_W-1:0]      del_len_m1;
  logic                       del_stream;
  logic                       del_up;
  logic                       next_up;
  logic  [  ENTRY_W-1:0]      next_ptr;
  logic                       chain;
  logic  [  ENTRY_W-1:0]      pk_entry;
  logic  [   QCNT_W-1:0]      next_pad;
  logic                       skip_done;

  assign del_err = ent_err_r[del_ptr_r];
  assign del_len_m1 = ent_len_m1_r[del_ptr_r];
  assign del_stream = ent_stream_r[del_ptr_r];
  assign del_up = ent_raw_r[del_ptr_r] || del_stream;
  assign next_up = ent_raw_r[next_ptr] || ent_stream_r[next_ptr];
  assign next_ptr = del_ptr_r + ENTRY_W'(1);
  assign next_pad = ent_stream_r[next_ptr] ? '0 : {3'b000, ~ent_len_m1_r[next_ptr][2:0]};
  assign beat_bytes = bs_bank_r ? bank_rdata[1] : bank_rdata[0];

  // No word of a command shares a cycle with the done of the one before.
  assign o_word_valid = i_rst_n && pk_active_r && !del_err && !done_r && (pk_cnt_r >= QCNT_W'(8));
  assign pop = o_word_valid && i_word_ready;
  assign word_done = pop && (pk_left_r == NWORDS_W'(1));
  // A failed or empty command chained behind a finished one waits a cycle,
  // so that the two done pulses stay apart.
  assign skip_done = pk_active_r && (del_err || ent_empty_r[del_ptr_r]) && ent_rdone_r[del_ptr_r] &&
                     !done_r;

  // The next command starts in the cycle the current one delivers its last word.
  assign chain = word_done && ent_valid_r[next_ptr];
  assign pk_entry = chain ? next_ptr : del_ptr_r;
  assign push     = bs_valid_r && (bs_entry_r == pk_entry) && !ent_err_r[pk_entry] &&
                    (chain || (pk_active_r && (pk_cnt_r <= QCNT_W'(16))));
  assign ins_pos = chain ? next_pad : (pop ? pk_cnt_r - QCNT_W'(8) : pk_cnt_r);
  assign ins_len = bs_hi_r - 5'(bs_lo_r);

  always_comb begin
    for (int p = 0; p < QBYTES; p++) begin
      q_shift[p] = (p + 8 < QBYTES) ? pk_q_r[(p+8)%QBYTES] : 8'h00;
      if (!pop) begin
        q_shift[p] = pk_q_r[p];
      end
    end
  end

  always_comb begin
    logic [QCNT_W-1:0] rel;
    for (int p = 0; p < QBYTES; p++) begin
      rel      = QCNT_W'(p) - ins_pos;
      q_ins[p] = 8'h00;
      if ((QCNT_W'(p) >= ins_pos) && (rel < QCNT_W'(ins_len))) begin
        q_ins[p] = beat_bytes[rel[3:0]+bs_lo_r];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      word_be[63-8*k-:8] = pk_q_r[k];
    end
  end

  // Raw words are little-endian loads, so their bytes come reversed.
  always_comb begin
    o_word = word_be;
    if (ent_raw_r[del_ptr_r]) begin
      for (int k = 0; k < 8; k++) begin
        o_word[8*k+:8] = pk_q_r[k];
      end
    end
  end

  assign o_word_index = pk_index_r;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    ent_valid_nxt   = ent_valid_r;
    ent_pend_nxt    = ent_pend_r;
    ent_err_nxt     = ent_err_r;
    ent_resp_nxt    = ent_resp_r;
    ent_baddr_nxt   = ent_baddr_r;
    ent_rem_nxt     = ent_rem_r;
    ent_nbeats_nxt  = ent_nbeats_r;
    ent_off_nxt     = ent_off_r;
    ent_len_m1_nxt  = ent_len_m1_r;
    ent_raw_nxt     = ent_raw_r;
    ent_stream_nxt  = ent_stream_r;
    ent_empty_nxt   = ent_empty_r;
    acc_ptr_nxt     = acc_ptr_r;
    iss_ptr_nxt     = iss_ptr_r;
    del_ptr_nxt     = del_ptr_r;
    ent_rdone_nxt   = ent_rdone_r;
    rd_ptr_nxt      = rd_ptr_r;
    bs_entry_nxt    = bs_entry_r;
    reg_busy_nxt    = reg_busy_r;
    reg_len_m1_nxt  = reg_len_m1_r;
    reg_cnt_nxt     = reg_cnt_r;
    reg_entry_nxt   = reg_entry_r;
    alloc_ptr_nxt   = alloc_ptr_r;
    rd_region_nxt   = rd_region_r;
    rd_beat_nxt     = rd_beat_r;
    rd_cmd_beat_nxt = rd_cmd_beat_r;
    bs_valid_nxt    = bs_valid_r;
    bs_bank_nxt     = bs_bank_r;
    bs_lo_nxt       = bs_lo_r;
    bs_hi_nxt       = bs_hi_r;
    bs_tail_nxt     = bs_tail_r;
    pk_active_nxt   = pk_active_r;
    pk_q_nxt        = pk_q_r;
    pk_cnt_nxt      = pk_cnt_r;
    pk_left_nxt     = pk_left_r;
    pk_index_nxt    = pk_index_r;
    done_nxt        = 1'b0;
    resp_nxt        = resp_r;

    // Accept
    if (accept) begin
      ent_valid_nxt[acc_ptr_r]  = 1'b1;
      ent_pend_nxt[acc_ptr_r]   = !cmd_empty;
      ent_err_nxt[acc_ptr_r]    = 1'b0;
      ent_resp_nxt[acc_ptr_r]   = RESP_OKAY;
      ent_baddr_nxt[acc_ptr_r]  = i_cmd.addr[AXI_AW-1:4];
      ent_rem_nxt[acc_ptr_r]    = cmd_nbeats;
      ent_nbeats_nxt[acc_ptr_r] = cmd_nbeats;
      ent_off_nxt[acc_ptr_r]    = i_cmd.addr[3:0];
      ent_len_m1_nxt[acc_ptr_r] = i_cmd.len_m1;
      ent_raw_nxt[acc_ptr_r]    = i_cmd.raw;
      ent_stream_nxt[acc_ptr_r] = (i_cmd.pack == DMA_PACK_STREAM);
      ent_empty_nxt[acc_ptr_r]  = cmd_empty;
      ent_rdone_nxt[acc_ptr_r]  = 1'b0;
      acc_ptr_nxt               = acc_ptr_r + ENTRY_W'(1);
    end

    // Burst issued
    if (i_ar_take) begin
      reg_busy_nxt[alloc_ptr_r]   = 1'b1;
      reg_len_m1_nxt[alloc_ptr_r] = BIDX_W'(burst_beats - BURST_W'(1));
      reg_cnt_nxt[alloc_ptr_r]    = '0;
      reg_entry_nxt[alloc_ptr_r]  = iss_ptr_r;
      alloc_ptr_nxt               = alloc_ptr_r + REGION_W'(1);
      ent_baddr_nxt[iss_ptr_r]    = next_baddr;
      ent_rem_nxt[iss_ptr_r]      = iss_rem - NBEATS_W'(burst_beats);
      if (iss_last) begin
        ent_pend_nxt[iss_ptr_r] = 1'b0;
      end
    end

    // Beat received
    if (i_r_valid) begin
      reg_cnt_nxt[i_r_region] = r_cnt + BURST_W'(1);
    end
    if (r_error) begin
      ent_err_nxt[r_entry] = 1'b1;
      if (i_r_resp > ent_resp_r[r_entry]) begin
        ent_resp_nxt[r_entry] = i_r_resp;
      end
      ent_pend_nxt[r_entry] = 1'b0;
    end
    if ((i_ar_take && iss_last) || iss_skip) begin
      iss_ptr_nxt = iss_ptr_r + ENTRY_W'(1);
    end

    // A read error ends every later command of the context as well, because
    // they belong to the job it ends. No burst of theirs is issued after it.
    if (r_error) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (ent_valid_r[e] && (ENTRY_W'(e) - del_ptr_r > r_entry - del_ptr_r)) begin
          ent_err_nxt[e]  = 1'b1;
          ent_pend_nxt[e] = 1'b0;
          ent_resp_nxt[e] = ent_resp_r[e] | i_r_resp;
        end
      end
    end
    if (accept && poison) begin
      ent_err_nxt[acc_ptr_r]  = 1'b1;
      ent_pend_nxt[acc_ptr_r] = 1'b0;
      ent_resp_nxt[acc_ptr_r] = poison_resp;
    end
    if (r_error || (accept && poison)) begin
      iss_ptr_nxt = acc_ptr_nxt;
    end

    // Reader
    if (rd_fire) begin
      bs_valid_nxt    = 1'b1;
      bs_bank_nxt     = rd_beat_r[0];
      bs_entry_nxt    = rd_ptr_r;
      bs_lo_nxt       = (rd_cmd_beat_r == '0) ? rd_off : 4'h0;
      bs_hi_nxt       = rd_last ? last_hi : 5'd16;
      bs_tail_nxt     = rd_last ? rd_tail : 3'd0;
      rd_cmd_beat_nxt = rd_cmd_beat_r + NBEATS_W'(1);
    end else if (push) begin
      bs_valid_nxt = 1'b0;
    end
    if (rd_fire || drain_fire) begin
      rd_beat_nxt = rd_beat_r + BIDX_W'(1);
      if (rd_region_end || drain_fire) begin
        reg_busy_nxt[rd_region_r] = 1'b0;
        rd_region_nxt             = rd_region_r + REGION_W'(1);
        rd_beat_nxt               = '0;
      end
    end
    if ((rd_fire && rd_last) || rd_drained) begin
      ent_rdone_nxt[rd_ptr_r] = 1'b1;
      rd_ptr_nxt              = rd_ptr_r + ENTRY_W'(1);
      rd_cmd_beat_nxt         = '0;
    end

    // Packer start
    if (ent_valid_r[del_ptr_r] && !pk_active_r) begin
      pk_active_nxt = 1'b1;
      pk_q_nxt      = '0;
      pk_cnt_nxt    = del_stream ? '0 : {3'b000, ~del_len_m1[2:0]};
      pk_left_nxt   = NWORDS_W'(del_len_m1[DMA_LEN_W-1:3]) + NWORDS_W'(1);
      pk_index_nxt  = del_up ? '0 : DMA_WIDX_W'(del_len_m1[DMA_LEN_W-1:3]);
    end

    // Packer words
    if (pk_active_r) begin
      pk_q_nxt   = (chain ? '0 : q_shift) | (push ? q_ins : '0);
      pk_cnt_nxt = ins_pos + (push ? QCNT_W'(ins_len) + QCNT_W'(bs_tail_r) : '0);
      if (pop) begin
        pk_left_nxt  = pk_left_r - NWORDS_W'(1);
        pk_index_nxt = del_up ? pk_index_r + DMA_WIDX_W'(1) : pk_index_r - DMA_WIDX_W'(1);
      end
      if (chain) begin
        pk_left_nxt  = NWORDS_W'(ent_len_m1_r[next_ptr][DMA_LEN_W-1:3]) + NWORDS_W'(1);
        pk_index_nxt = next_up ? '0 : DMA_WIDX_W'(ent_len_m1_r[next_ptr][DMA_LEN_W-1:3]);
      end
    end

    // Command end
    if (word_done || skip_done) begin
      ent_valid_nxt[del_ptr_r] = 1'b0;
      del_ptr_nxt              = next_ptr;
      pk_active_nxt            = chain;
      done_nxt                 = 1'b1;
      resp_nxt                 = ent_resp_r[del_ptr_r];
    end
    if (skip_done && bs_valid_r && (bs_entry_r == del_ptr_r)) begin
      bs_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r   <= '0;
      ent_pend_r    <= '0;
      ent_err_r     <= '0;
      ent_resp_r    <= '0;
      ent_rem_r     <= '0;
      ent_nbeats_r  <= '0;
      ent_off_r     <= '0;
      ent_len_m1_r  <= '0;
      ent_raw_r     <= '0;
      ent_stream_r  <= '0;
      ent_empty_r   <= '0;
      acc_ptr_r     <= '0;
      iss_ptr_r     <= '0;
      del_ptr_r     <= '0;
      ent_rdone_r   <= '0;
      rd_ptr_r      <= '0;
      bs_entry_r    <= '0;
      reg_busy_r    <= '0;
      reg_len_m1_r  <= '0;
      reg_cnt_r     <= '0;
      reg_entry_r   <= '0;
      alloc_ptr_r   <= '0;
      rd_region_r   <= '0;
      rd_beat_r     <= '0;
      rd_cmd_beat_r <= '0;
      bs_valid_r    <= 1'b0;
      bs_bank_r     <= 1'b0;
      bs_lo_r       <= '0;
      bs_hi_r       <= '0;
      bs_tail_r     <= '0;
      pk_active_r   <= 1'b0;
      pk_cnt_r      <= '0;
      pk_left_r     <= '0;
      pk_index_r    <= '0;
      done_r        <= 1'b0;
      resp_r        <= RESP_OKAY;
    end else begin
      ent_valid_r   <= ent_valid_nxt;
      ent_pend_r    <= ent_pend_nxt;
      ent_err_r     <= ent_err_nxt;
      ent_resp_r    <= ent_resp_nxt;
      ent_rem_r     <= ent_rem_nxt;
      ent_nbeats_r  <= ent_nbeats_nxt;
      ent_off_r     <= ent_off_nxt;
      ent_len_m1_r  <= ent_len_m1_nxt;
      ent_raw_r     <= ent_raw_nxt;
      ent_stream_r  <= ent_stream_nxt;
      ent_empty_r   <= ent_empty_nxt;
      acc_ptr_r     <= acc_ptr_nxt;
      iss_ptr_r     <= iss_ptr_nxt;
      del_ptr_r     <= del_ptr_nxt;
      ent_rdone_r   <= ent_rdone_nxt;
      rd_ptr_r      <= rd_ptr_nxt;
      bs_entry_r    <= bs_entry_nxt;
      reg_busy_r    <= reg_busy_nxt;
      reg_len_m1_r  <= reg_len_m1_nxt;
      reg_cnt_r     <= reg_cnt_nxt;
      reg_entry_r   <= reg_entry_nxt;
      alloc_ptr_r   <= alloc_ptr_nxt;
      rd_region_r   <= rd_region_nxt;
      rd_beat_r     <= rd_beat_nxt;
      rd_cmd_beat_r <= rd_cmd_beat_nxt;
      bs_valid_r    <= bs_valid_nxt;
      bs_bank_r     <= bs_bank_nxt;
      bs_lo_r       <= bs_lo_nxt;
      bs_hi_r       <= bs_hi_nxt;
      bs_tail_r     <= bs_tail_nxt;
      pk_active_r   <= pk_active_nxt;
      pk_cnt_r      <= pk_cnt_nxt;
      pk_left_r     <= pk_left_nxt;
      pk_index_r    <= pk_index_nxt;
      done_r        <= done_nxt;
      resp_r        <= resp_nxt;
    end
  end

  // Datapath registers need no reset
  always_ff @(posedge i_clk) begin
    ent_baddr_r <= ent_baddr_nxt;
    pk_q_r      <= pk_q_nxt;
  end

  assign o_done = done_r;
  assign o_resp = resp_r;

  // ---------------------------------------------------------------------------
  // Reorder buffer, two banks by beat parity
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic               bank_we;
    logic               bank_re;
    logic [BANK_AW-1:0] bank_addr;

    assign bank_we   = i_r_valid && (wr_bank == 1'(b));
    assign bank_re   = rd_fire && (rd_beat_r[0] == 1'(b));
    assign bank_addr = bank_we ? wr_addr : {rd_region_r, rd_beat_r[BIDX_W-1:1]};

    ipk_ram_sp #(
        .DEPTH(BANK_D),
        .WIDTH(AXI_DW)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_we || bank_re),
        .i_we   (bank_we),
        .i_addr (bank_addr),
        .i_wdata(i_r_data),
        .o_rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_beat_to_busy_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> reg_busy_r[i_r_region]);

  a_no_extra_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> (r_cnt <= BURST_W'(reg_len_m1_r[i_r_region])));

  a_last_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> (i_r_last == (r_cnt == BURST_W'(reg_len_m1_r[i_r_region]))));

  a_take_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_take |-> o_ar_req);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_cnt_r <= QCNT_W'(QBYTES));

  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready |=> (o_word_valid && $stable(
      o_word
  )) || del_err);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  // Empty commands and stream padding
  a_empty_no_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_req |-> !ent_empty_r[iss_ptr_r]);

  a_skip_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    iss_skip |-> !ent_pend_r[iss_ptr_r] && !i_ar_take);

  a_empty_no_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid |-> !ent_empty_r[del_ptr_r]);

  a_tail_on_stream_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bs_valid_r && (bs_tail_r != '0) |->
      ent_stream_r[bs_entry_r] && (bs_tail_r == ~ent_len_m1_r[bs_entry_r][2:0]));

  a_last_word_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_done |-> (pk_cnt_r == QCNT_W'(8)));

  // Raw and stream words count up from the first, integer words down to 0
  a_word_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid |-> (NWORDS_W'(o_word_index) ==
      (del_up ? NWORDS_W'(del_len_m1[DMA_LEN_W-1:3]) + NWORDS_W'(1) - pk_left_r :
                pk_left_r - NWORDS_W'(1))));

  logic [2:0] del_pad;

  assign del_pad = ~del_len_m1[2:0];

  a_stream_pad_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && del_stream && (pk_left_r == NWORDS_W'(1)) |->
      ((o_word << (64 - 8 * int'(del_pad))) == '0));
`endif

endmodule
