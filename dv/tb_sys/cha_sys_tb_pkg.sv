// System testbench shared state

package cha_sys_tb_pkg;

  import cha_pkg::*;
  import cha_rc_pkg::*;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 8 * LINE_BYTES;
  localparam int unsigned LINE_WORDS = LINE_BYTES / 8;
  localparam int unsigned BEAT_WORDS = POISON_W;
  localparam int unsigned ERROR_PRINT_LIMIT = 30;
  localparam int unsigned NUM_TXN_IDS = 1 << TXN_ID_W;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_WORDS-1:0] line_poison_t;

  typedef struct {
    line_data_t   data;
    line_poison_t poison;
  } line_value_t;

  // One accelerator request, with the beat a load must return
  typedef struct {
    int unsigned tag;
    cha_rc_acc_op_e opcode;
    cha_line_t line;
    bit beat;
    logic [BE_W-1:0] byte_en;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] expect_data;
    logic [POISON_W-1:0] expect_poison;
  } acc_op_t;

  // Run state
  longint unsigned cycle;
  int unsigned error_count;
  string first_error = "";

  function automatic void fail(string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    if (error_count <= ERROR_PRINT_LIMIT) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Random stream of the traffic generators
  longint unsigned rng_state = 64'h9e3779b97f4a7c15;

  function automatic void seed_random(int unsigned seed);
    rng_state = 64'h2545f4914f6cdd1d ^ ({32'h0, seed} * 64'hbf58476d1ce4e5b9);
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(urand());
  endfunction

  function automatic int unsigned urand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (urand() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (urand() % 100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[32*i+:32] = urand();
    return value;
  endfunction

  // Addresses
  function automatic logic [ADDR_W-1:0] addr_of(cha_line_t line);
    return {line, {OFFSET_W{1'b0}}};
  endfunction

  function automatic int unsigned home_of(cha_line_t line);
    return int'(rc_line_home(line));
  endfunction

  // Line of a home in one set of that home's quarter of the cache, with a cache tag
  function automatic cha_line_t quarter_line(int unsigned home, int unsigned quarter_set,
                                             longint unsigned ctag);
    cha_line_t line;
    line = cha_line_t'(ctag) << RC_SET_W;
    line[RC_SET_W-1:0] = RC_SET_W'(quarter_set * RC_HOMES + home);
    return line;
  endfunction

  // Shadow memory: the coherent value of every line either agent has touched
  line_value_t shadow[cha_line_t];

  // First value of a line: the home's memory model for home 0, the behavioural home's for the rest
  function automatic line_value_t shadow_get(cha_line_t line);
    line_value_t value;
    if (shadow.exists(line)) return shadow[line];
    if (home_of(line) == 0) begin
      value.data   = cha_tb_pkg::mem_read_data(line);
      value.poison = cha_tb_pkg::mem_read_poison(line);
    end else begin
      value.data   = cha_rc_tb_pkg::initial_data(line);
      value.poison = '0;
    end
    shadow[line] = value;
    return value;
  endfunction

  function automatic line_value_t apply_store(line_value_t value, bit beat,
                                              logic [BE_W-1:0] byte_en, logic [DATA_W-1:0] data);
    for (int b = 0; b < BE_W; b++) if (byte_en[b]) value.data[DATA_W*beat+8*b+:8] = data[8*b+:8];
    for (int w = 0; w < BEAT_WORDS; w++)
    if (&byte_en[8*w+:8]) value.poison[BEAT_WORDS*beat+w] = 1'b0;
    return value;
  endfunction

  function automatic void shadow_store(cha_line_t line, bit beat, logic [BE_W-1:0] byte_en,
                                       logic [DATA_W-1:0] data);
    shadow[line] = apply_store(shadow_get(line), beat, byte_en, data);
  endfunction

  // Committed value: the shadow less the accelerator stores that have no response yet. Another
  // agent sees every committed store, and any prefix of the stores still open.
  line_value_t committed[cha_line_t];
  acc_op_t open_stores[cha_line_t][$];

  function automatic line_value_t committed_get(cha_line_t line);
    if (!committed.exists(line)) committed[line] = shadow_get(line);
    return committed[line];
  endfunction

  // A new value from another agent, set while no accelerator request is open on the line
  function automatic void set_value(cha_line_t line, line_value_t value);
    shadow[line] = value;
    committed[line] = value;
  endfunction

  // Equal in every poison bit, and in the data of every word that is not poisoned
  function automatic bit words_match(logic [DATA_W-1:0] data, logic [POISON_W-1:0] poison,
                                     logic [DATA_W-1:0] want_data,
                                     logic [POISON_W-1:0] want_poison);
    if (poison !== want_poison) return 0;
    for (int w = 0; w < BEAT_WORDS; w++)
    if (!poison[w] && data[64*w+:64] !== want_data[64*w+:64]) return 0;
    return 1;
  endfunction

  function automatic bit line_matches(line_value_t seen, line_value_t want);
    for (int b = 0; b < BEATS; b++)
    if (!words_match(
            seen.data[DATA_W*b+:DATA_W],
            seen.poison[BEAT_WORDS*b+:BEAT_WORDS],
            want.data[DATA_W*b+:DATA_W],
            want.poison[BEAT_WORDS*b+:BEAT_WORDS]
        ))
      return 0;
    return 1;
  endfunction

  function automatic string first_difference(line_value_t seen, line_value_t want);
    for (int w = 0; w < LINE_WORDS; w++)
    if (seen.poison[w] !== want.poison[w]
          || (!seen.poison[w] && seen.data[64*w+:64] !== want.data[64*w+:64]))
      return $sformatf(
          "word %0d seen %016h poison %0b, expected %016h poison %0b",
          w,
          seen.data[64*w+:64],
          seen.poison[w],
          want.data[64*w+:64],
          want.poison[w]
      );
    return "no difference";
  endfunction

  // Accelerator requests: queued by the tests, presented by the driver, answered by the cache
  acc_op_t acc_queue[$];
  acc_op_t acc_outstanding[int unsigned];
  int unsigned acc_line_busy[cha_line_t];
  bit acc_tag_busy[RC_TAGS];
  longint unsigned acc_accepted;
  longint unsigned acc_responded;
  longint unsigned acc_loads_checked;
  longint unsigned acc_poisoned_loads;

  // Lines of homes 1 to 3 are also kept by the cache testbench's reference model, which the
  // behavioural homes check recall and writeback data against
  cha_rc_tb_pkg::cha_rc_scoreboard rc_scoreboard;

  function automatic bit acc_busy(cha_line_t line);
    return acc_line_busy.exists(line) && acc_line_busy[line] != 0;
  endfunction

  function automatic int unsigned acc_in_flight();
    return acc_queue.size() + acc_outstanding.size();
  endfunction

  function automatic void acc_send(cha_rc_acc_op_e opcode, cha_line_t line, bit beat,
                                   logic [BE_W-1:0] byte_en, logic [DATA_W-1:0] data);
    acc_op_t op;
    op.tag = RC_TAGS;
    op.opcode = opcode;
    op.line = line;
    op.beat = beat;
    op.byte_en = (opcode == ACC_STORE) ? byte_en : '0;
    op.data = (opcode == ACC_STORE) ? data : '0;
    acc_queue.push_back(op);
    if (acc_line_busy.exists(line)) acc_line_busy[line]++;
    else acc_line_busy[line] = 1;
  endfunction

  function automatic int acc_free_tag();
    int unsigned start;
    start = urange(0, RC_TAGS - 1);
    for (int unsigned i = 0; i < RC_TAGS; i++)
    if (!acc_tag_busy[(start+i)%RC_TAGS]) return int'((start + i) % RC_TAGS);
    return -1;
  endfunction

  function automatic cha_rc_tb_pkg::acc_txn_t rc_txn(acc_op_t op);
    cha_rc_tb_pkg::acc_txn_t txn;
    txn.tag = op.tag;
    txn.opcode = op.opcode;
    txn.line = op.line;
    txn.beat = op.beat;
    txn.byte_en = op.byte_en;
    txn.data = op.data;
    txn.accepted = 0;
    txn.lenient = 0;
    return txn;
  endfunction

  // Requests to one line complete in the order they were taken, so a load returns the shadow as
  // it stands when the cache takes it, and a store enters the shadow then
  function automatic void acc_accept(acc_op_t op);
    line_value_t value;
    value = shadow_get(op.line);
    if (op.opcode == ACC_LOAD) begin
      op.expect_data   = value.data[DATA_W*op.beat+:DATA_W];
      op.expect_poison = value.poison[BEAT_WORDS*op.beat+:BEAT_WORDS];
    end else begin
      void'(committed_get(op.line));
      shadow_store(op.line, op.beat, op.byte_en, op.data);
      open_stores[op.line].push_back(op);
      foreach (host_read_open[id])
      if (host_read_open[id] && host_read_line[id] == op.line) host_read_stores[id].push_back(op);
    end
    acc_outstanding[op.tag] = op;
    acc_accepted++;
    if (home_of(op.line) != 0) rc_scoreboard.accept(rc_txn(op));
  endfunction

  function automatic void acc_respond(cha_rc_acc_rsp_t rsp);
    acc_op_t op;
    acc_responded++;
    if (!acc_outstanding.exists(int'(rsp.tag))) begin
      fail($sformatf("accelerator response for tag %0d, which has no request", rsp.tag));
      return;
    end
    op = acc_outstanding[int'(rsp.tag)];
    acc_outstanding.delete(int'(rsp.tag));
    if (op.opcode == ACC_STORE) begin
      committed[op.line] = apply_store(committed_get(op.line), op.beat, op.byte_en, op.data);
      if (open_stores[op.line].size() != 0) void'(open_stores[op.line].pop_front());
    end
    acc_tag_busy[op.tag] = 0;
    acc_line_busy[op.line]--;
    if (home_of(op.line) != 0) rc_scoreboard.respond(rsp);
    if (rsp.opcode != op.opcode)
      fail($sformatf(
           "tag %0d line 0x%0h: response opcode %s for a %s",
           op.tag,
           op.line,
           rsp.opcode.name(),
           op.opcode.name()
           ));
    if (rsp.error) begin
      fail($sformatf("tag %0d %s line 0x%0h: error response", op.tag, op.opcode.name(), op.line));
      return;
    end
    if (op.opcode == ACC_STORE) begin
      if (rsp.data != '0 || rsp.poison != '0)
        fail($sformatf("tag %0d store line 0x%0h: response carries data or poison", op.tag, op.line
             ));
      return;
    end
    acc_loads_checked++;
    if (rsp.poison != '0) acc_poisoned_loads++;
    if (!words_match(rsp.data, rsp.poison, op.expect_data, op.expect_poison))
      fail($sformatf(
           "load tag %0d line 0x%0h beat %0d: seen %064h poison %04b, expected %064h poison %04b",
           op.tag,
           op.line,
           op.beat,
           rsp.data,
           rsp.poison,
           op.expect_data,
           op.expect_poison
           ));
  endfunction

  // Host reads: the grant must be the committed value when the home took the read, with a
  // prefix of the accelerator stores open then or taken while the read was open
  cha_line_t host_read_line[NUM_TXN_IDS];
  bit host_read_open[NUM_TXN_IDS];
  line_value_t host_read_base[NUM_TXN_IDS];
  acc_op_t host_read_stores[NUM_TXN_IDS][$];
  line_value_t host_read_value[NUM_TXN_IDS];
  logic [BEATS-1:0] host_read_beats[NUM_TXN_IDS];
  longint unsigned host_reads_checked;
  longint unsigned host_reads_with_stores;

  function automatic void host_read_taken(int unsigned id, cha_line_t line);
    host_read_line[id]   = line;
    host_read_open[id]   = 1;
    host_read_base[id]   = committed_get(line);
    host_read_stores[id] = open_stores.exists(line) ? open_stores[line] : {};
    host_read_beats[id]  = '0;
  endfunction

  function automatic void host_read_check(int unsigned id);
    line_value_t value;
    bit matched;
    host_read_open[id] = 0;
    host_reads_checked++;
    if (host_read_stores[id].size() != 0) host_reads_with_stores++;
    value   = host_read_base[id];
    matched = line_matches(host_read_value[id], value);
    foreach (host_read_stores[id][i]) begin
      if (matched) break;
      value = apply_store(
          value,
          host_read_stores[id][i].beat,
          host_read_stores[id][i].byte_en,
          host_read_stores[id][i].data
      );
      matched = line_matches(host_read_value[id], value);
    end
    if (!matched)
      fail($sformatf(
           "host read line 0x%0h: %s, %0d accelerator stores open",
           host_read_line[id],
           first_difference(
               host_read_value[id], host_read_base[id]
           ),
           host_read_stores[id].size()
           ));
  endfunction

endpackage
