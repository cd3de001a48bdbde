// =============================================================================
// ipk_mont_wq.sv : result write queue, oldest free bank first
// =============================================================================

module ipk_mont_wq
  import ipk_pkg::OPMEM_AW;
  import ipk_pkg::OPMEM_BANK_W;
#(
    parameter  int unsigned WORD_W = 64,
    parameter  int unsigned ADDR_W = OPMEM_AW,
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned LANE_W = 6,
    localparam int unsigned BANKS  = 1 << OPMEM_BANK_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Result words in arrival order
    input  logic                          i_push,
    input  logic [ADDR_W-1:0]             i_push_addr,
    input  logic [WORD_W-1:0]             i_push_data,
    // Banks read this cycle, one bit a bank, which take no write
    input  logic [ BANKS-1:0]             i_rd_banks,
    // ALU lane requests of this cycle, which a lone word yields to
    input  logic [LANE_W-1:0]             i_lane_valid,
    input  logic [LANE_W-1:0][ADDR_W-1:0] i_lane_addr,
    // Operand memory write
    output logic                          o_wr_valid,
    output logic [ADDR_W-1:0]             o_wr_addr,
    output logic [WORD_W-1:0]             o_wr_data,
    output logic                          o_empty,
    output logic                          o_overflow
);

  typedef logic [OPMEM_BANK_W-1:0] bank_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Entries, oldest at index 0
  // ---------------------------------------------------------------------------
  // The valid bits are a thermometer from entry 0. A written entry leaves a
  // gap that the younger entries close in the same cycle, so the index of an
  // entry is its age rank. An entry whose register's previous word is still
  // queued waits for it, so every register is written low word first and the
  // scoreboard's count of a destination is always a written prefix.
  localparam int unsigned CANDS = 3;

  logic  [ DEPTH-1:0] valid_r;
  addr_t              addr_r       [DEPTH];
  logic  [WORD_W-1:0] data_r       [DEPTH];
  logic  [ DEPTH-1:0] pick;
  logic  [ DEPTH-1:0] shift;
  logic  [ DEPTH-1:0] valid_kept;
  logic  [ DEPTH-1:0] load;
  logic  [ DEPTH-1:0] valid_nxt;
  addr_t              addr_nxt     [DEPTH];
  logic  [WORD_W-1:0] data_nxt     [DEPTH];
  logic               lane_wants;
  logic               yield;
  logic               yield_r;

  // ---------------------------------------------------------------------------
  // Word order within a register
  // ---------------------------------------------------------------------------
  // Word j+1 of a register sits at the address after word j. The compares use
  // registered addresses only, and the write of the cycle merely masks them.
  addr_t              addr_next    [DEPTH];
  logic  [ DEPTH-1:0] follows      [DEPTH];
  logic  [ DEPTH-1:0] waits;
  logic  [ DEPTH-1:0] waits_kept;
  logic  [ DEPTH-1:0] waits_nxt;
  logic  [ DEPTH-1:0] elig_nxt;
  logic               push_waits;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      addr_next[j] = addr_r[j] + addr_t'(1);
    end
    for (int i = 0; i < DEPTH; i++) begin
      follows[i] = '0;
      for (int j = 0; j < i; j++) begin
        follows[i][j] = valid_r[j] && (addr_r[i] == addr_next[j]);
      end
      waits[i] = |follows[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Write candidates
  // ---------------------------------------------------------------------------
  // Candidate 0 is the oldest entry, which never waits, candidate 1 the oldest
  // entry outside its bank that does not wait and candidate 2 the oldest such
  // entry outside both banks. The two reads of a cycle hold at most two banks,
  // so the oldest entry that may be written is always the first free
  // candidate. The candidates are chosen from the
  // next contents of the queue and registered, which keeps the search off
  // the path from the reads to the write port. The banks of the reads come
  // registered from the feeder, so each compare is a bit select of them.
  logic  [ CANDS-1:0] cand_valid;
  addr_t              cand_addr    [CANDS];
  logic  [WORD_W-1:0] cand_data    [CANDS];
  logic  [ CANDS-1:1] cand_valid_r;
  logic  [ DEPTH-1:0] cand_sel_r   [CANDS];
  addr_t              cand_addr_r  [CANDS];
  logic  [WORD_W-1:0] cand_data_r  [CANDS];
  logic  [ CANDS-1:0] free;
  logic  [ CANDS-1:0] take;

  assign cand_valid = {cand_valid_r, valid_r[0]};

  always_comb begin
    cand_addr[0] = addr_r[0];
    cand_data[0] = data_r[0];
    for (int k = 1; k < CANDS; k++) begin
      cand_addr[k] = cand_addr_r[k];
      cand_data[k] = cand_data_r[k];
    end
  end

  for (genvar k = 0; k < CANDS; k++) begin : g_free
    assign free[k] = cand_valid[k] && !i_rd_banks[cand_addr[k][OPMEM_BANK_W-1:0]];
  end

  // A word yields its bank to the ALU lane for one cycle, and only while it
  // is the only word queued, so the yield never holds a word behind it.
  always_comb begin
    lane_wants = 1'b0;
    for (int port = 0; port < LANE_W; port++) begin
      if (i_lane_valid[port] && (i_lane_addr[port][OPMEM_BANK_W-1:0] == addr_r[0][OPMEM_BANK_W-1:0])) begin
        lane_wants = 1'b1;
      end
    end
  end

  assign yield = valid_r[0] && !valid_r[1] && lane_wants && !yield_r;

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  // The yield gates only the write strobe and, at the register inputs, the
  // next contents, because it applies only while entry 0 is the only entry.
  // The next contents and candidates are formed as if the write took place,
  // which keeps the lane's requests off the candidate search.
  assign take[0] = free[0];
  assign take[1] = !free[0] && free[1];
  assign take[2] = !free[0] && !free[1] && free[2];

  assign o_wr_valid = (|take) && !yield;

  always_comb begin
    o_wr_addr = '0;
    o_wr_data = '0;
    pick      = '0;
    for (int k = 0; k < CANDS; k++) begin
      o_wr_addr = o_wr_addr | ({ADDR_W{take[k]}} & cand_addr[k]);
      o_wr_data = o_wr_data | ({WORD_W{take[k]}} & cand_data[k]);
    end
    pick[0] = take[0];
    for (int k = 1; k < CANDS; k++) begin
      pick = pick | ({DEPTH{take[k]}} & cand_sel_r[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Close the gap and append
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      waits_kept[i] = |(follows[i] & ~pick);
    end
    push_waits = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      if (valid_r[j] && !pick[j] && (i_push_addr == addr_next[j])) begin
        push_waits = 1'b1;
      end
    end
  end

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      taken    = taken || pick[i];
      shift[i] = taken;
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (i == DEPTH - 1) begin
        valid_kept[i] = valid_r[i] && !shift[i];
      end else begin
        valid_kept[i] = shift[i] ? valid_r[i+1] : valid_r[i];
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (i == 0) begin
        load[i] = i_push && !valid_kept[i];
      end else begin
        load[i] = i_push && !valid_kept[i] && valid_kept[i-1];
      end
    end
    valid_nxt = valid_kept | load;
    for (int i = 0; i < DEPTH; i++) begin
      if (load[i]) begin
        addr_nxt[i]  = i_push_addr;
        data_nxt[i]  = i_push_data;
        waits_nxt[i] = push_waits;
      end else if (shift[i] && (i != DEPTH - 1)) begin
        addr_nxt[i]  = addr_r[(i+1)%DEPTH];
        data_nxt[i]  = data_r[(i+1)%DEPTH];
        waits_nxt[i] = waits_kept[(i+1)%DEPTH];
      end else begin
        addr_nxt[i]  = addr_r[i];
        data_nxt[i]  = data_r[i];
        waits_nxt[i] = waits_kept[i];
      end
    end
    elig_nxt = valid_nxt & ~waits_nxt;
  end

  assign o_overflow = i_push && (&valid_kept);
  assign o_empty    = !valid_r[0];

  // ---------------------------------------------------------------------------
  // Candidates of the next cycle
  // ---------------------------------------------------------------------------
  logic  [DEPTH-1:0] outside  [CANDS];
  logic  [DEPTH-1:0] first    [CANDS];
  bank_t             cand_bank[CANDS];

  always_comb begin
    cand_bank[0] = addr_nxt[0][OPMEM_BANK_W-1:0];
    first[0]     = DEPTH'(valid_nxt[0]);
    outside[0]   = elig_nxt;
    for (int k = 1; k < CANDS; k++) begin
      logic taken;
      taken        = 1'b0;
      cand_bank[k] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        outside[k][i] = outside[k-1][i] && (addr_nxt[i][OPMEM_BANK_W-1:0] != cand_bank[k-1]);
        first[k][i] = outside[k][i] && !taken;
        taken = taken || outside[k][i];
        cand_bank[k] = cand_bank[k] | ({OPMEM_BANK_W{first[k][i]}} & addr_nxt[i][OPMEM_BANK_W-1:0]);
      end
    end
  end

  // A yield keeps entry 0, so the word of the cycle goes to entry 1 and is
  // candidate 1 when it lies in another bank and does not follow entry 0.
  logic yield_cand;

  assign yield_cand = i_push && (i_push_addr[OPMEM_BANK_W-1:0] != addr_r[0][OPMEM_BANK_W-1:0])
                   && (i_push_addr != addr_next[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      yield_r      <= 1'b0;
      cand_valid_r <= '0;
    end else begin
      yield_r <= yield;
      if (yield) begin
        valid_r      <= DEPTH'({i_push, 1'b1});
        cand_valid_r <= (CANDS - 1)'(yield_cand);
      end else begin
        valid_r <= valid_nxt;
        for (int k = 1; k < CANDS; k++) begin
          cand_valid_r[k] <= |outside[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      addr_r[i] <= addr_nxt[i];
      data_r[i] <= data_nxt[i];
    end
    for (int k = 1; k < CANDS; k++) begin
      addr_t              addr;
      logic  [WORD_W-1:0] data;
      addr = '0;
      data = '0;
      for (int i = 0; i < DEPTH; i++) begin
        addr = addr | ({ADDR_W{first[k][i]}} & addr_nxt[i]);
        data = data | ({WORD_W{first[k][i]}} & data_nxt[i]);
      end
      cand_sel_r[k]  <= first[k];
      cand_addr_r[k] <= addr;
      cand_data_r[k] <= data;
    end
    if (yield) begin
      addr_r[0]      <= addr_r[0];
      data_r[0]      <= data_r[0];
      addr_r[1]      <= i_push_addr;
      data_r[1]      <= i_push_data;
      cand_sel_r[1]  <= DEPTH'(2);
      cand_addr_r[1] <= i_push_addr;
      cand_data_r[1] <= i_push_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // The candidates are found again from the current contents, and the write
  // must be the oldest entry whose bank is free. Together with the packed
  // entries this is inductive, and it gives the order of words per bank.
  logic  [DEPTH-1:0] now_outside[CANDS];
  logic  [DEPTH-1:0] now_first  [CANDS];
  bank_t             now_bank   [CANDS];
  logic  [DEPTH-1:0] now_free;
  logic  [DEPTH-1:0] now_oldest;

  always_comb begin
    now_bank[0]    = addr_r[0][OPMEM_BANK_W-1:0];
    now_first[0]   = DEPTH'(valid_r[0]);
    now_outside[0] = valid_r & ~waits;
    for (int k = 1; k < CANDS; k++) begin
      logic taken;
      taken       = 1'b0;
      now_bank[k] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        now_outside[k][i] = now_outside[k-1][i] && (addr_r[i][OPMEM_BANK_W-1:0] != now_bank[k-1]);
        now_first[k][i] = now_outside[k][i] && !taken;
        taken = taken || now_outside[k][i];
        now_bank[k] = now_bank[k] | ({OPMEM_BANK_W{now_first[k][i]}} & addr_r[i][OPMEM_BANK_W-1:0]);
      end
    end
  end

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      now_free[i] = valid_r[i] && !waits[i] && !i_rd_banks[addr_r[i][OPMEM_BANK_W-1:0]];
      now_oldest[i] = now_free[i] && !taken;
      taken = taken || now_free[i];
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_packed : assert (((valid_r + DEPTH'(1)) & valid_r) == '0);
      for (int k = 1; k < CANDS; k++) begin
        assert (cand_valid_r[k] == (|now_outside[k]));
        if (cand_valid_r[k]) begin
          assert (cand_sel_r[k] == now_first[k]);
          for (int i = 0; i < DEPTH; i++) begin
            if (now_first[k][i]) begin
              assert ((cand_addr_r[k] == addr_r[i]) && (cand_data_r[k] == data_r[i]));
            end
          end
        end
      end
      f_oldest : assert (pick == now_oldest);
      f_first_free : assert (!waits[0]);
      f_in_order : assert ((pick & waits) == '0);
      f_written : assert (o_wr_valid == ((|now_oldest) && !yield));
      f_taken : assert ((i_push && !o_overflow) == (|load));
      f_dropped : assert (!o_overflow || (&valid_r && !o_wr_valid));
    end
  end
`endif

`ifndef SYNTHESIS
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_overflow)
  else $error("write queue overflow");

  a_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r + DEPTH'(1)) & valid_r) == '0)
  else $error("write queue entries not packed from the oldest");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick))
  else $error("two writes in one cycle");

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> !i_rd_banks[o_wr_addr[OPMEM_BANK_W-1:0]])
  else $error("write in a bank read in the same cycle");

  // The candidates give the oldest entry whose bank no read of the cycle uses
  logic [DEPTH-1:0] oldest_free;
  logic             rd_few;

  assign rd_few = ($countones(i_rd_banks) <= 2);

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      oldest_free[i] = valid_r[i] && !waits[i] && !taken && !i_rd_banks[addr_r[i][OPMEM_BANK_W-1:0]];
      taken = taken || oldest_free[i];
    end
  end

  a_oldest_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_few |-> (pick == oldest_free))
  else $error("write is not the oldest word whose bank is free");

  logic cand_match;

  always_comb begin
    cand_match = 1'b1;
    for (int k = 1; k < CANDS; k++) begin
      if (cand_valid[k] && !$onehot(cand_sel_r[k] & valid_r)) begin
        cand_match = 1'b0;
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (cand_valid[k] && cand_sel_r[k][i] && ((cand_addr_r[k] != addr_r[i]) || (cand_data_r[k] != data_r[i]))) begin
          cand_match = 1'b0;
        end
      end
    end
  end

  a_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_match)
  else $error("write candidate differs from its entry");

  a_register_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick & waits) == '0)
  else $error("word written ahead of the previous word of its register");

  a_yield_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) yield_r |-> !yield)
  else $error("write held for the ALU lane twice in a row");

  a_yield_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) yield |-> !valid_r[1])
  else $error("write held for the ALU lane with another word queued");
`endif

endmodule
