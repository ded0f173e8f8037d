// Requester model bookkeeping

virtual class cha_tb_requester #(
    type LINE_T
);

  typedef struct {
    bit valid;
    bit raw;
    cha_opcode_e opcode;
    cha_line_t line;
    logic [1:0] beats;
    line_data_t data;
    line_poison_t poison;
    bit error;
    cha_grant_e grant;
  } txn_t;

  // Backpressure and answer timing
  int unsigned snp_ready_pct = 100;
  int unsigned rsp_ready_pct = 100;
  int unsigned dat_ready_pct = 100;
  // Most consecutive cycles a ready may stay low, 0 for no limit
  int unsigned ready_low_max = 0;
  // Chance per cycle that a ready drops for a burst of 1 to burst_len cycles
  int unsigned burst_pct = 0;
  int unsigned burst_len = 0;
  int unsigned delay_min[NUM_KINDS];
  int unsigned delay_max[NUM_KINDS];
  bit hold[NUM_KINDS];

  // Lines, requests and answers
  LINE_T lines[cha_line_t];
  txn_t txns[NUM_TXN_IDS];
  int unsigned free_ids[$];
  cha_req_t req_q[$];
  rsp_item_t rsp_q[$];
  dat_item_t dat_q[$];
  int unsigned outstanding;
  int unsigned snoops_seen[cha_line_t];
  logic [TXN_ID_W-1:0] last_grant_trk[cha_line_t];
  line_data_t last_grant_data[cha_line_t];
  line_poison_t last_grant_poison[cha_line_t];
  bit last_grant_error[cha_line_t];
  longint unsigned issued;
  longint unsigned completed;
  longint unsigned error_answers;

  // Lines held per filter set, for the monitor's capacity check. A line whose writeback
  // is in flight is not counted, because the home untracks it at the writeback's decision.
  int unsigned held_per_set[SF_SETS];
  cha_set_t census_touched[$];
  bit census_reset;

  // State of a line the model has never seen, and whether a line counts in the census
  pure virtual function LINE_T invalid_line();
  pure virtual function bit counts_as_held(LINE_T entry);

  function new();
    for (int k = 0; k < NUM_KINDS; k++) begin
      delay_min[k] = 0;
      delay_max[k] = 0;
      hold[k] = 0;
    end
  endfunction

  // Forget every line, request and answer
  function void clear_requests();
    lines.delete();
    foreach (held_per_set[set]) held_per_set[set] = 0;
    census_touched.delete();
    census_reset = 1;
    free_ids.delete();
    for (int i = 0; i < NUM_TXN_IDS; i++) begin
      txns[i].valid = 0;
      free_ids.push_back(i);
    end
    req_q.delete();
    rsp_q.delete();
    dat_q.delete();
    outstanding = 0;
    snoops_seen.delete();
  endfunction

  function LINE_T get_line(cha_line_t line);
    if (lines.exists(line)) return lines[line];
    return invalid_line();
  endfunction

  // Store a line's state and keep the census of held lines per set
  function void put_line(cha_line_t line, LINE_T entry);
    bit was_held;
    bit is_held;
    cha_set_t set;
    was_held = lines.exists(line) && counts_as_held(lines[line]);
    is_held = counts_as_held(entry);
    lines[line] = entry;
    if (was_held == is_held) return;
    set = line[INSTANCE_W+:SET_W];
    if (is_held) held_per_set[set]++;
    else held_per_set[set]--;
    census_touched.push_back(set);
  endfunction

  function bit busy(cha_line_t line);
    return get_line(line).pending != 0;
  endfunction

  function int unsigned alloc_id(cha_opcode_e opcode, cha_line_t line, bit raw);
    int unsigned id;
    id = free_ids.pop_front();
    txns[id].valid = 1;
    txns[id].raw = raw;
    txns[id].opcode = opcode;
    txns[id].line = line;
    txns[id].beats = 0;
    txns[id].data = '0;
    txns[id].poison = '0;
    txns[id].error = 0;
    txns[id].grant = GRANT_NONE;
    outstanding++;
    issued++;
    return id;
  endfunction

  function void queue_request(cha_opcode_e opcode, int unsigned id, logic [ADDR_W-1:0] addr);
    cha_req_t req;
    req.opcode = opcode;
    req.txn_id = TXN_ID_W'(id);
    req.addr   = addr;
    req.epoch  = '0;
    req_q.push_back(req);
  endfunction

  // Queue any opcode and address, for error tests; the cache state is not touched
  function void issue_raw(cha_opcode_e opcode, logic [ADDR_W-1:0] addr);
    queue_request(opcode, alloc_id(opcode, line_of(addr), 1), addr);
  endfunction

  function void complete(int unsigned id);
    LINE_T entry;
    if (!txns[id].raw) begin
      entry = get_line(txns[id].line);
      if (entry.pending > 0) entry.pending--;
      put_line(txns[id].line, entry);
    end
    txns[id].valid = 0;
    free_ids.push_back(id);
    outstanding--;
    completed++;
  endfunction

  function void count_snoop(cha_line_t line);
    if (snoops_seen.exists(line)) snoops_seen[line]++;
    else snoops_seen[line] = 1;
  endfunction

  // Take a completion; returns 1 if it belongs to a request of the cache state
  function bit take_rsp(cha_rsp_t rsp);
    int unsigned id;
    id = rsp.txn_id;
    if (!txns[id].valid) return 0;
    if (rsp.error) error_answers++;
    if (txns[id].raw) begin
      complete(id);
      return 0;
    end
    return 1;
  endfunction

  // Collect a data beat; returns 1 once both beats of a grant without error are in
  function bit take_dat(cha_dat_t dat);
    int unsigned id;
    id = dat.txn_id;
    if (!txns[id].valid) return 0;
    txns[id].data[DATA_W*dat.beat+:DATA_W] = dat.data;
    txns[id].poison[BEAT_WORDS*dat.beat+:BEAT_WORDS] = dat.poison;
    txns[id].error |= dat.error;
    txns[id].grant = dat.grant;
    txns[id].beats[dat.beat] = 1'b1;
    if (txns[id].beats != 2'b11) return 0;
    last_grant_data[txns[id].line]   = txns[id].data;
    last_grant_poison[txns[id].line] = txns[id].poison;
    last_grant_error[txns[id].line]  = txns[id].error;
    last_grant_trk[txns[id].line]    = dat.trk_id;
    if (txns[id].error) begin
      error_answers++;
      complete(id);
      return 0;
    end
    return 1;
  endfunction

  function longint unsigned due_of(answer_kind_e kind);
    return cycle + urange(delay_min[kind], delay_max[kind]);
  endfunction

  function void push_rsp(cha_rsp_op_e opcode, logic [TXN_ID_W-1:0] trk, answer_kind_e kind);
    rsp_item_t item;
    item.msg = '0;
    item.msg.opcode = opcode;
    item.msg.trk_id = trk;
    item.kind = kind;
    item.due = due_of(kind);
    item.held = hold[kind];
    item.raw_epoch = 0;
    rsp_q.push_back(item);
  endfunction

  function void push_line(logic [TXN_ID_W-1:0] trk, line_data_t data, line_poison_t poison,
                          line_mask_t mask, answer_kind_e kind);
    dat_item_t item;
    longint unsigned due;
    due = due_of(kind);
    for (int b = 0; b < BEATS; b++) begin
      item.msg = '0;
      item.msg.trk_id = trk;
      item.msg.beat = BEAT_W'(b);
      item.msg.byte_en = mask[BEAT_BYTES*b+:BEAT_BYTES];
      item.msg.poison = poison[BEAT_WORDS*b+:BEAT_WORDS];
      item.msg.data = data[DATA_W*b+:DATA_W];
      item.kind = kind;
      item.due = due;
      item.held = hold[kind];
      item.raw_epoch = 0;
      dat_q.push_back(item);
    end
  endfunction

  // Pick the oldest answer that is due and not held
  function int pick_rsp();
    foreach (rsp_q[i]) if (!rsp_q[i].held && rsp_q[i].due <= cycle) return i;
    return -1;
  endfunction

  function int pick_dat();
    foreach (dat_q[i]) if (!dat_q[i].held && dat_q[i].due <= cycle) return i;
    return -1;
  endfunction

  function void set_hold(answer_kind_e kind, bit value);
    hold[kind] = value;
    if (!value) begin
      foreach (rsp_q[i]) if (rsp_q[i].kind == kind) rsp_q[i].held = 0;
      foreach (dat_q[i]) if (dat_q[i].kind == kind) dat_q[i].held = 0;
    end
  endfunction

  virtual function bit idle();
    return outstanding == 0 && req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0;
  endfunction

  function logic next_ready(int unsigned percent, inout int unsigned low_run,
                            inout int unsigned burst);
    return random_ready(percent, ready_low_max, burst_pct, burst_len, low_run, burst);
  endfunction

endclass
