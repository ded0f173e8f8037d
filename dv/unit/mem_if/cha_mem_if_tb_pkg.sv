// Memory interface testbench definitions

package cha_mem_if_tb_pkg;

  import cha_pkg::*;

  typedef logic [BEATS-1:0][DATA_W-1:0] tb_line_data_t;
  typedef logic [BEATS-1:0][BE_W-1:0] tb_line_bytes_t;
  typedef logic [BEATS-1:0][POISON_W-1:0] tb_line_poison_t;

  // Build the contents of a line never written
  function automatic tb_line_data_t initial_data(cha_line_t line);
    tb_line_data_t result;
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      for (int unsigned word = 0; word < POISON_W; word++) begin
        result[beat][word*64+:64] = {
          line[31:0], 16'h5a00 | 16'(beat * POISON_W + word), line[15:0]
        };
      end
    end
    return result;
  endfunction

  // Poison lines whose address ends in 0x3d, one word a beat
  function automatic tb_line_poison_t initial_poison(cha_line_t line);
    tb_line_poison_t result;
    result = '0;
    if (line[7:0] == 8'h3d) begin
      for (int unsigned beat = 0; beat < BEATS; beat++) result[beat][beat] = 1'b1;
    end
    return result;
  endfunction

  // Apply one write to the poison bits of a beat, in a buffer or in memory
  // A clean write clears a word's bit only when it covers all eight bytes of the word.
  function automatic logic [POISON_W-1:0] apply_poison(
    logic [POISON_W-1:0] old_poison, logic [POISON_W-1:0] new_poison, logic [BE_W-1:0] byte_mask);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      if ((byte_mask[word*8+:8] == '1) && !new_poison[word]) result[word] = 1'b0;
      else result[word] = old_poison[word] | new_poison[word];
    end
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] apply_bytes(
    logic [DATA_W-1:0] old_data, logic [DATA_W-1:0] new_data, logic [BE_W-1:0] byte_mask);
    logic [DATA_W-1:0] result;
    for (int unsigned byte_index = 0; byte_index < BE_W; byte_index++) begin
      result[byte_index*8+:8] = byte_mask[byte_index] ? new_data[byte_index*8+:8] :
                                                        old_data[byte_index*8+:8];
    end
    return result;
  endfunction

endpackage
