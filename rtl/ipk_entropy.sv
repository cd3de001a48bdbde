// =============================================================================
// ipk_entropy.sv : entropy input and per-thread random pools
// =============================================================================

module ipk_entropy
  import ipk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entropy source
    input  logic  i_ent_valid,
    output logic  o_ent_ready,
    input  word_t i_ent_data,

    // Threads
    input  logic  [NUM_THREADS-1:0] i_thread_idle,
    output logic  [NUM_THREADS-1:0] o_pool_full,
    input  logic  [NUM_THREADS-1:0] i_pool_pop,
    output word_t [NUM_THREADS-1:0] o_pool_word
);

  localparam int unsigned PTR_W = $clog2(POOL_WORDS);
  localparam int unsigned COUNT_W = PTR_W + 1;

  typedef logic [PTR_W-1:0] pool_ptr_t;
  typedef logic [COUNT_W-1:0] pool_count_t;

  // ---------------------------------------------------------------------------
  // Input handshake and dealing
  // ---------------------------------------------------------------------------
  // Ready is gated by the reset itself, so it drops in the first reset cycle.
  logic ready_r;
  logic turn_r;
  logic take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_ent_ready = ready_r && i_rst_n;
  assign take        = i_ent_valid && o_ent_ready;

  // Words alternate between pools whether or not they are kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else if (take) begin
      turn_r <= ~turn_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Pools
  // ---------------------------------------------------------------------------
  word_t       pool_mem [NUM_THREADS] [POOL_WORDS];
  pool_ptr_t   wr_ptr_r [NUM_THREADS];
  pool_ptr_t   rd_ptr_r [NUM_THREADS];
  pool_count_t count_r  [NUM_THREADS];
  logic        full_r   [NUM_THREADS];
  logic        push     [NUM_THREADS];
  logic        pop      [NUM_THREADS];
  pool_count_t count_nxt[NUM_THREADS];

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_pool

    assign push[t] = take && (turn_r == t[0]) && !full_r[t] && i_thread_idle[t];
    assign pop[t]  = i_pool_pop[t] && (count_r[t] != '0);

    always_comb begin
      count_nxt[t] = count_r[t];
      if (push[t] && !pop[t]) begin
        count_nxt[t] = count_r[t] + 1'b1;
      end else if (pop[t] && !push[t]) begin
        count_nxt[t] = count_r[t] - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r[t] <= '0;
        rd_ptr_r[t] <= '0;
        count_r[t]  <= '0;
        full_r[t]   <= 1'b0;
      end else begin
        if (push[t]) begin
          wr_ptr_r[t] <= wr_ptr_r[t] + 1'b1;
        end
        if (pop[t]) begin
          rd_ptr_r[t] <= rd_ptr_r[t] + 1'b1;
        end
        count_r[t] <= count_nxt[t];
        full_r[t]  <= (count_nxt[t] == POOL_WORDS[COUNT_W-1:0]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (push[t]) begin
        pool_mem[t][wr_ptr_r[t]] <= i_ent_data;
      end
    end

    // An empty pool shows zero, so a stale word is never visible.
    assign o_pool_word[t] = (count_r[t] != '0) ? pool_mem[t][rd_ptr_r[t]] : '0;
    assign o_pool_full[t] = full_r[t];

  end : g_pool

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert

    a_pop_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pool_pop[t] |-> count_r[t] != '0)
    else $error("pool %0d popped while empty", t);

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[t] <= pool_count_t'(POOL_WORDS))
    else $error("pool %0d count out of range", t);

    a_full_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     full_r[t] == (count_r[t] == POOL_WORDS[COUNT_W-1:0]))
    else $error("pool %0d full flag wrong", t);

  end : g_assert

  a_not_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ent_ready)
  else $error("entropy ready while in reset");
`endif

endmodule
