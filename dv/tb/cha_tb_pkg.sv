// Testbench shared state

package cha_tb_pkg;

  import cha_pkg::*;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 8 * LINE_BYTES;
  localparam int unsigned LINE_WORDS = LINE_BYTES / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 8;
  localparam int unsigned NUM_TXN_IDS = 1 << TXN_ID_W;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LINE_WORDS-1:0] line_poison_t;
  typedef cha_line_t line_list_t[$];

  typedef enum int {
    HOST_I,
    HOST_S,
    HOST_E,
    HOST_M
  } host_state_e;

  typedef enum int {
    OWN_I,
    OWN_CLEAN,
    OWN_DIRTY
  } region_line_state_e;

  // Answer kinds a requester can hold or delay
  typedef enum int {
    KIND_SNOOP = 0,
    KIND_DATA  = 1,
    KIND_ACK   = 2
  } answer_kind_e;

  localparam int unsigned NUM_KINDS = 3;

  typedef struct {
    cha_rsp_t msg;
    answer_kind_e kind;
    longint unsigned due;
    bit held;
    bit raw_epoch;
  } rsp_item_t;

  typedef struct {
    cha_dat_t msg;
    answer_kind_e kind;
    longint unsigned due;
    bit held;
    bit raw_epoch;
  } dat_item_t;

  // Run state
  longint unsigned cycle;
  int unsigned error_count;
  string first_error = "";
  logic [INSTANCE_W-1:0] instance_id;
  bit in_reset;

  // Count a failure and keep the first reason for the verdict line
  function automatic void fail(string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    if (error_count <= ERROR_PRINT_LIMIT) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Random numbers, one xorshift stream for every model so a seed replays a run
  longint unsigned rng_state = 64'h9e3779b97f4a7c15;

  function automatic int unsigned urand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic void seed_random(int unsigned seed);
    rng_state = 64'h9e3779b97f4a7c15 ^ ({32'h0, seed} * 64'hbf58476d1ce4e5b9);
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(urand());
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (urand() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (urand() % 100) < percent;
  endfunction

  // Random ready, forced high once it has been low for low_max cycles (0 for no limit), and low
  // throughout a burst of 1 to burst_len cycles that starts with a chance of burst_pct a cycle
  function automatic logic random_ready(int unsigned percent, int unsigned low_max,
                                        int unsigned burst_pct, int unsigned burst_len,
                                        inout int unsigned low_run, inout int unsigned burst);
    logic ready;
    if (burst != 0) begin
      burst--;
      low_run++;
      return 1'b0;
    end
    ready   = chance(percent) || (low_max != 0 && low_run >= low_max);
    low_run = ready ? 0 : low_run + 1;
    if (burst_pct != 0 && chance(burst_pct)) burst = urange(1, burst_len);
    return ready;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int i = 0; i < LINE_BITS / 32; i++) data[32*i+:32] = urand();
    return data;
  endfunction

  // Addresses
  function automatic logic [ADDR_W-1:0] addr_of(cha_line_t line);
    return {line, {OFFSET_W{1'b0}}};
  endfunction

  function automatic cha_line_t line_of(logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  // Line of this instance from a case-file index: address = index * 256 + instance * 64
  function automatic cha_line_t line_at(longint unsigned index);
    return cha_line_t'((index << INSTANCE_W) | instance_id);
  endfunction

  // Memory content of a line that was never written
  function automatic line_data_t initial_line(cha_line_t line);
    line_data_t data;
    longint unsigned x;
    x = {22'h0, line} ^ 64'h5bd1e99512345678;
    for (int i = 0; i < LINE_WORDS; i++) begin
      x = x * 64'h2545f4914f6cdd1d + 64'h14057b7ef767814f;
      data[64*i+:64] = x ^ (x >> 29);
    end
    return data;
  endfunction

  // Merge bytes under a byte mask
  function automatic line_data_t merge_bytes(line_data_t old_data, line_data_t new_data,
                                             line_mask_t mask);
    line_data_t data;
    data = old_data;
    for (int i = 0; i < LINE_BYTES; i++) if (mask[i]) data[8*i+:8] = new_data[8*i+:8];
    return data;
  endfunction

  // A poisoned write sets a word's poison; a clean one clears it only if it writes all 8 bytes
  function automatic logic poison_word(logic old_poison, logic write_poison, logic [7:0] strobes);
    if (strobes == '0) return old_poison;
    if (write_poison) return 1'b1;
    if (&strobes) return 1'b0;
    return old_poison;
  endfunction

  // Backing store of the memory model
  line_data_t mem_data[cha_line_t];
  line_poison_t mem_poison[cha_line_t];
  int unsigned mem_reads[cha_line_t];
  int unsigned mem_writes[cha_line_t];

  function automatic line_data_t mem_read_data(cha_line_t line);
    if (mem_data.exists(line)) return mem_data[line];
    return initial_line(line);
  endfunction

  function automatic line_poison_t mem_read_poison(cha_line_t line);
    if (mem_poison.exists(line)) return mem_poison[line];
    return '0;
  endfunction

  // Quiesce commands written to a live region since its last enable, and whether the isolation
  // that ends the quiesce has moved the region's epoch on. Only the top-level testbench follows
  // the epoch, so only it sets epoch_tracked.
  bit epoch_tracked;
  int unsigned region_epoch_expected[NUM_REGIONS];
  bit region_live[NUM_REGIONS];
  bit quiesce_commanded[NUM_REGIONS];
  bit isolation_stepped[NUM_REGIONS];

  // Measurement counters kept by the monitor
  longint unsigned r_beats;
  longint unsigned host_accepts;
  longint unsigned credit_pulses;
  longint unsigned host_accept_log[$];
  longint unsigned r_first_beat;
  longint unsigned r_last_beat;
  longint unsigned ar_first_valid[cha_line_t];
  longint unsigned host_accept_cycle[cha_line_t];

  // Models
  `include "cha_tb_requester.sv"
  `include "cha_tb_host_agent.sv"
  `include "cha_tb_region_agent.sv"
  `include "cha_tb_ref_model.sv"

cha_tb_host_agent host;
  cha_tb_region_agent region[NUM_REGIONS];
  cha_tb_ref_model ref_model;

  // Build every model before the first clock edge
  function automatic void build();
    host = new();
    for (int r = 0; r < NUM_REGIONS; r++) region[r] = new(r);
    ref_model = new();
  endfunction

endpackage
