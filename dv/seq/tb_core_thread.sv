// =============================================================================
// tb_core_thread.sv : thread services over the operand memory thread port
// =============================================================================

module tb_core_thread
  import ipk_pkg::*;
#(
    parameter int unsigned COPY = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Bench control
    input  logic              i_go,
    output logic              o_loaded,
    output logic              o_done,
    output logic              o_eof,
    output logic              o_pass,
    output int unsigned       o_exec_cycles,
    output logic        [7:0] o_status,
    output logic        [7:0] o_opcode,
    output int unsigned       o_n_bytes,
    output int unsigned       o_e_bytes,
    output logic              o_skipped,
    // Sequencer
    output logic              o_start,
    output job_params_t       o_params,
    input  logic              i_sys_valid,
    output logic              o_sys_ready,
    input  sys_req_t          i_sys,
    output logic              o_sys_done,
    // Clears
    output logic              o_opmem_clear,
    input  logic              i_opmem_clear_busy,
    output logic              o_array_clear,
    input  logic              i_array_clear_busy,
    input  logic              i_array_idle,
    // Operand memory thread port
    output logic              o_tp_valid,
    input  logic              i_tp_ready,
    output logic              o_tp_we,
    output opaddr_t           o_tp_addr,
    output word_t             o_tp_wdata,
    input  logic              i_tp_rvalid,
    input  word_t             i_tp_rdata,
    input  logic              i_perr
);

  localparam int MAX_OPERANDS = 12;
  localparam int OPERAND_WORDS = 144;
  localparam int PREP_BASE = 192;
  localparam int PREP_WORDS = 64;

  // ---------------------------------------------------------------------------
  // Job data
  // ---------------------------------------------------------------------------
  int fd;
  string vector_path;
  int operand_count;
  string operand_kind[MAX_OPERANDS];
  int operand_words[MAX_OPERANDS];
  word_t operand_data[MAX_OPERANDS][OPERAND_WORDS];
  int rand_count;
  word_t rand_data[64];
  int result_words;
  word_t result_data[OPERAND_WORDS];
  logic [7:0] expect_status;
  int abort_at;
  logic [7:0] job_opcode;
  int unsigned job_n_bytes;
  int unsigned job_e_bytes;
  logic [7:0] job_flags;
  slot_type_e job_slot_type;
  int unsigned job_aux_bits;
  word_t slot_image[SLOT_WORDS];
  int kput_ptr;
  word_t stored[OPERAND_WORDS];
  int stored_words;
  longint cycle;
  longint exec_start;
  int unsigned exec_count;
  logic [7:0] end_status;
  logic ended;
  logic job_error;
  int errors;

  function automatic void report(string text);
    $display("ERROR: thread %0d: %s", COPY, text);
    job_error = 1'b1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (i_tp_rvalid) begin
      if (kput_ptr >= 0) begin
        slot_image[kput_ptr%SLOT_WORDS] = i_tp_rdata;
        kput_ptr++;
      end else begin
        stored[stored_words] = i_tp_rdata;
        stored_words++;
      end
    end
    if (i_perr && i_rst_n) report("parity error");
  end

  function automatic int read_hex(int handle);
    longint unsigned value;
    if ($fscanf(handle, "%h", value) != 1) $fatal(1, "thread %0d: vector file ends early", COPY);
    return int'(value);
  endfunction

  function automatic word_t read_word(int handle);
    word_t value;
    if ($fscanf(handle, "%h", value) != 1) $fatal(1, "thread %0d: vector file ends early", COPY);
    return value;
  endfunction

  function automatic logic read_job();
    string tag;
    int code, job_copy, count;
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "eof") return 1'b0;
      if (tag != "job") $fatal(1, "thread %0d: unexpected token %s", COPY, tag);
      job_copy = read_hex(fd);
      job_opcode = 8'(read_hex(fd));
      job_n_bytes = read_hex(fd);
      job_e_bytes = read_hex(fd);
      expect_status = 8'(read_hex(fd));
      operand_count = read_hex(fd);
      rand_count = read_hex(fd);
      abort_at = read_hex(fd);
      job_flags = 8'(read_hex(fd));
      job_slot_type = slot_type_e'(read_hex(fd));
      job_aux_bits = read_hex(fd);
      for (int index = 0; index < operand_count; index++) begin
        code = $fscanf(fd, "%s", tag);
        code = $fscanf(fd, "%s", operand_kind[index]);
        operand_words[index] = read_hex(fd);
        for (int word = 0; word < operand_words[index]; word++) begin
          operand_data[index][word] = read_word(fd);
        end
      end
      code = $fscanf(fd, "%s", tag);
      for (int index = 0; index < rand_count; index++) rand_data[index] = read_word(fd);
      code = $fscanf(fd, "%s", tag);
      count = read_hex(fd);
      result_words = count;
      for (int index = 0; index < count; index++) result_data[index] = read_word(fd);

      // A slot image of 0 words keeps the image of the previous job
      code = $fscanf(fd, "%s", tag);
      count = read_hex(fd);
      if (job_copy == int'(COPY) && count != 0) begin
        for (int index = 0; index < SLOT_WORDS; index++) slot_image[index] = '0;
      end
      for (int index = 0; index < count; index++) begin
        word_t value;
        value = read_word(fd);
        if (job_copy == int'(COPY)) slot_image[index] = value;
      end
      if (job_copy == int'(COPY)) return 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Thread port access
  // ---------------------------------------------------------------------------
  // Valid stays high between back-to-back accesses and the caller drops it
  // after the burst. Verilator let the drop of one access win over the raise
  // of the next in the same time step, so every second word was lost.
  task automatic port_write(input opaddr_t addr, input word_t data);
    o_tp_valid <= 1'b1;
    o_tp_we    <= 1'b1;
    o_tp_addr  <= addr;
    o_tp_wdata <= data;
    @(posedge i_clk);
    while (!i_tp_ready) @(posedge i_clk);
  endtask

  task automatic port_read(input opaddr_t addr);
    o_tp_valid <= 1'b1;
    o_tp_we    <= 1'b0;
    o_tp_addr  <= addr;
    @(posedge i_clk);
    while (!i_tp_ready) @(posedge i_clk);
  endtask

  function automatic int kind_bytes(len_kind_e kind, int words);
    case (kind)
      LEN_N:    return int'(job_n_bytes);
      LEN_E:    return int'(job_e_bytes);
      LEN_HALF: return int'(job_n_bytes) / 2;
      default:  return 8 * words;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Services
  // ---------------------------------------------------------------------------
  task automatic serve();
    sys_req_t request;
    int next_operand, next_rand, words, expected;
    next_operand = 0;
    next_rand = 0;
    forever begin
      o_sys_ready <= 1'b1;
      @(posedge i_clk);
      o_sys_done <= 1'b0;
      if (!(i_sys_valid && o_sys_ready)) continue;
      request = i_sys;
      o_sys_ready <= 1'b0;
      case (request.op)
        SYS_LOAD: begin
          words = (kind_bytes(request.len_kind, int'(request.words)) + 7) / 8;
          if (next_operand >= operand_count || operand_words[next_operand] != words ||
              operand_kind[next_operand] != request.len_kind.name().substr(
                  4, 4
              )) begin
            report($sformatf(
                   "LOAD %s of %0d words does not match the input buffer",
                   request.len_kind.name(),
                   words
                   ));
          end else begin
            for (int index = 0; index < words; index++) begin
              port_write(opaddr_t'(int'(request.base) + index), operand_data[next_operand][index]);
            end
            o_tp_valid <= 1'b0;
          end
          next_operand++;
          o_sys_done <= 1'b1;
        end
        SYS_RAND: begin
          for (int index = 0; index < int'(request.words); index++) begin
            port_write(opaddr_t'(int'(request.base) + index), rand_data[next_rand]);
            next_rand++;
          end
          o_tp_valid <= 1'b0;
          o_sys_done <= 1'b1;
        end
        SYS_STORE: begin
          words = (kind_bytes(request.len_kind, int'(request.words)) + 7) / 8;
          expected = stored_words + words;
          for (int index = 0; index < words; index++) begin
            port_read(opaddr_t'(int'(request.base) + index));
          end
          o_tp_valid <= 1'b0;
          while (stored_words < expected) @(posedge i_clk);
          o_sys_done <= 1'b1;
        end
        SYS_KEY: begin
          for (int index = 0; index < int'(request.words); index++) begin
            port_write(opaddr_t'(int'(request.base) + index),
                       slot_image[(int'(request.key_offset)+index)%SLOT_WORDS]);
          end
          o_tp_valid <= 1'b0;
          o_sys_done <= 1'b1;
        end
        SYS_KPUT: begin
          if (int'(request.key_offset) + int'(request.words) > PREP_WORDS) begin
            report("KPUT beyond the prepared-constants area");
          end
          kput_ptr = PREP_BASE + int'(request.key_offset);
          expected = kput_ptr + int'(request.words);
          for (int index = 0; index < int'(request.words); index++) begin
            port_read(opaddr_t'(int'(request.base) + index));
          end
          o_tp_valid <= 1'b0;
          while (kput_ptr < expected) @(posedge i_clk);
          kput_ptr = -1;
          o_sys_done <= 1'b1;
        end
        SYS_EXEC: exec_start = cycle;
        SYS_END: begin
          exec_count = int'(cycle - exec_start);
          end_status = request.status;
          ended = 1'b1;
          o_sys_ready <= 1'b0;
          return;
        end
        default:  report($sformatf("service %s not modelled", request.op.name()));
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Job loop
  // ---------------------------------------------------------------------------
  initial begin
    o_start = 1'b0;
    o_params = '0;
    o_sys_ready = 1'b0;
    o_sys_done = 1'b0;
    o_opmem_clear = 1'b0;
    o_array_clear = 1'b0;
    o_tp_valid = 1'b0;
    o_tp_we = 1'b0;
    o_tp_addr = '0;
    o_tp_wdata = '0;
    o_loaded = 1'b0;
    o_done = 1'b0;
    o_eof = 1'b0;
    o_pass = 1'b0;
    o_exec_cycles = 0;
    o_status = '0;
    o_opcode = '0;
    o_n_bytes = 0;
    o_e_bytes = 0;
    o_skipped = 1'b0;
    stored_words = 0;
    kput_ptr = -1;
    job_error = 1'b0;
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "no +vectors= file given");
    fd = $fopen(vector_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path);
    @(posedge i_clk iff i_rst_n);
    forever begin
      if (!read_job()) begin
        o_eof = 1'b1;
        break;
      end
      o_loaded = 1'b1;
      @(posedge i_clk iff i_go);
      o_loaded = 1'b0;
      o_done = 1'b0;
      job_error = 1'b0;
      ended = 1'b0;
      stored_words = 0;

      // Bit 29 of the abort field leaves this thread idle for the job, so the
      // other one runs alone
      o_skipped = abort_at[29];
      if (o_skipped) begin
        o_exec_cycles = 0;
        o_status = expect_status;
        o_opcode = job_opcode;
        o_n_bytes = job_n_bytes;
        o_e_bytes = job_e_bytes;
        o_pass = 1'b1;
        o_done = 1'b1;
        continue;
      end

      // The partition and the modulus buffer start clear, as after a job.
      o_opmem_clear <= 1'b1;
      o_array_clear <= 1'b1;
      @(posedge i_clk);
      o_opmem_clear <= 1'b0;
      o_array_clear <= 1'b0;
      @(posedge i_clk);
      while (i_opmem_clear_busy || i_array_clear_busy) @(posedge i_clk);

      // Each thread starts in a cycle of its own slot parity, so both see
      // the array in the same phase and their counts can be compared.
      while ((cycle % 2) != longint'(COPY)) @(posedge i_clk);

      o_params <= '0;
      o_params.opcode <= job_op_e'(job_opcode);
      o_params.n_bytes <= nbytes_t'(job_n_bytes);
      o_params.e_bytes <= nbytes_t'(job_e_bytes);
      o_params.words <= wcount_t'((job_n_bytes + 7) / 8 < 2 ? 2 : (job_n_bytes + 7) / 8);
      o_params.flags <= job_flags;
      o_params.slot_type <= job_slot_type;
      o_params.slot_aux_bits <= 13'(job_aux_bits);
      o_start <= 1'b1;
      @(posedge i_clk);
      o_start <= 1'b0;
      serve();
      while (!i_array_idle) @(posedge i_clk);

      tb_seq_pkg::check_job_end($sformatf("thread %0d", COPY), job_opcode, job_n_bytes,
                                job_e_bytes, end_status, expect_status, stored_words, stored,
                                result_words, result_data, slot_image, errors);
      if (errors != 0) job_error = 1'b1;
      o_exec_cycles = exec_count;
      o_status = end_status;
      o_opcode = job_opcode;
      o_n_bytes = job_n_bytes;
      o_e_bytes = job_e_bytes;
      o_pass = !job_error;
      o_done = 1'b1;
    end
  end

endmodule
