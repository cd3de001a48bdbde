// =============================================================================
// ipk_dma_wr.sv : AXI4 write channels for results and records
// =============================================================================

module ipk_dma_wr
  import ipk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // -------------------------------------------------------------------------
    // Thread write channels
    // -------------------------------------------------------------------------
    input  logic     [NUM_THREADS-1:0]      i_wr_cmd_valid,
    output logic     [NUM_THREADS-1:0]      o_wr_cmd_ready,
    input  dma_cmd_t [NUM_THREADS-1:0]      i_wr_cmd,
    output logic     [NUM_THREADS-1:0]      o_wr_word_ready,
    input  logic     [NUM_THREADS-1:0]      i_wr_word_valid,
    input  word_t    [NUM_THREADS-1:0]      i_wr_word,
    output logic     [NUM_THREADS-1:0]      o_wr_done,
    output logic     [NUM_THREADS-1:0][1:0] o_wr_resp,

    // -------------------------------------------------------------------------
    // Completion record channel
    // -------------------------------------------------------------------------
    input  logic               i_rec_valid,
    output logic               o_rec_ready,
    input  dma_rec_cmd_t       i_rec,
    output logic               o_rec_done,
    output logic         [1:0] o_rec_resp,

    // -------------------------------------------------------------------------
    // AXI4 write address, data and response
    // -------------------------------------------------------------------------
    output logic                 o_axi_awvalid,
    input  logic                 i_axi_awready,
    output logic [  AXI_IDW-1:0] o_axi_awid,
    output logic [   AXI_AW-1:0] o_axi_awaddr,
    output logic [          7:0] o_axi_awlen,
    output logic [          2:0] o_axi_awsize,
    output logic [          1:0] o_axi_awburst,
    output logic [          3:0] o_axi_awcache,
    output logic [          2:0] o_axi_awprot,
    output logic                 o_axi_wvalid,
    input  logic                 i_axi_wready,
    output logic [   AXI_DW-1:0] o_axi_wdata,
    output logic [AXI_STRBW-1:0] o_axi_wstrb,
    output logic                 o_axi_wlast,
    input  logic                 i_axi_bvalid,
    output logic                 o_axi_bready,
    input  logic [  AXI_IDW-1:0] i_axi_bid,
    input  logic [          1:0] i_axi_bresp
);

  // ---------------------------------------------------------------------------
  // Sizes and clients
  // ---------------------------------------------------------------------------
  localparam int unsigned CLIENTS = NUM_THREADS + 1;
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned CL_REC = 0;
  localparam int unsigned BEAT_B = AXI_DW / 8;
  localparam int unsigned BADDR_W = AXI_AW - $clog2(BEAT_B);
  localparam int unsigned NBEATS_W = 11;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned OUT_W = 3;
  localparam int unsigned QBYTES = 32;
  localparam int unsigned QCNT_W = 6;
  localparam int unsigned NWORDS_W = 12;
  localparam logic [AXI_IDW-1:0] REC_ID = AXI_IDW'(NUM_THREADS);

  // Write ID of each client: threads use their own number, records the next
  function automatic logic [AXI_IDW-1:0] client_id(logic [CLIENT_W-1:0] client);
    return (client == CLIENT_W'(CL_REC)) ? REC_ID : AXI_IDW'(client - CLIENT_W'(1));
  endfunction


  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Client commands
  logic [    CLIENTS-1:0]                busy_r;
  logic [    CLIENTS-1:0]                busy_nxt;
  logic [    CLIENTS-1:0]                sent_r;
  logic [    CLIENTS-1:0]                sent_nxt;
  logic [    CLIENTS-1:0]                err_r;
  logic [    CLIENTS-1:0]                err_nxt;
  logic [    CLIENTS-1:0][          1:0] worst_r;
  logic [    CLIENTS-1:0][          1:0] worst_nxt;
  logic [    CLIENTS-1:0][    OUT_W-1:0] out_r;
  logic [    CLIENTS-1:0][    OUT_W-1:0] out_nxt;
  logic [    CLIENTS-1:0]                done_r;
  logic [    CLIENTS-1:0]                done_nxt;
  logic [    CLIENTS-1:0][          1:0] done_resp_r;
  logic [    CLIENTS-1:0][          1:0] done_resp_nxt;
  logic [NUM_THREADS-1:0][   AXI_AW-1:0] cmd_addr_r;
  logic [NUM_THREADS-1:0][DMA_LEN_W-1:0] cmd_len_m1_r;
  logic [NUM_THREADS-1:0]                cmd_stream_r;
  logic [    BADDR_W-1:0]                rec_baddr_r;
  logic [     AXI_DW-1:0]                rec_data_r;

  // Engine serving one command at a time
  logic                                  eng_active_r;
  logic                                  eng_active_nxt;
  logic [   CLIENT_W-1:0]                eng_client_r;
  logic [   CLIENT_W-1:0]                eng_client_nxt;
  logic [    BADDR_W-1:0]                eng_baddr_r;
  logic [    BADDR_W-1:0]                eng_baddr_nxt;
  logic [   NBEATS_W-1:0]                eng_rem_r;
  logic [   NBEATS_W-1:0]                eng_rem_nxt;
  logic [    BURST_W-1:0]                eng_beats_r;
  logic [    BURST_W-1:0]                eng_beats_nxt;
  logic [   NWORDS_W-1:0]                eng_words_r;
  logic [   NWORDS_W-1:0]                eng_words_nxt;
  logic                                  eng_first_r;
  logic                                  eng_first_nxt;
  logic [            2:0]                eng_pad_r;
  logic [            2:0]                eng_pad_nxt;
  logic                                  eng_stream_r;
  logic                                  eng_stream_nxt;

  // Byte queue in address order, with a valid bit per byte
  logic [     QBYTES-1:0][          7:0] uq_r;
  logic [     QBYTES-1:0][          7:0] uq_nxt;
  logic [     QBYTES-1:0]                uv_r;
  logic [     QBYTES-1:0]                uv_nxt;
  logic [     QCNT_W-1:0]                ucnt_r;
  logic [     QCNT_W-1:0]                ucnt_nxt;

  // Output stages
  logic                                  awvalid_r;
  logic                                  awvalid_nxt;
  logic [    AXI_IDW-1:0]                awid_r;
  logic [    AXI_IDW-1:0]                awid_nxt;
  logic [     AXI_AW-1:0]                awaddr_r;
  logic [     AXI_AW-1:0]                awaddr_nxt;
  logic [            7:0]                awlen_r;
  logic [            7:0]                awlen_nxt;
  logic                                  wvalid_r;
  logic                                  wvalid_nxt;
  logic [     AXI_DW-1:0]                wdata_r;
  logic [     AXI_DW-1:0]                wdata_nxt;
  logic [  AXI_STRBW-1:0]                wstrb_r;
  logic [  AXI_STRBW-1:0]                wstrb_nxt;
  logic                                  wlast_r;
  logic                                  wlast_nxt;
  logic                                  bready_r;

  // ---------------------------------------------------------------------------
  // Accept
  // ---------------------------------------------------------------------------
  logic [    CLIENTS-1:0]                accept;

  assign o_rec_ready = i_rst_n && !busy_r[CL_REC];
  assign accept[CL_REC] = i_rec_valid && o_rec_ready;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_accept
    assign o_wr_cmd_ready[t] = i_rst_n && !busy_r[t+1];
    assign accept[t+1]       = i_wr_cmd_valid[t] && o_wr_cmd_ready[t];

    always_ff @(posedge i_clk) begin
      if (accept[t+1]) begin
        cmd_addr_r[t]   <= i_wr_cmd[t].addr;
        cmd_len_m1_r[t] <= i_wr_cmd[t].len_m1;
        cmd_stream_r[t] <= (i_wr_cmd[t].pack == DMA_PACK_STREAM);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept[CL_REC]) begin
      rec_baddr_r <= i_rec.addr[AXI_AW-1:4];
      rec_data_r  <= i_rec.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Pick the next command
  // ---------------------------------------------------------------------------
  // Records first, then thread 0, then thread 1.
  logic [  CLIENTS-1:0] waiting;
  logic                 pick;
  logic [ CLIENT_W-1:0] pick_client;
  logic [   AXI_AW-1:0] pick_addr;
  logic [DMA_LEN_W-1:0] pick_len_m1;
  logic                 pick_thread;
  logic                 pick_empty;

  assign waiting = busy_r & ~sent_r;
  assign pick    = !eng_active_r && (|waiting);

  always_comb begin
    pick_client = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (waiting[c]) begin
        pick_client = CLIENT_W'(c);
      end
    end
  end

  assign pick_thread = 1'(pick_client - CLIENT_W'(1));
  assign pick_addr   = cmd_addr_r[pick_thread];
  assign pick_len_m1 = cmd_len_m1_r[pick_thread];
  assign pick_empty  = &pick_len_m1;

  // ---------------------------------------------------------------------------
  // Burst sizing
  // ---------------------------------------------------------------------------
  logic [BADDR_W-1:0] next_baddr;
  logic [BURST_W-1:0] burst_beats;
  logic               unused_burst_last;
  logic [CLIENTS-1:0] eng_sel;
  logic [CLIENTS-1:0] b_sel;
  logic               eng_rec;
  logic               eng_err;
  logic               burst_start;
  logic               aw_free;
  logic               w_free;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      eng_sel[c] = (eng_client_r == CLIENT_W'(c));
      b_sel[c]   = i_axi_bvalid && bready_r && (i_axi_bid == client_id(CLIENT_W'(c)));
    end
  end

  // The engine ends a command on its remaining beat count, not on o_last
  ipk_dma_burst #(
      .BADDR_W (BADDR_W),
      .NBEATS_W(NBEATS_W),
      .BURST_W (BURST_W)
  ) u_burst (
      .i_baddr     (eng_baddr_r),
      .i_rem       (eng_rem_r),
      .o_beats     (burst_beats),
      .o_next_baddr(next_baddr),
      .o_last      (unused_burst_last)
  );

  assign eng_rec = (eng_client_r == CLIENT_W'(CL_REC));
  assign eng_err = |(err_r & eng_sel);
  assign aw_free = !awvalid_r || i_axi_awready;
  assign w_free = !wvalid_r || i_axi_wready;
  assign burst_start = eng_active_r && (eng_beats_r == '0) && (eng_rem_r != '0) && !eng_err &&
                       aw_free;

  // ---------------------------------------------------------------------------
  // Unpacking
  // ---------------------------------------------------------------------------
  logic                   eng_thread;
  logic                   beat_ok;
  logic                   pop;
  logic                   push;
  logic [QCNT_W-1:0]      ins_pos;
  logic [       3:0]      ins_len;
  logic [       2:0]      ins_lo;
  logic [       2:0]      ins_drop;
  logic [       7:0][7:0] word_bytes;
  logic [QBYTES-1:0][7:0] q_shift;
  logic [QBYTES-1:0]      v_shift;
  logic [QBYTES-1:0][7:0] q_ins;
  logic [QBYTES-1:0]      v_ins;

  assign eng_thread = 1'(eng_client_r - CLIENT_W'(1));
  assign beat_ok = eng_active_r && (eng_beats_r != '0) && !awvalid_r && w_free;
  assign pop        = beat_ok && !eng_rec &&
                      ((ucnt_r >= QCNT_W'(BEAT_B)) || ((eng_words_r == '0) && (ucnt_r != '0)));

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_wr_word_ready[t] = i_rst_n && eng_active_r && (eng_client_r == CLIENT_W'(t + 1)) &&
                           (eng_words_r != '0) && (ucnt_r <= QCNT_W'(BEAT_B));
    end
  end

  assign push    = |(o_wr_word_ready & i_wr_word_valid);
  assign ins_pos = pop ? ucnt_r - QCNT_W'(BEAT_B) : ucnt_r;
  // Integer strings drop the pad bytes at the top of their first word and
  // streams those at the bottom of their last word.
  always_comb begin
    ins_drop = 3'd0;
    if (eng_stream_r ? (eng_words_r == NWORDS_W'(1)) : eng_first_r) begin
      ins_drop = eng_pad_r;
    end
  end

  assign ins_lo  = eng_stream_r ? 3'd0 : ins_drop;
  assign ins_len = 4'd8 - 4'(ins_drop);

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      word_bytes[k] = i_wr_word[eng_thread][63-8*k-:8];
    end
  end

  always_comb begin
    for (int p = 0; p < QBYTES; p++) begin
      q_shift[p] = uq_r[p];
      v_shift[p] = uv_r[p];
      if (pop) begin
        q_shift[p] = (p + BEAT_B < QBYTES) ? uq_r[(p+BEAT_B)%QBYTES] : 8'h00;
        v_shift[p] = (p + BEAT_B < QBYTES) ? uv_r[(p+BEAT_B)%QBYTES] : 1'b0;
      end
    end
  end

  always_comb begin
    logic [QCNT_W-1:0] rel;
    for (int p = 0; p < QBYTES; p++) begin
      rel      = QCNT_W'(p) - ins_pos;
      q_ins[p] = 8'h00;
      v_ins[p] = 1'b0;
      if ((QCNT_W'(p) >= ins_pos) && (rel < QCNT_W'(ins_len))) begin
        q_ins[p] = word_bytes[rel[2:0]+ins_lo];
        v_ins[p] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    busy_nxt       = busy_r;
    sent_nxt       = sent_r;
    err_nxt        = err_r;
    worst_nxt      = worst_r;
    out_nxt        = out_r;
    done_nxt       = '0;
    done_resp_nxt  = done_resp_r;
    eng_active_nxt = eng_active_r;
    eng_client_nxt = eng_client_r;
    eng_baddr_nxt  = eng_baddr_r;
    eng_rem_nxt    = eng_rem_r;
    eng_beats_nxt  = eng_beats_r;
    eng_words_nxt  = eng_words_r;
    eng_first_nxt  = eng_first_r;
    eng_pad_nxt    = eng_pad_r;
    eng_stream_nxt = eng_stream_r;
    uq_nxt         = uq_r;
    uv_nxt         = uv_r;
    ucnt_nxt       = ucnt_r;
    awvalid_nxt    = awvalid_r && !i_axi_awready;
    awid_nxt       = awid_r;
    awaddr_nxt     = awaddr_r;
    awlen_nxt      = awlen_r;
    wvalid_nxt     = wvalid_r && !i_axi_wready;
    wdata_nxt      = wdata_r;
    wstrb_nxt      = wstrb_r;
    wlast_nxt      = wlast_r;

    // Accept
    for (int c = 0; c < CLIENTS; c++) begin
      if (accept[c]) begin
        busy_nxt[c]  = 1'b1;
        sent_nxt[c]  = 1'b0;
        err_nxt[c]   = 1'b0;
        worst_nxt[c] = RESP_OKAY;
      end
    end

    // Pick
    if (pick) begin
      eng_active_nxt = 1'b1;
      eng_client_nxt = pick_client;
      eng_first_nxt  = 1'b1;
      uq_nxt         = '0;
      uv_nxt         = '0;
      if (pick_client == CLIENT_W'(CL_REC)) begin
        eng_baddr_nxt  = rec_baddr_r;
        eng_rem_nxt    = NBEATS_W'(1);
        eng_words_nxt  = '0;
        eng_pad_nxt    = '0;
        eng_stream_nxt = 1'b0;
        ucnt_nxt       = '0;
      end else begin
        eng_baddr_nxt = pick_addr[AXI_AW-1:4];
        eng_rem_nxt   = NBEATS_W'(((DMA_LEN_W + 1)'(pick_addr[3:0]) +
                                   (DMA_LEN_W + 1)'(pick_len_m1)) >> 4) + NBEATS_W'(1);
        if (pick_empty) begin
          eng_rem_nxt = '0;
        end
        // An empty command's all-ones len_m1 wraps the word count to zero
        eng_words_nxt  = NWORDS_W'(pick_len_m1[DMA_LEN_W-1:3]) + NWORDS_W'(1);
        eng_pad_nxt    = ~pick_len_m1[2:0];
        eng_stream_nxt = cmd_stream_r[pick_thread];
        ucnt_nxt       = QCNT_W'(pick_addr[3:0]);
      end
    end

    // Burst address
    if (burst_start) begin
      awvalid_nxt   = 1'b1;
      awid_nxt      = client_id(eng_client_r);
      awaddr_nxt    = {eng_baddr_r, 4'h0};
      awlen_nxt     = 8'(burst_beats - BURST_W'(1));
      eng_beats_nxt = burst_beats;
      eng_baddr_nxt = next_baddr;
      eng_rem_nxt   = eng_rem_r - NBEATS_W'(burst_beats);
      for (int c = 0; c < CLIENTS; c++) begin
        if (eng_sel[c]) begin
          out_nxt[c] = out_r[c] + OUT_W'(1);
        end
      end
    end

    // Data beats
    if (beat_ok && eng_rec) begin
      wvalid_nxt    = 1'b1;
      wdata_nxt     = rec_data_r;
      wstrb_nxt     = '1;
      wlast_nxt     = 1'b1;
      eng_beats_nxt = eng_beats_r - BURST_W'(1);
    end
    if (pop) begin
      wvalid_nxt    = 1'b1;
      wdata_nxt     = uq_r[BEAT_B-1:0];
      wstrb_nxt     = uv_r[BEAT_B-1:0];
      wlast_nxt     = (eng_beats_r == BURST_W'(1));
      eng_beats_nxt = eng_beats_r - BURST_W'(1);
    end
    if (eng_active_r && !eng_rec) begin
      uq_nxt   = q_shift | (push ? q_ins : '0);
      uv_nxt   = v_shift | (push ? v_ins : '0);
      ucnt_nxt = ins_pos + (push ? QCNT_W'(ins_len) : '0);
      if (push) begin
        eng_words_nxt = eng_words_r - NWORDS_W'(1);
        eng_first_nxt = 1'b0;
      end
    end

    // A write error stops the command at the next burst boundary.
    if (eng_active_r && (eng_beats_r == '0) && ((eng_rem_r == '0) || eng_err)) begin
      eng_active_nxt = 1'b0;
      sent_nxt       = sent_nxt | eng_sel;
    end

    // Responses
    for (int c = 0; c < CLIENTS; c++) begin
      if (b_sel[c]) begin
        out_nxt[c] = out_nxt[c] - OUT_W'(1);
        if (i_axi_bresp[1]) begin
          err_nxt[c] = 1'b1;
        end
        if (i_axi_bresp > worst_r[c]) begin
          worst_nxt[c] = i_axi_bresp;
        end
      end
    end

    // Done after the last response
    for (int c = 0; c < CLIENTS; c++) begin
      if (busy_r[c] && sent_r[c] && (out_r[c] == '0)) begin
        busy_nxt[c]      = 1'b0;
        done_nxt[c]      = 1'b1;
        done_resp_nxt[c] = worst_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      sent_r       <= '0;
      err_r        <= '0;
      worst_r      <= '0;
      out_r        <= '0;
      done_r       <= '0;
      done_resp_r  <= '0;
      eng_active_r <= 1'b0;
      eng_client_r <= '0;
      eng_rem_r    <= '0;
      eng_beats_r  <= '0;
      eng_words_r  <= '0;
      eng_first_r  <= 1'b0;
      eng_pad_r    <= '0;
      eng_stream_r <= 1'b0;
      uv_r         <= '0;
      ucnt_r       <= '0;
      awvalid_r    <= 1'b0;
      wvalid_r     <= 1'b0;
      bready_r     <= 1'b0;
    end else begin
      busy_r       <= busy_nxt;
      sent_r       <= sent_nxt;
      err_r        <= err_nxt;
      worst_r      <= worst_nxt;
      out_r        <= out_nxt;
      done_r       <= done_nxt;
      done_resp_r  <= done_resp_nxt;
      eng_active_r <= eng_active_nxt;
      eng_client_r <= eng_client_nxt;
      eng_rem_r    <= eng_rem_nxt;
      eng_beats_r  <= eng_beats_nxt;
      eng_words_r  <= eng_words_nxt;
      eng_first_r  <= eng_first_nxt;
      eng_pad_r    <= eng_pad_nxt;
      eng_stream_r <= eng_stream_nxt;
      uv_r         <= uv_nxt;
      ucnt_r       <= ucnt_nxt;
      awvalid_r    <= awvalid_nxt;
      wvalid_r     <= wvalid_nxt;
      bready_r     <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    eng_baddr_r <= eng_baddr_nxt;
    uq_r        <= uq_nxt;
    awid_r      <= awid_nxt;
    awaddr_r    <= awaddr_nxt;
    awlen_r     <= awlen_nxt;
    wdata_r     <= wdata_nxt;
    wstrb_r     <= wstrb_nxt;
    wlast_r     <= wlast_nxt;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_axi_awvalid = i_rst_n && awvalid_r;
  assign o_axi_awid    = awid_r;
  assign o_axi_awaddr  = awaddr_r;
  assign o_axi_awlen   = awlen_r;
  assign o_axi_awsize  = 3'($clog2(BEAT_B));
  assign o_axi_awburst = 2'b01;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;
  assign o_axi_wvalid  = i_rst_n && wvalid_r;
  assign o_axi_wdata   = wdata_r;
  assign o_axi_wstrb   = wstrb_r;
  assign o_axi_wlast   = wlast_r;
  assign o_axi_bready  = i_rst_n && bready_r;

  assign o_rec_done = done_r[CL_REC];
  assign o_rec_resp = done_resp_r[CL_REC];

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_done
    assign o_wr_done[t] = done_r[t+1];
    assign o_wr_resp[t] = done_resp_r[t+1];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned mon_lens [$];
  int unsigned mon_beat;
  logic        mon_open;
  logic        mon_last;

  // Lengths of the bursts whose address was accepted and whose data is owed
  always_comb begin
    mon_open = (mon_lens.size() != 0);
    mon_last = mon_open && (mon_beat == mon_lens[0]);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_lens.delete();
      mon_beat <= 0;
    end else begin
      if (o_axi_wvalid && i_axi_wready && mon_open) begin
        if (mon_last) begin
          void'(mon_lens.pop_front());
          mon_beat <= 0;
        end else begin
          mon_beat <= mon_beat + 1;
        end
      end
      if (o_axi_awvalid && i_axi_awready) begin
        mon_lens.push_back(int'(o_axi_awlen));
      end
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=>
      o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=>
      o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ));

  a_aw_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |->
      ({1'b0, o_axi_awaddr[11:4]} + {1'b0, o_axi_awlen} < 9'd256) &&
      (o_axi_awlen < 8'(AXI_MAX_BEATS)) && (o_axi_awaddr[3:0] == 4'h0));

  a_wlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && i_axi_wready |-> (o_axi_wlast == mon_last));

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && i_axi_wready |-> mon_open);

  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid && o_axi_bready |-> (|b_sel));

  for (genvar c = 0; c < CLIENTS; c++) begin : g_b_expected
    a_b_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b_sel[c] |-> (out_r[c] != '0));
  end

  a_w_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> (o_axi_wstrb != '0));

  a_single_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_word_ready));

  // Stream and empty commands
  a_empty_no_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick && (pick_client != CLIENT_W'(CL_REC)) && pick_empty |=>
      eng_active_r && (eng_rem_r == '0) && (eng_words_r == '0));

  a_stream_first_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && eng_stream_r && (eng_words_r != NWORDS_W'(1)) |->
      (ins_len == 4'd8) && (ins_lo == 3'd0));

  // The count wraps on the final partial beat, once every word is in
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eng_active_r && !eng_rec && (eng_words_r != '0) |-> (ucnt_r <= QCNT_W'(QBYTES)));

  a_words_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eng_active_r && !eng_rec && (eng_beats_r == '0) && (eng_rem_r == '0) && !eng_err |->
      (eng_words_r == '0));
`endif

endmodule
