// =============================================================================
// ipk_ram_sp.sv : single-port RAM wrapper with behavioral model
// =============================================================================

module ipk_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 65,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------
  // Synthesis defines IPK_RAM_MACROS to map arrays above MACRO_MIN_BITS to PDK
  // macros. Simulation, formal proofs and smaller arrays keep the registers.
`ifdef IPK_RAM_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Read data holds its value between reads, like the macro's output latch.
  logic [WIDTH-1:0] mem     [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  if (USE_MACRO && DEPTH == 128) begin : g_macro_128

    // -------------------------------------------------------------------------
    // 128-word arrays
    // -------------------------------------------------------------------------
    // The kit's only 128-word single-port macro is 64 bits wide. Whole 64-bit
    // columns go to it and the bits above them to registers, because a second
    // macro for one spare bit would double the array's area.
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned COLS = WIDTH / MACRO_WIDTH;
    localparam int unsigned MACRO_BITS = COLS * MACRO_WIDTH;
    localparam int unsigned FLOP_W = WIDTH - MACRO_BITS;

    if (COLS == 0) begin : g_bad_shape
      $error("ipk_ram_sp: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end

    // Macro columns
    for (genvar c = 0; c < COLS; c++) begin : g_col
      localparam int unsigned LSB = c * MACRO_WIDTH;

      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata[LSB+:MACRO_WIDTH]),
          .rd_out (o_rdata[LSB+:MACRO_WIDTH])
      );
    end

    // Register columns
    // The port is registered, and a write lands in the cycle after its
    // request, so the wrapper's inputs reach no D pin of the DEPTH rows. In
    // the layout those paths ran from the bank arbitration into every row,
    // too long for setup and too short for hold at once. A read selects its
    // row in the next cycle, after a write of the cycle before has landed,
    // and a holding register then keeps the bits until the next read, like
    // the macro's output. They take no reset, since the macro's output is
    // undefined until its first read.
    if (FLOP_W > 0) begin : g_flops
      logic [FLOP_W-1:0] flop_mem     [DEPTH];
      logic [    AW-1:0] row_r;
      logic              write_r;
      logic [FLOP_W-1:0] wdata_r;
      logic              read_last_r;
      logic [FLOP_W-1:0] flop_rdata;
      logic [FLOP_W-1:0] flop_rdata_r;

      always_ff @(posedge i_clk) begin
        write_r     <= i_en && i_we;
        read_last_r <= i_en && !i_we;
        if (i_en) begin
          row_r <= i_addr;
        end
        if (i_en && i_we) begin
          wdata_r <= i_wdata[WIDTH-1:MACRO_BITS];
        end
      end

      always_ff @(posedge i_clk) begin
        if (write_r) begin
          flop_mem[row_r] <= wdata_r;
        end
        if (read_last_r) begin
          flop_rdata_r <= flop_mem[row_r];
        end
      end

      assign flop_rdata = read_last_r ? flop_mem[row_r] : flop_rdata_r;
      assign o_rdata[WIDTH-1:MACRO_BITS] = flop_rdata;
    end

  end else if (USE_MACRO) begin : g_macro

    // Macro shape
    localparam int unsigned MACRO_DEPTH = (DEPTH >= 2048) ? 2048 : (DEPTH >= 256) ? 256 : 64;
    localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 2048) ? 39 :
                                          (MACRO_DEPTH == 64)   ? 22 :
                                          (WIDTH % 128 == 0)    ? 128 :
                                          (WIDTH % 64 == 0)     ? 64 : 34;
    localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;

    if ((DEPTH % MACRO_DEPTH) != 0 || (1 << AW) != DEPTH) begin : g_bad_shape
      $error("ipk_ram_sp: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end

    logic [MACRO_AW-1:0] macro_addr;
    logic [   ROW_W-1:0] row;
    logic [  WIDE_W-1:0] wdata_wide;
    logic [  WIDE_W-1:0] row_rdata   [ROWS];

    assign macro_addr = i_addr[MACRO_AW-1:0];

    if (ROWS > 1) begin : g_row_addr
      assign row = i_addr[AW-1:MACRO_AW];
    end else begin : g_one_row
      assign row = '0;
    end

    always_comb begin
      wdata_wide            = '0;
      wdata_wide[WIDTH-1:0] = i_wdata;
    end

    // Macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        localparam int unsigned LSB = c * MACRO_WIDTH;

        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x22
          fakeram_64x22 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
          );
        end else if (MACRO_WIDTH == 128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
          );
        end else if (MACRO_WIDTH == 64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
          );
        end else begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read row select
    // Only the row that was read drives the output, and it holds its data until
    // the next read, so the select is loaded on reads alone.
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];
    end else begin : g_row_direct
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end

  end else begin : g_model

    // -------------------------------------------------------------------------
    // Behavioral model
    // -------------------------------------------------------------------------
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end

endmodule
