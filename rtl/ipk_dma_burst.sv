// =============================================================================
// ipk_dma_burst.sv : next AXI4 burst of a byte string
// =============================================================================

module ipk_dma_burst
  import ipk_pkg::*;
#(
    parameter int unsigned BADDR_W  = AXI_AW - 4,
    parameter int unsigned NBEATS_W = 6,
    parameter int unsigned BURST_W  = 5
) (
    input  logic [ BADDR_W-1:0] i_baddr,
    input  logic [NBEATS_W-1:0] i_rem,
    output logic [ BURST_W-1:0] o_beats,
    output logic [ BADDR_W-1:0] o_next_baddr,
    output logic                o_last
);

  localparam int unsigned PAGE_BEATS = 256;

  logic [        8:0] to_page;
  logic [BADDR_W-9:0] page_next;

  // A burst stops at 16 beats, at the end of the string and at a 4 KB page
  assign to_page = 9'(PAGE_BEATS) - {1'b0, i_baddr[7:0]};

  always_comb begin
    o_beats = BURST_W'(AXI_MAX_BEATS);
    if (i_rem < NBEATS_W'(AXI_MAX_BEATS)) begin
      o_beats = BURST_W'(i_rem);
    end
    if (to_page < 9'(o_beats)) begin
      o_beats = BURST_W'(to_page);
    end
  end

  // Only the beat within the page needs the burst length, so the page number
  // is incremented in parallel and picked when the burst ends the page.
  assign page_next = i_baddr[BADDR_W-1:8] + (BADDR_W - 8)'(1);
  assign o_next_baddr = {
    (to_page == 9'(o_beats)) ? page_next : i_baddr[BADDR_W-1:8], i_baddr[7:0] + 8'(o_beats)
  };

  assign o_last = (i_rem == NBEATS_W'(o_beats));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (i_rem != '0) begin
      a_burst_in_page : assert ({1'b0, i_baddr[7:0]} + 9'(o_beats) <= 9'(PAGE_BEATS));
      a_burst_length : assert ((o_beats != '0) && (o_beats <= BURST_W'(AXI_MAX_BEATS)));
      a_burst_within_string : assert (NBEATS_W'(o_beats) <= i_rem);
    end
  end
`endif

endmodule
