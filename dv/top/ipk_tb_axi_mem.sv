// =============================================================================
// ipk_tb_axi_mem.sv : AXI4 host memory model with errors and backpressure
// =============================================================================

module ipk_tb_axi_mem #(
    parameter int unsigned READ_LATENCY = 64,
    parameter int unsigned MAX_READS    = 8
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [  3:0] i_awid,
    input  logic [ 63:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    output logic         o_bvalid,
    input  logic         i_bready,
    output logic [  3:0] o_bid,
    output logic [  1:0] o_bresp,
    input  logic         i_arvalid,
    output logic         o_arready,
    input  logic [  3:0] i_arid,
    input  logic [ 63:0] i_araddr,
    input  logic [  7:0] i_arlen,
    output logic         o_rvalid,
    input  logic         i_rready,
    output logic [  3:0] o_rid,
    output logic [127:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast
);

  typedef longint unsigned addr_t;

  typedef struct {
    logic [3:0] id;
    addr_t      addr;
    int         len;
    int         beat;
    addr_t      ready_at;
    addr_t      accepted;
  } burst_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    addr_t      ready_at;
  } response_t;

  typedef struct {
    bit         is_write;
    addr_t      low;
    addr_t      high;
    logic [1:0] resp;
  } error_range_t;

  // ---------------------------------------------------------------------------
  // Storage and trackers
  // ---------------------------------------------------------------------------
  bit     [7:0] mem          [addr_t];
  bit           written      [addr_t];
  bit           line_read    [addr_t];
  addr_t        line_seq     [addr_t];
  addr_t        write_count;
  error_range_t errors       [$];

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  bit           backpressure;
  int unsigned  stall_percent;
  bit           interleave;
  addr_t        random_state;
  addr_t        cycle;
  int unsigned  protocol_errors;
  int unsigned  error_overlap;
  addr_t        latency_max;
  addr_t        beat_last;
  addr_t        run_start;
  int unsigned  reads_max;

  burst_t       reads        [$];
  burst_t       writes       [$];
  response_t    responses    [$];
  int           current;
  int           presented;
  logic   [1:0] write_resp;

  initial begin
    backpressure    = 1'b0;
    stall_percent   = 0;
    interleave      = 1'b0;
    random_state    = 64'h9E3779B97F4A7C15;
    cycle           = 0;
    write_count     = 0;
    protocol_errors = 0;
    error_overlap   = 0;
    latency_max     = 0;
    beat_last       = 0;
    run_start       = 0;
    reads_max       = 0;
    current         = -1;
    presented       = -1;
    write_resp      = 2'b00;
    o_awready       = 1'b0;
    o_wready        = 1'b0;
    o_bvalid        = 1'b0;
    o_bid           = '0;
    o_bresp         = '0;
    o_arready       = 1'b0;
    o_rvalid        = 1'b0;
    o_rid           = '0;
    o_rdata         = '0;
    o_rresp         = '0;
    o_rlast         = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Back door for the script
  // ---------------------------------------------------------------------------
  function automatic void seed(input addr_t value);
    random_state = value ^ 64'h9E3779B97F4A7C15;
    if (random_state == 0) random_state = 1;
  endfunction

  function automatic addr_t next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state;
  endfunction

  function automatic bit stall();
    if (!backpressure) return 1'b0;
    return (next_random() % 100) < stall_percent;
  endfunction

  function automatic void poke(input addr_t addr, input logic [7:0] value);
    mem[addr] = value;
    if (written.exists(addr)) written.delete(addr);
    if (line_seq.exists(addr & ~addr_t'(15))) line_seq.delete(addr & ~addr_t'(15));
  endfunction

  function automatic logic [7:0] peek(input addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit was_written(input addr_t addr);
    return written.exists(addr);
  endfunction

  function automatic bit was_read(input addr_t addr);
    return line_read.exists(addr & ~addr_t'(15));
  endfunction

  function automatic addr_t sequence_of(input addr_t addr);
    return line_seq.exists(addr & ~addr_t'(15)) ? line_seq[addr&~addr_t'(15)] : 0;
  endfunction

  function automatic void clear_tracking();
    written.delete();
    line_read.delete();
    line_seq.delete();
  endfunction

  function automatic void add_error(input bit is_write, input addr_t low, input addr_t high,
                                    input logic [1:0] resp);
    error_range_t range;
    range.is_write = is_write;
    range.low      = low;
    range.high     = high;
    range.resp     = resp;
    errors.push_back(range);
  endfunction

  function automatic void clear_errors();
    errors.delete();
  endfunction

  function automatic logic [1:0] beat_error(input bit is_write, input addr_t line);
    logic [1:0] resp;
    resp = 2'b00;
    foreach (errors[index]) begin
      if (errors[index].is_write == is_write && errors[index].low < line + 16 &&
          line < errors[index].high && errors[index].resp > resp)
        resp = errors[index].resp;
    end
    return resp;
  endfunction

  function automatic addr_t beat_line(input burst_t burst);
    return (burst.addr & ~addr_t'(15)) + addr_t'(16 * burst.beat);
  endfunction

  // Reads outstanding for the thread that owns the ID group
  function automatic int unsigned thread_reads(input logic group);
    int unsigned count;
    count = 0;
    foreach (reads[index]) if (reads[index].id[2] == group) count++;
    return count;
  endfunction

  // Oldest burst of each ID is eligible once its latency has passed
  function automatic int pick_read();
    int candidates[$];
    bit seen[int];
    if (!interleave && current >= 0 && current < reads.size()) return current;
    foreach (reads[index]) begin
      if (!seen.exists(int'(reads[index].id))) begin
        seen[int'(reads[index].id)] = 1'b1;
        if (reads[index].ready_at <= cycle) candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    if (!interleave) return candidates[0];
    return candidates[next_random()%candidates.size()];
  endfunction

  // ---------------------------------------------------------------------------
  // Bus side
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      current   = -1;
      presented = -1;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
    end else begin
      cycle++;

      // Read address
      if (i_arvalid && o_arready) begin
        burst_t burst;
        burst.id       = i_arid;
        burst.addr     = i_araddr;
        burst.len      = int'(i_arlen);
        burst.beat     = 0;
        burst.ready_at = cycle + READ_LATENCY - 1;
        burst.accepted = cycle;
        reads.push_back(burst);
        if (reads.size() > reads_max) reads_max = reads.size();
        if (reads.size() > MAX_READS) begin
          $display("[%0t] axi: %0d reads outstanding", $time, reads.size());
          protocol_errors++;
        end
        if (thread_reads(i_arid[2]) > MAX_READS / 2) begin
          $display("[%0t] axi: more than %0d reads outstanding for one thread", $time, MAX_READS / 2);
          protocol_errors++;
        end
      end
      o_arready <= !stall();

      // Read data
      if (o_rvalid && i_rready) begin
        if (beat_last + 1 != cycle) run_start = cycle;
        beat_last = cycle;
        reads[presented].beat++;
        if (reads[presented].beat > reads[presented].len) begin
          reads.delete(presented);
          if (current == presented) current = -1;
          else if (current > presented) current--;
        end
        presented = -1;
      end
      if (!o_rvalid || i_rready) begin
        int choice;
        choice = stall() ? -1 : pick_read();
        if (choice >= 0 && reads[choice].ready_at <= cycle) begin
          addr_t      line;
          logic [1:0] resp;
          line = beat_line(reads[choice]);
          resp = beat_error(1'b0, line);
          for (int lane = 0; lane < 16; lane++)
            o_rdata[8*lane+:8] <= (resp == 2'b00) ? peek(line + addr_t'(lane)) : 8'hEE;
          line_read[line] = 1'b1;
          // Read latency runs from the address handshake to the edge that takes
          // the first beat, less the unbroken run of other bursts' beats just
          // before it, which is queueing on the shared data channel.
          if (reads[choice].beat == 0) begin
            addr_t wait_cycles;
            addr_t queued;
            wait_cycles = cycle + 1 - reads[choice].accepted;
            queued = 0;
            if (beat_last == cycle && cycle > reads[choice].accepted)
              queued = cycle + 1 - ((run_start > reads[choice].accepted) ? run_start :
                                                                           reads[choice].accepted + 1);
            if (wait_cycles - queued > latency_max) latency_max = wait_cycles - queued;
          end
          if (resp != 2'b00 && thread_reads(reads[choice].id[2]) - 1 > error_overlap)
            error_overlap = thread_reads(reads[choice].id[2]) - 1;
          o_rvalid  <= 1'b1;
          o_rid     <= reads[choice].id;
          o_rresp   <= resp;
          o_rlast   <= (reads[choice].beat == reads[choice].len);
          presented = choice;
          current   = choice;
        end else begin
          o_rvalid <= 1'b0;
          o_rlast  <= 1'b0;
        end
      end

      // Write address
      if (i_awvalid && o_awready) begin
        burst_t burst;
        burst.id       = i_awid;
        burst.addr     = i_awaddr;
        burst.len      = int'(i_awlen);
        burst.beat     = 0;
        burst.ready_at = 0;
        burst.accepted = cycle;
        writes.push_back(burst);
      end
      o_awready <= !stall();

      // Write data, which waits for its address
      if (i_wvalid && o_wready) begin
        addr_t      line;
        logic [1:0] resp;
        line = beat_line(writes[0]);
        resp = beat_error(1'b1, line);
        if (writes[0].beat == 0) write_resp = 2'b00;
        if (resp > write_resp) write_resp = resp;
        if (i_wlast != (writes[0].beat == writes[0].len)) begin
          $display("[%0t] axi: wlast %0b on beat %0d of %0d", $time, i_wlast, writes[0].beat,
                   writes[0].len + 1);
          protocol_errors++;
        end
        if (resp == 2'b00) begin
          for (int lane = 0; lane < 16; lane++) begin
            if (i_wstrb[lane]) begin
              mem[line+addr_t'(lane)]     = i_wdata[8*lane+:8];
              written[line+addr_t'(lane)] = 1'b1;
            end
          end
          if (i_wstrb != 0) begin
            write_count++;
            line_seq[line] = write_count;
          end
        end
        writes[0].beat++;
        if (writes[0].beat > writes[0].len) begin
          response_t response;
          response.id       = writes[0].id;
          response.resp     = write_resp;
          response.ready_at = cycle + 2;
          responses.push_back(response);
          writes.delete(0);
        end
      end
      o_wready <= (writes.size() > 0) && !stall();

      // Write response
      if (o_bvalid && i_bready) responses.delete(0);
      if (!o_bvalid || i_bready) begin
        if (responses.size() > 0 && responses[0].ready_at <= cycle && !stall()) begin
          o_bvalid <= 1'b1;
          o_bid    <= responses[0].id;
          o_bresp  <= responses[0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
