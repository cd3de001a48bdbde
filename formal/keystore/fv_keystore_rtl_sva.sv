// =============================================================================
// fv_keystore_rtl_sva.sv : key store formal section as concurrent SVA
// =============================================================================

module fv_keystore_rtl_sva
  import ipk_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input slot_meta_t  [  NUM_SLOTS-1:0]            i_slot_meta,
    input key_req_t    [NUM_THREADS-1:0]            i_key_req,
    input logic        [NUM_THREADS-1:0]            o_key_word_valid,
    input word_t       [NUM_THREADS-1:0]            o_key_word,
    input logic        [NUM_THREADS-1:0]            accept,
    input logic        [NUM_THREADS-1:0]            grant,
    input slot_state_e [NUM_THREADS-1:0]            req_state,
    input slot_state_e [  NUM_SLOTS-1:0]            state_r,
    input logic        [  NUM_SLOTS-1:0][GEN_W-1:0] gen_r,
    input logic        [  NUM_SLOTS-1:0]            run_r,
    input thread_id_t  [  NUM_SLOTS-1:0]            run_thread_r,
    input logic        [  NUM_SLOTS-1:0]            prep_done_ok,
    input logic        [NUM_THREADS-1:0]            busy_r,
    input logic        [NUM_THREADS-1:0]            act_r,
    input logic        [NUM_THREADS-1:0]            word_r,
    input logic        [NUM_THREADS-1:0]            refuse_r,
    input slot_id_t    [NUM_THREADS-1:0]            rd_slot_r,
    input logic        [NUM_THREADS-1:0][GEN_W-1:0] wr_gen_r,
    input logic        [NUM_THREADS-1:0]            wr_r,
    input logic                                     ram_we,
    input logic                                     put_now,
    input logic                                     rd_thread
);

  // ---------------------------------------------------------------------------
  // Shadow of the formal section
  // ---------------------------------------------------------------------------
  // Owned when accepted: a host read of a READY slot with its owner tag, or a
  // preparation request of the thread's own running job under its generation
  logic [NUM_THREADS-1:0] owned;
  logic [NUM_THREADS-1:0] owned_r;
  logic [  NUM_SLOTS-1:0] ready_r;
  logic [  NUM_SLOTS-1:0] ready_cause_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      owned[t] = ((req_state[t] == SS_READY) && !i_key_req[t].write &&
                  (i_slot_meta[i_key_req[t].slot].owner_tag == i_key_req[t].owner_tag)) ||
                 (i_key_req[t].prep && (i_key_req[t].opcode == OP_SLOT_PREP) &&
                  (req_state[t] == SS_PREPARING) && run_r[i_key_req[t].slot] &&
                  (run_thread_r[i_key_req[t].slot] == 1'(t)) &&
                  (i_key_req[t].generation == gen_r[i_key_req[t].slot]));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!i_rst_n) begin
        owned_r[t] <= 1'b0;
      end else if (accept[t]) begin
        owned_r[t] <= owned[t];
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ready_r[s]       <= i_rst_n && (state_r[s] == SS_READY);
      ready_cause_r[s] <= i_rst_n && prep_done_ok[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_fv_word_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_word_valid[t] |-> owned_r[t]);

    a_fv_burst_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r[t] |-> busy_r[t] && owned_r[t]);

    a_fv_word_in_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) word_r[t] |-> busy_r[t] && owned_r[t]);

    a_fv_refusal_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refuse_r[t] |-> busy_r[t] && !act_r[t]);

    a_fv_quiet_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_key_word_valid[t] |-> (o_key_word[t] == '0));

    a_fv_grant_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[t] |-> owned[t]);

    a_fv_put_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we && put_now && (rd_thread == 1'(t)) |->
        (state_r[rd_slot_r[t]] == SS_PREPARING) && run_r[rd_slot_r[t]] &&
        (run_thread_r[rd_slot_r[t]] == 1'(t)) && (gen_r[rd_slot_r[t]] == wr_gen_r[t]) &&
        owned_r[t] && wr_r[t]);
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_fv_ready_by_prep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[s] == SS_READY) |-> ready_r[s] || ready_cause_r[s]);
  end

endmodule

bind ipk_keystore fv_keystore_rtl_sva u_fv_sva (.*);
