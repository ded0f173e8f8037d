// Region wrapper cache model

typedef struct {
  region_line_state_e state;
  line_data_t data;
  line_poison_t poison;
  line_mask_t dirty;
  int unsigned pending;
  bit wb_pending;
} region_line_t;

class cha_tb_region_agent extends cha_tb_requester #(region_line_t);

  int unsigned index;

  // Knobs
  int unsigned partial_wb_pct = 50;
  bit wp_fixed;
  line_mask_t wp_mask;
  bit hang;
  bit vanish;
  // Requests it may send without holding a credit, which the home then drops
  int unsigned credit_fault;
  // Pulses that pay for requests the home took without a credit, before any adds to credits
  int unsigned credit_debt;
  // Recall answers that send a second beat 0, with another word 0, between their beats
  int unsigned duplicate_beats;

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
  cha_req_t forced_q[$];
  logic [TXN_ID_W-1:0] last_snoop_trk[cha_line_t];
  longint unsigned credit_drops;

  function new(int unsigned index);
    super.new();
    this.index = index;
    reset();
  endfunction

  function void reset();
    clear_requests();
    failed = 0;
    forced_q.delete();
    credits = 0;
    credit_fault = 0;
    credit_debt = 0;
    duplicate_beats = 0;
    last_snoop_trk.delete();
    last_grant_trk.delete();
  endfunction

  // Hand out transaction IDs from 0 again, as a newly loaded accelerator would
  function void restart_ids();
    if (outstanding != 0) return;
    free_ids.delete();
    for (int i = 0; i < NUM_TXN_IDS; i++) free_ids.push_back(i);
  endfunction

  function region_line_t invalid_line();
    region_line_t entry;
    entry.state = OWN_I;
    entry.data = '0;
    entry.poison = '0;
    entry.dirty = '0;
    entry.pending = 0;
    entry.wb_pending = 0;
    return entry;
  endfunction

  function bit counts_as_held(region_line_t entry);
    return entry.state != OWN_I && !entry.wb_pending;
  endfunction

  function region_line_state_e state_of(cha_line_t line);
    return get_line(line).state;
  endfunction

  function bit legal(cha_opcode_e opcode, cha_line_t line, output string why);
    region_line_t entry;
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

  function bit issue(cha_opcode_e opcode, cha_line_t line, output string why);
    region_line_t entry;
    int unsigned  id;
    if (!legal(opcode, line, why)) return 0;
    entry = get_line(line);
    id = alloc_id(opcode, line, 0);
    entry.pending++;
    if (opcode == OP_WRITEBACK) entry.wb_pending = 1;
    if (opcode == OP_EVICT) entry.state = OWN_I;
    put_line(line, entry);
    queue_request(opcode, id, addr_of(line));
    return 1;
  endfunction

  // Write random bytes into an owned line
  function bit store(cha_line_t line);
    region_line_t entry;
    line_mask_t   mask;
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

  // The home dropped a request for want of a credit, so nothing will answer it
  function void credit_dropped(int unsigned id);
    region_line_t entry;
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

  // Recall: full line if dirty, then invalidate
  function void on_snoop(cha_snp_t snp);
    cha_line_t line;
    region_line_t entry;
    line  = line_of(snp.addr);
    entry = get_line(line);
    count_snoop(line);
    last_snoop_trk[line] = snp.trk_id;
    if (hang || vanish) return;
    if (entry.state == OWN_DIRTY) begin
      push_rsp(RSP_SNP_ACK_DATA, snp.trk_id, KIND_SNOOP);
      push_line(snp.trk_id, entry.data, entry.poison, '1, KIND_SNOOP);
      if (duplicate_beats != 0) begin
        dat_item_t copy;
        copy = dat_q[dat_q.size()-2];
        copy.msg.data[63:0] = ~copy.msg.data[63:0];
        dat_q.insert(dat_q.size() - 1, copy);
        duplicate_beats--;
      end
    end else begin
      push_rsp(RSP_SNP_ACK, snp.trk_id, KIND_SNOOP);
    end
    entry.state = OWN_I;
    entry.dirty = '0;
    put_line(line, entry);
  endfunction

  function void on_rsp(cha_rsp_t rsp);
    int unsigned  id;
    region_line_t entry;
    line_mask_t   mask;
    if (!take_rsp(rsp)) return;
    id = rsp.txn_id;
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
    int unsigned  id;
    region_line_t entry;
    if (!take_dat(dat)) return;
    id = dat.txn_id;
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

  function bit idle();
    if (failed) return outstanding == 0 && req_q.size() == 0 && forced_q.size() == 0;
    return super.idle();
  endfunction

  function void random_step();
    cha_line_t line;
    region_line_t entry;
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
