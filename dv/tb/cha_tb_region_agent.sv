// Region wrapper cache model

class cha_tb_region_agent;

  typedef struct {
    region_line_state_e state;
    line_data_t data;
    line_poison_t poison;
    line_mask_t dirty;
    int unsigned pending;
    bit wb_pending;
  } line_t;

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

  int unsigned index;

  // Knobs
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
  int unsigned partial_wb_pct = 50;
  bit wp_fixed;
  line_mask_t wp_mask;
  bit hang;
  bit vanish;
  // Requests it may send without holding a credit, which the home then drops
  int unsigned credit_fault;

  // Set while the region is failed: what it still sends is dropped by the home, so its
  // requests end as soon as they leave
  bit failed;

  // Random traffic
  bit random_on;
  int unsigned issue_pct = 30;
  int unsigned store_pct = 20;
  int unsigned write_partial_pct = 15;
  int unsigned max_outstanding = 16;
  cha_line_t pool[$];

  // State
  int unsigned credits;
  longint unsigned credit_pulses;
  line_t lines[cha_line_t];
  txn_t txns[NUM_TXN_IDS];
  int unsigned free_ids[$];
  cha_req_t req_q[$];
  cha_req_t forced_q[$];
  rsp_item_t rsp_q[$];
  dat_item_t dat_q[$];
  int unsigned outstanding;
  int unsigned snoops_seen[cha_line_t];
  logic [TXN_ID_W-1:0] last_snoop_trk[cha_line_t];
  logic [TXN_ID_W-1:0] last_grant_trk[cha_line_t];
  line_data_t last_grant_data[cha_line_t];
  line_poison_t last_grant_poison[cha_line_t];
  bit last_grant_error[cha_line_t];
  longint unsigned issued;
  longint unsigned completed;
  longint unsigned error_answers;
  longint unsigned credit_drops;

  // Lines held per filter set, for the monitor's capacity check. A line whose writeback
  // is in flight is not counted, because the home untracks it at the writeback's decision.
  int unsigned held_per_set[SF_SETS];
  cha_set_t census_touched[$];
  bit census_reset;

  function new(int unsigned index);
    this.index = index;
    for (int k = 0; k < NUM_KINDS; k++) begin
      delay_min[k] = 0;
      delay_max[k] = 0;
      hold[k] = 0;
    end
    reset();
  endfunction

  function void reset();
    failed = 0;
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
    forced_q.delete();
    rsp_q.delete();
    dat_q.delete();
    outstanding = 0;
    credits = 0;
    credit_fault = 0;
    snoops_seen.delete();
    last_snoop_trk.delete();
    last_grant_trk.delete();
  endfunction

  // Hand out transaction IDs from 0 again, as a newly loaded accelerator would
  function void restart_ids();
    if (outstanding != 0) return;
    free_ids.delete();
    for (int i = 0; i < NUM_TXN_IDS; i++) free_ids.push_back(i);
  endfunction

  function line_t get_line(cha_line_t line);
    line_t entry;
    if (lines.exists(line)) return lines[line];
    entry.state = OWN_I;
    entry.data = '0;
    entry.poison = '0;
    entry.dirty = '0;
    entry.pending = 0;
    entry.wb_pending = 0;
    return entry;
  endfunction

  function bit counts_as_held(line_t entry);
    return entry.state != OWN_I && !entry.wb_pending;
  endfunction

  // Store a line's state and keep the census of held lines per set
  function void put_line(cha_line_t line, line_t entry);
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

  function region_line_state_e state_of(cha_line_t line);
    return get_line(line).state;
  endfunction

  function bit busy(cha_line_t line);
    return get_line(line).pending != 0;
  endfunction

  function bit legal(cha_opcode_e opcode, cha_line_t line, output string why);
    line_t entry;
    entry = get_line(line);
    why   = "";
    if (free_ids.size() == 0) why = "no free txn_id";
    else if (entry.pending != 0) why = "request outstanding on the line";
    else begin
      case (opcode)
        OP_READ_OWN: if (entry.state != OWN_I) why = "line not Invalid";
        OP_WRITE_PARTIAL: ;
        OP_WRITEBACK: if (entry.state != OWN_DIRTY) why = "line not dirty";
        OP_EVICT: if (entry.state != OWN_CLEAN) why = "line not clean";
        default: why = "not a region opcode";
      endcase
    end
    return why == "";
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

  function bit issue(cha_opcode_e opcode, cha_line_t line, output string why);
    cha_req_t req;
    line_t entry;
    int unsigned id;
    if (!legal(opcode, line, why)) return 0;
    entry = get_line(line);
    id = alloc_id(opcode, line, 0);
    entry.pending++;
    if (opcode == OP_WRITEBACK) entry.wb_pending = 1;
    if (opcode == OP_EVICT) entry.state = OWN_I;
    put_line(line, entry);
    req.opcode = opcode;
    req.txn_id = TXN_ID_W'(id);
    req.addr   = addr_of(line);
    req.epoch  = '0;
    req_q.push_back(req);
    return 1;
  endfunction

  function void issue_raw(cha_opcode_e opcode, logic [ADDR_W-1:0] addr);
    cha_req_t req;
    int unsigned id;
    id = alloc_id(opcode, line_of(addr), 1);
    req.opcode = opcode;
    req.txn_id = TXN_ID_W'(id);
    req.addr = addr;
    req.epoch = '0;
    req_q.push_back(req);
  endfunction

  // Write random bytes into an owned line
  function bit store(cha_line_t line);
    line_t entry;
    line_mask_t mask;
    entry = get_line(line);
    if (entry.state == OWN_I || entry.pending != 0) return 0;
    mask = {urand(), urand()};
    if (mask == '0) mask[0] = 1'b1;
    entry.data = merge_bytes(entry.data, random_line(), mask);
    for (int w = 0; w < LINE_WORDS; w++) if (&mask[8*w+:8]) entry.poison[w] = 1'b0;
    entry.dirty |= mask;
    entry.state = OWN_DIRTY;
    put_line(line, entry);
    return 1;
  endfunction

  // A failed region's model forgets its lines and requests but keeps its credits and the
  // answers it holds, which it may still send and the home drops
  function void fail_region();
    int unsigned kept;
    rsp_item_t   rsp_kept[$];
    dat_item_t   dat_kept[$];
    kept = credits;
    rsp_kept = rsp_q;
    dat_kept = dat_q;
    reset();
    credits = kept;
    rsp_q   = rsp_kept;
    dat_q   = dat_kept;
    failed  = 1;
  endfunction

  function void complete(int unsigned id);
    line_t entry;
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

  // The home dropped a request for want of a credit, so nothing will answer it
  function void credit_dropped(int unsigned id);
    line_t entry;
    if (!txns[id].valid) return;
    if (!txns[id].raw) begin
      entry = get_line(txns[id].line);
      if (entry.pending > 0) entry.pending--;
      if (txns[id].opcode == OP_WRITEBACK) entry.wb_pending = 0;
      if (txns[id].opcode == OP_EVICT) entry.state = OWN_CLEAN;
      put_line(txns[id].line, entry);
    end
    txns[id].valid = 0;
    free_ids.push_back(id);
    outstanding--;
    credit_drops++;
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

  // Recall: full line if dirty, then invalidate
  function void on_snoop(cha_snp_t snp);
    cha_line_t line;
    line_t entry;
    line  = line_of(snp.addr);
    entry = get_line(line);
    if (snoops_seen.exists(line)) snoops_seen[line]++;
    else snoops_seen[line] = 1;
    last_snoop_trk[line] = snp.trk_id;
    if (hang || vanish) return;
    if (entry.state == OWN_DIRTY) begin
      push_rsp(RSP_SNP_ACK_DATA, snp.trk_id, KIND_SNOOP);
      push_line(snp.trk_id, entry.data, entry.poison, '1, KIND_SNOOP);
    end else begin
      push_rsp(RSP_SNP_ACK, snp.trk_id, KIND_SNOOP);
    end
    entry.state = OWN_I;
    entry.dirty = '0;
    put_line(line, entry);
  endfunction

  function void on_rsp(cha_rsp_t rsp);
    int unsigned id;
    line_t entry;
    line_mask_t mask;
    id = rsp.txn_id;
    if (!txns[id].valid) return;
    if (rsp.error) error_answers++;
    if (txns[id].raw) begin
      complete(id);
      return;
    end
    entry = get_line(txns[id].line);
    case (txns[id].opcode)
      OP_WRITEBACK: begin
        if (rsp.opcode == RSP_COMP_DATAREQ) begin
          mask = chance(partial_wb_pct) ? entry.dirty : '1;
          if (!(hang || vanish)) push_line(rsp.trk_id, entry.data, entry.poison, mask, KIND_DATA);
          entry.state = OWN_I;
          entry.dirty = '0;
        end else if (entry.state == OWN_DIRTY) begin
          entry.state = OWN_I;
          entry.dirty = '0;
        end
        entry.wb_pending = 0;
        put_line(txns[id].line, entry);
      end
      OP_WRITE_PARTIAL: begin
        if (rsp.opcode == RSP_COMP_DATAREQ) begin
          mask = chance(20) ? '1 : line_mask_t'({urand(), urand()});
          if (wp_fixed) mask = wp_mask;
          if (!(hang || vanish)) push_line(rsp.trk_id, random_line(), '0, mask, KIND_DATA);
        end
      end
      default: ;
    endcase
    complete(id);
  endfunction

  function void on_dat(cha_dat_t dat);
    int unsigned id;
    line_t entry;
    id = dat.txn_id;
    if (!txns[id].valid) return;
    txns[id].data[DATA_W*dat.beat+:DATA_W] = dat.data;
    txns[id].poison[BEAT_WORDS*dat.beat+:BEAT_WORDS] = dat.poison;
    txns[id].error |= dat.error;
    txns[id].grant = dat.grant;
    txns[id].beats[dat.beat] = 1'b1;
    if (txns[id].beats != 2'b11) return;
    last_grant_data[txns[id].line]   = txns[id].data;
    last_grant_poison[txns[id].line] = txns[id].poison;
    last_grant_error[txns[id].line]  = txns[id].error;
    last_grant_trk[txns[id].line]    = dat.trk_id;
    if (txns[id].error) begin
      error_answers++;
      complete(id);
      return;
    end
    if (!txns[id].raw) begin
      entry = get_line(txns[id].line);
      entry.state = OWN_CLEAN;
      entry.data = txns[id].data;
      entry.poison = txns[id].poison;
      entry.dirty = '0;
      put_line(txns[id].line, entry);
    end
    if (!(hang || vanish)) push_rsp(RSP_ACK, dat.trk_id, KIND_ACK);
    complete(id);
  endfunction

  // One response and one data beat carrying a given epoch, which the home must drop
  function void push_stale_rsp(cha_epoch_t epoch, logic [TXN_ID_W-1:0] trk = '0);
    rsp_item_t item;
    item.msg = '0;
    item.msg.opcode = RSP_ACK;
    item.msg.trk_id = trk;
    item.msg.epoch = epoch;
    item.kind = KIND_ACK;
    item.due = cycle;
    item.held = 0;
    item.raw_epoch = 1;
    rsp_q.push_back(item);
  endfunction

  function void push_stale_dat(cha_epoch_t epoch, logic [TXN_ID_W-1:0] trk = '0);
    dat_item_t item;
    item.msg = '0;
    item.msg.trk_id = trk;
    item.msg.byte_en = '1;
    item.msg.data = random_line();
    item.msg.epoch = epoch;
    item.kind = KIND_DATA;
    item.due = cycle;
    item.held = 0;
    item.raw_epoch = 1;
    dat_q.push_back(item);
  endfunction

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

  function bit idle();
    if (failed) return outstanding == 0 && req_q.size() == 0 && forced_q.size() == 0;
    return outstanding == 0 && req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0;
  endfunction

  function void random_step();
    cha_line_t line;
    line_t entry;
    string why;
    cha_opcode_e opcode;
    if (!random_on || pool.size() == 0) return;
    if (chance(store_pct)) void'(store(pool[urange(0, pool.size()-1)]));
    if (outstanding >= max_outstanding || req_q.size() > 1) return;
    if (!chance(issue_pct)) return;
    line  = pool[urange(0, pool.size()-1)];
    entry = get_line(line);
    case (entry.state)
      OWN_I:   opcode = chance(write_partial_pct) ? OP_WRITE_PARTIAL : OP_READ_OWN;
      OWN_CLEAN: begin
        if (chance(60)) begin
          void'(store(line));
          return;
        end
        opcode = chance(write_partial_pct) ? OP_WRITE_PARTIAL : OP_EVICT;
      end
      default: opcode = chance(write_partial_pct) ? OP_WRITE_PARTIAL : OP_WRITEBACK;
    endcase
    void'(issue(opcode, line, why));
  endfunction

  function int unsigned flush();
    int unsigned count;
    string why;
    count = 0;
    foreach (lines[line]) begin
      if (lines[line].pending != 0) continue;
      if (lines[line].state == OWN_DIRTY) count += issue(OP_WRITEBACK, line, why);
      else if (lines[line].state == OWN_CLEAN) count += issue(OP_EVICT, line, why);
    end
    return count;
  endfunction

  function int unsigned held_lines();
    int unsigned count;
    count = 0;
    foreach (lines[line]) if (lines[line].state != OWN_I) count++;
    return count;
  endfunction

endclass
