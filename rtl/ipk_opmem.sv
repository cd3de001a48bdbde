// =============================================================================
// ipk_opmem.sv : banked operand memory partition with parity
// =============================================================================

module ipk_opmem
  import ipk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_clear,
    output logic o_clear_busy,

    input  logic    [ARR_RD_PORTS-1:0] i_arr_rd_valid,
    input  opaddr_t [ARR_RD_PORTS-1:0] i_arr_rd_addr,
    output word_t   [ARR_RD_PORTS-1:0] o_arr_rd_data,
    input  logic                       i_arr_wr_valid,
    input  opaddr_t                    i_arr_wr_addr,
    input  word_t                      i_arr_wr_data,

    input  logic    [ALU_RD_PORTS-1:0] i_alu_rd_valid,
    input  opaddr_t [ALU_RD_PORTS-1:0] i_alu_rd_addr,
    output logic    [ALU_RD_PORTS-1:0] o_alu_rd_grant,
    output word_t   [ALU_RD_PORTS-1:0] o_alu_rd_data,
    input  logic    [ALU_WR_PORTS-1:0] i_alu_wr_valid,
    input  opaddr_t [ALU_WR_PORTS-1:0] i_alu_wr_addr,
    input  word_t   [ALU_WR_PORTS-1:0] i_alu_wr_data,
    output logic    [ALU_WR_PORTS-1:0] o_alu_wr_grant,

    input  logic    i_tp_valid,
    output logic    o_tp_ready,
    input  logic    i_tp_we,
    input  opaddr_t i_tp_addr,
    input  word_t   i_tp_wdata,
    output logic    o_tp_rvalid,
    output word_t   o_tp_rdata,

    output logic        o_perr,
    output opmem_perr_t o_perr_port
);

  // ---------------------------------------------------------------------------
  // Requesters in priority order
  // ---------------------------------------------------------------------------
  localparam int unsigned ROW_W = OPMEM_AW - OPMEM_BANK_W;
  localparam int unsigned BANK_DEPTH = OPMEM_WORDS / OPMEM_BANKS;
  localparam int unsigned CELL_W = WORD_W + 1;

  localparam int unsigned REQ_ARR_WR = 0;
  localparam int unsigned REQ_ARR_RD = 1;
  localparam int unsigned REQ_HELD = REQ_ARR_RD + ARR_RD_PORTS;
  localparam int unsigned REQ_ALU_WR = REQ_HELD + ALU_WR_PORTS;
  localparam int unsigned REQ_ALU_RD = REQ_ALU_WR + ALU_WR_PORTS;
  localparam int unsigned REQ_TP = REQ_ALU_RD + ALU_RD_PORTS;
  localparam int unsigned NUM_REQ = REQ_TP + 1;

  // Read ports, in the order of the read-data registers
  localparam int unsigned RD_ARR = 0;
  localparam int unsigned RD_ALU = RD_ARR + ARR_RD_PORTS;
  localparam int unsigned RD_TP = RD_ALU + ALU_RD_PORTS;
  localparam int unsigned NUM_RD = RD_TP + 1;

  typedef logic [OPMEM_BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CELL_W-1:0] cell_t;

  logic    [     NUM_REQ-1:0] req_valid;
  logic    [     NUM_REQ-1:0] req_we;
  opaddr_t [     NUM_REQ-1:0] req_addr;
  word_t   [     NUM_REQ-1:0] req_wdata;
  logic    [     NUM_REQ-1:0] req_blocked;
  logic    [     NUM_REQ-1:0] req_grant;

  logic                       clear_busy_r;
  row_t                       clear_row_r;

  logic    [ALU_WR_PORTS-1:0] held_valid_r;
  opaddr_t [ALU_WR_PORTS-1:0] held_addr_r;
  word_t   [ALU_WR_PORTS-1:0] held_data_r;
  logic    [ALU_WR_PORTS-1:0] held_parity_r;

  always_comb begin
    req_valid = '0;
    req_we    = '0;
    req_addr  = '0;
    req_wdata = '0;

    req_valid[REQ_ARR_WR] = i_arr_wr_valid;
    req_we[REQ_ARR_WR]    = 1'b1;
    req_addr[REQ_ARR_WR]  = i_arr_wr_addr;
    req_wdata[REQ_ARR_WR] = i_arr_wr_data;

    for (int port = 0; port < ARR_RD_PORTS; port++) begin
      req_valid[REQ_ARR_RD+port] = i_arr_rd_valid[port];
      req_addr[REQ_ARR_RD+port]  = i_arr_rd_addr[port];
    end

    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      req_valid[REQ_HELD+port] = held_valid_r[port];
      req_we[REQ_HELD+port]    = 1'b1;
      req_addr[REQ_HELD+port]  = held_addr_r[port];
      req_wdata[REQ_HELD+port] = held_data_r[port];
    end

    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      req_valid[REQ_ALU_WR+port] = i_alu_wr_valid[port];
      req_we[REQ_ALU_WR+port]    = 1'b1;
      req_addr[REQ_ALU_WR+port]  = i_alu_wr_addr[port];
      req_wdata[REQ_ALU_WR+port] = i_alu_wr_data[port];
    end

    for (int port = 0; port < ALU_RD_PORTS; port++) begin
      req_valid[REQ_ALU_RD+port] = i_alu_rd_valid[port];
      req_addr[REQ_ALU_RD+port]  = i_alu_rd_addr[port];
    end

    req_valid[REQ_TP] = i_tp_valid;
    req_we[REQ_TP]    = i_tp_we;
    req_addr[REQ_TP]  = i_tp_addr;
    req_wdata[REQ_TP] = i_tp_wdata;
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration
  // ---------------------------------------------------------------------------
  // A request loses its bank to any valid request of higher priority on the
  // same bank. Only addresses take part, so stalls never depend on data.
  // ALU reads of one word share the bank's read, so that A + A takes no more
  // beats than A + B.
  logic [NUM_REQ-1:0][NUM_REQ-1:0] same_word;

  always_comb begin
    same_word = '0;
    for (int req = REQ_ALU_RD; req < REQ_TP; req++) begin
      for (int other = REQ_ALU_RD; other < req; other++) begin
        same_word[req][other] = req_addr[other] == req_addr[req];
      end
    end
  end

  always_comb begin
    for (int req = 0; req < NUM_REQ; req++) begin
      req_blocked[req] = clear_busy_r | ~i_rst_n;
      for (int other = 0; other < req; other++) begin
        if (req_valid[other] && !same_word[req][other] &&
            req_addr[other][OPMEM_BANK_W-1:0] == req_addr[req][OPMEM_BANK_W-1:0]) begin
          req_blocked[req] = 1'b1;
        end
      end
      req_grant[req] = req_valid[req] & ~req_blocked[req];
    end
  end

  // ---------------------------------------------------------------------------
  // Held ALU writes
  // ---------------------------------------------------------------------------
  // An ALU write that finds its bank taken is taken into its port's holding
  // register and written in a later cycle, ahead of every other ALU and
  // thread request, so the lane does not stall behind the array. A held word
  // keeps its bank from ALU and thread reads until it is written, so they
  // never see the old word. A write is not held while the other port holds
  // a word of the same bank, which keeps writes of one word in order.
  logic [ALU_WR_PORTS-1:0] held_take;
  logic [ALU_WR_PORTS-1:0] held_overwritten;

  always_comb begin
    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      held_take[port] = i_alu_wr_valid[port] && !req_grant[REQ_ALU_WR+port] &&
                        !held_valid_r[port] && !clear_busy_r && i_rst_n;
      for (int other = 0; other < ALU_WR_PORTS; other++) begin
        if (other != port && held_valid_r[other] &&
            held_addr_r[other][OPMEM_BANK_W-1:0] == i_alu_wr_addr[port][OPMEM_BANK_W-1:0]) begin
          held_take[port] = 1'b0;
        end
      end
    end
  end

  // A later array write of the same word replaces a held one
  always_comb begin
    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      held_overwritten[port] = i_arr_wr_valid && i_arr_wr_addr == held_addr_r[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      held_valid_r <= '0;
    end else begin
      for (int port = 0; port < ALU_WR_PORTS; port++) begin
        if (held_take[port]) begin
          held_valid_r[port] <= 1'b1;
        end else if (req_grant[REQ_HELD+port] || held_overwritten[port]) begin
          held_valid_r[port] <= 1'b0;
        end
      end
    end
  end

  // The parity formed at the ALU port travels with the held word, so a bit
  // that changes while it is held is caught when the word is written back
  // or forwarded, and stays wrong in the RAM.
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      if (held_take[port]) begin
        held_addr_r[port]   <= i_alu_wr_addr[port];
        held_data_r[port]   <= i_alu_wr_data[port];
        held_parity_r[port] <= ^i_alu_wr_data[port];
      end
    end
  end

  logic [ALU_WR_PORTS-1:0] held_bad;

  always_comb begin
    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      held_bad[port] = req_grant[REQ_HELD+port] & (held_parity_r[port] ^ (^held_data_r[port]));
    end
  end

  always_comb begin
    for (int port = 0; port < ALU_RD_PORTS; port++) begin
      o_alu_rd_grant[port] = req_grant[REQ_ALU_RD+port];
    end
    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      o_alu_wr_grant[port] = req_grant[REQ_ALU_WR+port] | held_take[port];
    end
  end

  assign o_tp_ready = ~req_blocked[REQ_TP];

  // ---------------------------------------------------------------------------
  // Bank inputs
  // ---------------------------------------------------------------------------
  logic [NUM_REQ-1:0] req_parity;
  logic [OPMEM_BANKS-1:0] bank_en;
  logic [OPMEM_BANKS-1:0] bank_we;
  row_t [OPMEM_BANKS-1:0] bank_row;
  cell_t [OPMEM_BANKS-1:0] bank_wdata;
  cell_t [OPMEM_BANKS-1:0] bank_rdata;

  always_comb begin
    for (int req = 0; req < NUM_REQ; req++) begin
      req_parity[req] = ^req_wdata[req];
    end
    for (int port = 0; port < ALU_WR_PORTS; port++) begin
      req_parity[REQ_HELD+port] = held_parity_r[port];
    end
  end

  always_comb begin
    for (int bank = 0; bank < OPMEM_BANKS; bank++) begin
      bank_en[bank]    = clear_busy_r;
      bank_we[bank]    = clear_busy_r;
      bank_row[bank]   = clear_busy_r ? clear_row_r : '0;
      bank_wdata[bank] = '0;
      for (int req = 0; req < NUM_REQ; req++) begin
        if (req_grant[req] && req_addr[req][OPMEM_BANK_W-1:0] == bank_t'(bank)) begin
          bank_en[bank]    = 1'b1;
          bank_we[bank]    = req_we[req];
          bank_row[bank]   = req_addr[req][OPMEM_AW-1:OPMEM_BANK_W];
          bank_wdata[bank] = {req_parity[req], req_wdata[req]};
        end
      end
    end
  end

  for (genvar bank = 0; bank < OPMEM_BANKS; bank++) begin : g_bank
    ipk_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CELL_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_row[bank]),
        .i_wdata(bank_wdata[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------
  logic  [NUM_RD-1:0] rd_grant;
  bank_t [NUM_RD-1:0] rd_bank;
  logic  [NUM_RD-1:0] rd_valid_d1_r;
  bank_t [NUM_RD-1:0] rd_bank_d1_r;
  logic  [NUM_RD-1:0] rd_valid_d2_r;
  cell_t [NUM_RD-1:0] rd_data_r;
  logic  [NUM_RD-1:0] rd_bad;

  always_comb begin
    for (int port = 0; port < ARR_RD_PORTS; port++) begin
      rd_grant[RD_ARR+port] = req_grant[REQ_ARR_RD+port];
      rd_bank[RD_ARR+port]  = req_addr[REQ_ARR_RD+port][OPMEM_BANK_W-1:0];
    end
    for (int port = 0; port < ALU_RD_PORTS; port++) begin
      rd_grant[RD_ALU+port] = req_grant[REQ_ALU_RD+port];
      rd_bank[RD_ALU+port]  = req_addr[REQ_ALU_RD+port][OPMEM_BANK_W-1:0];
    end
    rd_grant[RD_TP] = req_grant[REQ_TP] & ~i_tp_we;
    rd_bank[RD_TP]  = i_tp_addr[OPMEM_BANK_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_d1_r <= '0;
      rd_valid_d2_r <= '0;
    end else begin
      rd_valid_d1_r <= rd_grant;
      rd_valid_d2_r <= rd_valid_d1_r;
    end
  end

  // An array read of a held word takes the word from its holding register,
  // because the array, which ranks above held writes, may read it first.
  logic  [ARR_RD_PORTS-1:0] fwd;
  cell_t [ARR_RD_PORTS-1:0] fwd_cell;
  logic  [ARR_RD_PORTS-1:0] fwd_d1_r;
  cell_t [ARR_RD_PORTS-1:0] fwd_cell_d1_r;

  always_comb begin
    for (int port = 0; port < ARR_RD_PORTS; port++) begin
      fwd[port]      = 1'b0;
      fwd_cell[port] = '0;
      for (int held = 0; held < ALU_WR_PORTS; held++) begin
        if (held_valid_r[held] && held_addr_r[held] == i_arr_rd_addr[port]) begin
          fwd[port]      = 1'b1;
          fwd_cell[port] = {req_parity[REQ_HELD+held], held_data_r[held]};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_bank_d1_r  <= rd_bank;
    fwd_d1_r      <= fwd;
    fwd_cell_d1_r <= fwd_cell;
    for (int port = 0; port < NUM_RD; port++) begin
      if (rd_valid_d1_r[port]) begin
        rd_data_r[port] <= bank_rdata[rd_bank_d1_r[port]];
      end
    end
    for (int port = 0; port < ARR_RD_PORTS; port++) begin
      if (rd_valid_d1_r[RD_ARR+port] && fwd_d1_r[port]) begin
        rd_data_r[RD_ARR+port] <= fwd_cell_d1_r[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < ARR_RD_PORTS; port++) begin
      o_arr_rd_data[port] = rd_data_r[RD_ARR+port][WORD_W-1:0];
    end
    for (int port = 0; port < ALU_RD_PORTS; port++) begin
      o_alu_rd_data[port] = rd_data_r[RD_ALU+port][WORD_W-1:0];
    end
    for (int port = 0; port < NUM_RD; port++) begin
      rd_bad[port] = rd_valid_d2_r[port] & ^rd_data_r[port];
    end
  end

  assign o_tp_rvalid = rd_valid_d2_r[RD_TP];
  assign o_tp_rdata  = rd_data_r[RD_TP][WORD_W-1:0];

  // ---------------------------------------------------------------------------
  // Parity report
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_perr      <= 1'b0;
      o_perr_port <= '0;
    end else begin
      o_perr             <= |rd_bad || |held_bad;
      o_perr_port.array  <= |rd_bad[RD_ALU-1:RD_ARR];
      o_perr_port.alu    <= |rd_bad[RD_TP-1:RD_ALU] || |held_bad;
      o_perr_port.thread <= rd_bad[RD_TP];
    end
  end

  // ---------------------------------------------------------------------------
  // Clear sweep
  // ---------------------------------------------------------------------------
  // A clear request during a sweep starts it again from row 0, so words
  // written in between are cleared as well.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b1;
      clear_row_r  <= '0;
    end else if (i_clear) begin
      clear_busy_r <= 1'b1;
      clear_row_r  <= '0;
    end else if (clear_busy_r) begin
      clear_row_r <= clear_row_r + 1'b1;
      if (&clear_row_r) begin
        clear_busy_r <= 1'b0;
      end
    end
  end

  assign o_clear_busy = clear_busy_r | ~i_rst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic same_bank(bank_t first, bank_t second);
    return first == second;
  endfunction

  array_reads_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &i_arr_rd_valid |-> !same_bank(
      i_arr_rd_addr[0][OPMEM_BANK_W-1:0], i_arr_rd_addr[1][OPMEM_BANK_W-1:0]
  ));

  array_write_distinct0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_wr_valid && i_arr_rd_valid[0] |-> !same_bank(
      i_arr_wr_addr[OPMEM_BANK_W-1:0], i_arr_rd_addr[0][OPMEM_BANK_W-1:0]
  ));

  array_write_distinct1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_wr_valid && i_arr_rd_valid[1] |-> !same_bank(
      i_arr_wr_addr[OPMEM_BANK_W-1:0], i_arr_rd_addr[1][OPMEM_BANK_W-1:0]
  ));

  array_idle_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_busy_r |-> !(|i_arr_rd_valid) && !i_arr_wr_valid);

  alu_writes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &i_alu_wr_valid |-> !same_bank(
      i_alu_wr_addr[0][OPMEM_BANK_W-1:0], i_alu_wr_addr[1][OPMEM_BANK_W-1:0]
  ));

  // The registers are named in $stable themselves, because Verilator 5.052
  // samples a continuous assignment of them a cycle late there.
  for (genvar port = 0; port < ALU_WR_PORTS; port++) begin : g_held_checks
    held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_valid_r[port] && !req_grant[REQ_HELD+port] && !held_overwritten[port] && !i_clear
        |=> held_valid_r[port] && $stable(held_addr_r[port]) && $stable(held_parity_r[port]) &&
            $stable(held_data_r[port]));

    held_taken_when_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_take[port] |-> !held_valid_r[port]);
  end

  thread_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tp_valid && o_tp_ready && !i_tp_we |-> ##OPMEM_RD_LAT o_tp_rvalid);

  thread_read_only_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tp_rvalid |-> $past(
      i_tp_valid && o_tp_ready && !i_tp_we, OPMEM_RD_LAT
  ));

  // Bank decode and grant
  localparam logic [NUM_REQ-1:0] ALU_READS = (NUM_REQ'(1) << REQ_TP) - (NUM_REQ'(1) << REQ_ALU_RD);

  logic    [OPMEM_BANKS-1:0][NUM_REQ-1:0] bank_valid;
  logic    [OPMEM_BANKS-1:0][NUM_REQ-1:0] bank_granted;
  logic    [OPMEM_BANKS-1:0][NUM_REQ-1:0] bank_first;
  logic    [OPMEM_BANKS-1:0][NUM_REQ-1:0] bank_sharers;
  logic    [    NUM_REQ-1:0][NUM_REQ-1:0] word_match;
  logic    [    NUM_REQ-1:0][NUM_REQ-1:0] rivals;
  opaddr_t [OPMEM_BANKS-1:0]              granted_addr;
  logic    [OPMEM_BANKS-1:0]              granted_we;
  word_t   [OPMEM_BANKS-1:0]              granted_wdata;

  always_comb begin
    for (int req = 0; req < NUM_REQ; req++) begin
      for (int other = 0; other < NUM_REQ; other++) begin
        word_match[req][other] = ALU_READS[req] && ALU_READS[other] &&
                                 req_addr[req] == req_addr[other];
      end
    end
  end

  // The first valid request of a bank is its lowest set bit
  always_comb begin
    for (int bank = 0; bank < OPMEM_BANKS; bank++) begin
      granted_addr[bank]  = '0;
      granted_we[bank]    = 1'b0;
      granted_wdata[bank] = '0;
      for (int req = 0; req < NUM_REQ; req++) begin
        bank_valid[bank][req] = req_valid[req] && req_addr[req][OPMEM_BANK_W-1:0] == bank_t'(bank);
        bank_granted[bank][req] = req_grant[req] && req_addr[req][OPMEM_BANK_W-1:0] == bank_t'(bank);
        if (bank_granted[bank][req]) begin
          granted_addr[bank] |= req_addr[req];
          granted_we[bank] |= req_we[req];
          granted_wdata[bank] |= req_wdata[req];
        end
      end
      bank_first[bank]   = bank_valid[bank] & (~bank_valid[bank] + 1'b1);
      bank_sharers[bank] = '0;
      for (int req = 0; req < NUM_REQ; req++) begin
        if (bank_first[bank][req]) begin
          bank_sharers[bank] = word_match[req];
        end
      end
    end
  end

  // A rival is a valid request of higher priority on the same bank, unless
  // both are ALU reads of one word.
  always_comb begin
    for (int req = 0; req < NUM_REQ; req++) begin
      rivals[req] = bank_valid[req_addr[req][OPMEM_BANK_W-1:0]] &
                    ((NUM_REQ'(1) << req) - NUM_REQ'(1)) & ~word_match[req];
    end
  end

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_grant_checks
    grant_needs_request :
    assert property (@(posedge i_clk)
        req_grant[req] |-> req_valid[req] && i_rst_n && !clear_busy_r);

    grant_only_without_rival :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_grant[req] |-> rivals[req] == '0);

    grant_without_rival :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid[req] && rivals[req] == '0 && !clear_busy_r |-> req_grant[req]);
  end

  for (genvar bank = 0; bank < OPMEM_BANKS; bank++) begin : g_bank_checks
    bank_first_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_first[bank] != '0 && !clear_busy_r |-> (bank_granted[bank] & bank_first[bank]) != '0);

    bank_one_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_granted[bank] & ~bank_first[bank] & ~bank_sharers[bank]) == '0);

    bank_follows_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !clear_busy_r |-> bank_en[bank] == (bank_granted[bank] != '0));

    bank_takes_granted_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_en[bank] && !clear_busy_r |->
        bank_row[bank] == granted_addr[bank][OPMEM_AW-1:OPMEM_BANK_W] &&
        bank_we[bank] == granted_we[bank] &&
        (!bank_we[bank] || bank_wdata[bank][WORD_W-1:0] == granted_wdata[bank]));

    bank_swept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clear_busy_r |-> bank_en[bank] && bank_we[bank] && bank_row[bank] == clear_row_r &&
        bank_wdata[bank] == '0);
  end

  for (genvar port = 0; port < NUM_RD; port++) begin : g_read_checks
    read_bank_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_grant[port] |-> bank_en[rd_bank[port]] && !bank_we[rd_bank[port]]);
  end
`endif

endmodule
