// Region cache testbench classes

package cha_rc_tb_pkg;

  import cha_pkg::*;
  import cha_rc_pkg::*;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 8 * LINE_BYTES;
  localparam int unsigned LINE_WORDS = LINE_BYTES / 8;
  localparam int unsigned BEAT_WORDS = POISON_W;
  localparam int unsigned ERROR_PRINT_LIMIT = 30;
  localparam int unsigned ERROR_STOP_LIMIT = 200;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_WORDS-1:0] line_poison_t;

  typedef struct packed {
    line_poison_t poison;
    line_data_t data;
  } line_value_t;

  // One accelerator request as the agent sent it
  typedef struct {
    int unsigned tag;
    cha_rc_acc_op_e opcode;
    cha_line_t line;
    bit beat;
    logic [BE_W-1:0] byte_en;
    logic [DATA_W-1:0] data;
    longint unsigned accepted;
    bit lenient;
  } acc_txn_t;

  // Run state
  longint unsigned cycle;
  longint unsigned fab_cycle;
  int unsigned error_count;
  string first_error = "";
  int unsigned run_seed;

  function automatic void fail(string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    if (error_count <= ERROR_PRINT_LIMIT) $error("[%0d] %s", cycle, msg);
    if (error_count == ERROR_STOP_LIMIT) $fatal(1, "too many errors, first: %s", first_error);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Seeded random stream; every model has its own, so one domain's calls do not shift another's
  class cha_rc_rng;
    longint unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = 64'h9e3779b97f4a7c15 ^ ({32'h0, seed} * 64'hbf58476d1ce4e5b9)
          ^ ({32'h0, stream} * 64'h94d049bb133111eb);
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + (next() % (high - low + 1));
    endfunction

    function bit chance(int unsigned per_mille);
      return (next() % 1000) < per_mille;
    endfunction

    function logic [DATA_W-1:0] beat();
      logic [DATA_W-1:0] value;
      for (int i = 0; i < DATA_W / 32; i++) value[32*i+:32] = next();
      return value;
    endfunction
  endclass

  // Address helpers
  function automatic logic [ADDR_W-1:0] addr_of(cha_line_t line);
    return {line, {OFFSET_W{1'b0}}};
  endfunction

  function automatic int unsigned home_of(cha_line_t line);
    return int'(rc_line_home(line));
  endfunction

  // Line of a home, a set within that home's quarter and a cache tag
  function automatic cha_line_t make_line(int unsigned home, int unsigned home_set,
                                          longint unsigned ctag);
    cha_line_t line;
    int unsigned set;
    set = (home_set % (RC_SETS / RC_HOMES)) * RC_HOMES + (home % RC_HOMES);
    line = cha_line_t'(ctag) << RC_SET_W;
    line[RC_SET_W-1:0] = RC_SET_W'(set);
    return line;
  endfunction

  // Lines with this bit set lie outside every home window and get error answers
  localparam int unsigned ERROR_LINE_BIT = LINE_W - 2;

  function automatic bit is_error_line(cha_line_t line);
    return line[ERROR_LINE_BIT];
  endfunction

  // Fixed initial memory contents of every line, a hash of the seed and the line
  function automatic longint unsigned mix64(longint unsigned value);
    value = (value ^ (value >> 30)) * 64'hbf58476d1ce4e5b9;
    value = (value ^ (value >> 27)) * 64'h94d049bb133111eb;
    return value ^ (value >> 31);
  endfunction

  function automatic line_data_t initial_data(cha_line_t line);
    line_data_t data;
    for (int w = 0; w < LINE_WORDS; w++)
      data[64*w+:64] = mix64({22'h0, line} ^ (longint'(run_seed) << 42) ^ longint'(w + 1));
    return data;
  endfunction

  // Apply one accelerator store to a line value: whole words written lose their poison
  function automatic line_value_t apply_store(line_value_t value, acc_txn_t txn);
    for (int b = 0; b < BE_W; b++)
      if (txn.byte_en[b]) value.data[256*txn.beat+8*b+:8] = txn.data[8*b+:8];
    for (int w = 0; w < BEAT_WORDS; w++)
      if (&txn.byte_en[8*w+:8]) value.poison[BEAT_WORDS*txn.beat+w] = 1'b0;
    return value;
  endfunction

  // Equal where it matters: poison bits always, data only in words that are not poisoned
  function automatic bit beat_matches(logic [DATA_W-1:0] data, logic [POISON_W-1:0] poison,
                                      logic [DATA_W-1:0] expected_data,
                                      logic [POISON_W-1:0] expected_poison);
    if (poison !== expected_poison) return 0;
    for (int w = 0; w < BEAT_WORDS; w++)
      if (!poison[w] && data[64*w+:64] !== expected_data[64*w+:64]) return 0;
    return 1;
  endfunction

  function automatic bit line_matches(line_value_t seen, line_value_t expected);
    for (int b = 0; b < BEATS; b++)
      if (!beat_matches(seen.data[256*b+:256], seen.poison[BEAT_WORDS*b+:BEAT_WORDS],
                        expected.data[256*b+:256], expected.poison[BEAT_WORDS*b+:BEAT_WORDS]))
        return 0;
    return 1;
  endfunction

  `include "cha_rc_tb_ref_model.svh"
  `include "cha_rc_tb_scoreboard.svh"
  `include "cha_rc_tb_acc_agent.svh"
  `include "cha_rc_tb_home_model.svh"
  `include "cha_rc_tb_apb_driver.svh"

endpackage
