// Host last-level cache model

typedef struct {
  host_state_e state;
  line_data_t data;
  line_poison_t poison;
  int unsigned pending;
  bit pending_reads_only;
  bit wb_pending;
} host_line_t;

class cha_tb_host_agent extends cha_tb_requester #(host_line_t);

  // Knobs
  bit allow_read_repeat;
  // Keep the queued requests through the next reset and present the first one while reset is
  // still low, so that it is valid in the first cycle after reset
  bit keep_through_reset;

  // Random traffic
  bit random_on;
  int unsigned issue_pct = 30;
  int unsigned store_pct = 20;
  int unsigned max_outstanding = 32;
  cha_line_t pool[$];

  function new();
    super.new();
    reset();
  endfunction

  // Forget everything, as the cache does at reset
  function void reset();
    clear_requests();
  endfunction

  function host_line_t invalid_line();
    host_line_t entry;
    entry.state = HOST_I;
    entry.data = '0;
    entry.poison = '0;
    entry.pending = 0;
    entry.pending_reads_only = 0;
    entry.wb_pending = 0;
    return entry;
  endfunction

  function bit counts_as_held(host_line_t entry);
    return entry.state != HOST_I && !entry.wb_pending;
  endfunction

  function host_state_e state_of(cha_line_t line);
    return get_line(line).state;
  endfunction

  // Check a request against the line state
  function bit legal(cha_opcode_e opcode, cha_line_t line, output string why);
    host_line_t entry;
    entry = get_line(line);
    why   = "";
    if (free_ids.size() == 0) begin
      why = "no free txn_id";
      return 0;
    end
    if (entry.pending != 0) begin
      if (!(opcode == OP_READ_SHARED && allow_read_repeat && entry.pending_reads_only)) begin
        why = "request outstanding on the line";
        return 0;
      end
      return 1;
    end
    case (opcode)
      OP_READ_SHARED, OP_READ_UNIQUE:
      if (entry.state != HOST_I && entry.state != HOST_S) why = "line not Invalid or Shared";
      OP_CLEAN_UNIQUE: if (entry.state != HOST_S) why = "line not Shared";
      OP_WRITEBACK: if (entry.state != HOST_M) why = "line not Modified";
      OP_EVICT: if (entry.state != HOST_S && entry.state != HOST_E) why = "line not clean";
      default: why = "not a host opcode";
    endcase
    return why == "";
  endfunction

  // Queue a request; returns 0 with a reason if the state forbids it
  function bit issue(cha_opcode_e opcode, cha_line_t line, output string why);
    host_line_t  entry;
    int unsigned id;
    if (!legal(opcode, line, why)) return 0;
    entry = get_line(line);
    id = alloc_id(opcode, line, 0);
    if (entry.pending == 0) entry.pending_reads_only = (opcode == OP_READ_SHARED);
    entry.pending++;
    if (opcode == OP_WRITEBACK) entry.wb_pending = 1;
    if (opcode == OP_EVICT) entry.state = HOST_I;
    put_line(line, entry);
    queue_request(opcode, id, addr_of(line));
    return 1;
  endfunction

  // Write random bytes into a Unique line
  function bit store(cha_line_t line);
    line_mask_t mask;
    mask = {urand(), urand()};
    if (mask == '0) mask[0] = 1'b1;
    return store_mask(line, mask);
  endfunction

  function bit store_mask(cha_line_t line, line_mask_t mask);
    host_line_t entry;
    entry = get_line(line);
    if (entry.state != HOST_E && entry.state != HOST_M) return 0;
    if (entry.pending != 0) return 0;
    entry.data = merge_bytes(entry.data, random_line(), mask);
    for (int w = 0; w < LINE_WORDS; w++) if (&mask[8*w+:8]) entry.poison[w] = 1'b0;
    entry.state = HOST_M;
    put_line(line, entry);
    return 1;
  endfunction

  // Snoop-invalidate: answer from the state at arrival, and drop the line
  function void on_snoop(cha_snp_t snp);
    cha_line_t  line;
    host_line_t entry;
    line  = line_of(snp.addr);
    entry = get_line(line);
    count_snoop(line);
    if (entry.state == HOST_M) begin
      push_rsp(RSP_SNP_ACK_DATA, snp.trk_id, KIND_SNOOP);
      push_line(snp.trk_id, entry.data, entry.poison, '1, KIND_SNOOP);
    end else begin
      push_rsp(RSP_SNP_ACK, snp.trk_id, KIND_SNOOP);
    end
    entry.state = HOST_I;
    put_line(line, entry);
  endfunction

  // Completions and data requests
  function void on_rsp(cha_rsp_t rsp);
    int unsigned id;
    host_line_t  entry;
    if (!take_rsp(rsp)) return;
    id = rsp.txn_id;
    entry = get_line(txns[id].line);
    case (txns[id].opcode)
      OP_CLEAN_UNIQUE: begin
        if (rsp.opcode == RSP_COMP && !rsp.error && rsp.grant == GRANT_UNIQUE) begin
          entry.state = HOST_E;
          put_line(txns[id].line, entry);
          push_rsp(RSP_ACK, rsp.trk_id, KIND_ACK);
        end
        complete(id);
      end
      OP_WRITEBACK: begin
        if (rsp.opcode == RSP_COMP_DATAREQ) begin
          push_line(rsp.trk_id, entry.data, entry.poison, '1, KIND_DATA);
          entry.state = HOST_I;
        end else if (entry.state == HOST_M) begin
          // Stale answer while still Modified: the data is lost, the reference model says so
          entry.state = HOST_I;
        end
        entry.wb_pending = 0;
        put_line(txns[id].line, entry);
        complete(id);
      end
      default: complete(id);
    endcase
  endfunction

  // Read data and data for a clean-unique that was snooped out
  function void on_dat(cha_dat_t dat);
    int unsigned id;
    host_line_t  entry;
    if (!take_dat(dat)) return;
    id = dat.txn_id;
    if (!txns[id].raw) begin
      entry = get_line(txns[id].line);
      entry.state = (dat.grant == GRANT_SHARED) ? HOST_S : HOST_E;
      entry.data = txns[id].data;
      entry.poison = txns[id].poison;
      put_line(txns[id].line, entry);
    end
    push_rsp(RSP_ACK, dat.trk_id, KIND_ACK);
    complete(id);
  endfunction

  // Random traffic, one decision a cycle
  function void random_step();
    cha_line_t line;
    host_line_t entry;
    string why;
    cha_opcode_e opcode;
    if (!random_on || pool.size() == 0) return;
    if (chance(store_pct)) void'(store(pool[urange(0, pool.size()-1)]));
    if (outstanding >= max_outstanding || req_q.size() > 1) return;
    if (!chance(issue_pct)) return;
    line  = pool[urange(0, pool.size()-1)];
    entry = get_line(line);
    case (entry.state)
      HOST_I:  opcode = chance(50) ? OP_READ_SHARED : OP_READ_UNIQUE;
      HOST_S: begin
        if (chance(20)) opcode = OP_READ_UNIQUE;
        else opcode = chance(50) ? OP_CLEAN_UNIQUE : OP_EVICT;
      end
      HOST_E:  opcode = OP_EVICT;
      default: opcode = OP_WRITEBACK;
    endcase
    if (entry.state == HOST_E && chance(70)) begin
      void'(store(line));
      return;
    end
    void'(issue(opcode, line, why));
  endfunction

  // Give every held line back; returns the number of requests queued
  function int unsigned flush();
    int unsigned count;
    string why;
    count = 0;
    foreach (lines[line]) begin
      if (lines[line].pending != 0) continue;
      if (lines[line].state == HOST_M) count += issue(OP_WRITEBACK, line, why);
      else if (lines[line].state != HOST_I) count += issue(OP_EVICT, line, why);
    end
    return count;
  endfunction

  function int unsigned held_lines();
    int unsigned count;
    count = 0;
    foreach (lines[line]) if (lines[line].state != HOST_I) count++;
    return count;
  endfunction

endclass
