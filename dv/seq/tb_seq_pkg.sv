// =============================================================================
// tb_seq_pkg.sv : shared checks of the sequencer benches
// =============================================================================

package tb_seq_pkg;
  import ipk_pkg::*;

  localparam int OPERAND_WORDS = 144;
  localparam int PREP_BASE = 192;

  // ---------------------------------------------------------------------------
  // End-of-job check
  // ---------------------------------------------------------------------------
  // Status, nothing stored after an error, the prepared words of a slot
  // preparation and the result words of any other job. Each mismatch is
  // printed under the name of the copy, and errors returns their number.
  task automatic check_job_end(
      input string who, input logic [7:0] opcode, input int unsigned n_bytes,
      input int unsigned e_bytes, input logic [7:0] end_status, input logic [7:0] expect_status,
      input int stored_words, input word_t stored[OPERAND_WORDS], input int result_words,
      input word_t result_data[OPERAND_WORDS], input word_t slot_image[SLOT_WORDS],
      output int errors);
    errors = 0;
    if (end_status != expect_status) begin
      $display("ERROR: %s: opcode %02x L=%0d E=%0d status %02x, expected %02x", who, opcode,
               n_bytes, e_bytes, end_status, expect_status);
      errors++;
    end
    if (end_status != 8'h00 && stored_words != 0) begin
      $display("ERROR: %s: %0d result words stored before status %02x", who, stored_words,
               end_status);
      errors++;
    end
    if (expect_status != 8'h00) return;

    if (opcode == OP_SLOT_PREP) begin
      for (int index = 0; index < result_words; index++) begin
        if (slot_image[PREP_BASE+index] != result_data[index]) begin
          $display("ERROR: %s: prepared word %0d %h, expected %h", who, index,
                   slot_image[PREP_BASE+index], result_data[index]);
          errors++;
          break;
        end
      end
    end else if (stored_words != result_words) begin
      $display("ERROR: %s: %0d result words stored, expected %0d", who, stored_words,
               result_words);
      errors++;
    end else begin
      for (int index = 0; index < result_words; index++) begin
        if (stored[index] != result_data[index]) begin
          $display("ERROR: %s: opcode %02x L=%0d E=%0d result word %0d %h, expected %h", who,
                   opcode, n_bytes, e_bytes, index, stored[index], result_data[index]);
          errors++;
          break;
        end
      end
    end
  endtask

endpackage
