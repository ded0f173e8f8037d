// Scoreboard: one response per request, same-line order, expected data

class cha_rc_scoreboard;
  cha_rc_ref_model ref_model;
  acc_txn_t outstanding[int unsigned];
  longint unsigned accepted;
  longint unsigned responded;
  longint unsigned error_responses;
  longint unsigned lenient_errors;
  longint unsigned forgotten;
  longint unsigned poisoned_loads;
  // Lines of requests left in the core by a fabric reset, until the next whole reset
  bit orphaned[cha_line_t];
  // Acceptance and response times of the last run, for rate figures
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  longint unsigned last_response_cycle;

  function new(cha_rc_ref_model ref_in);
    ref_model = ref_in;
  endfunction

  function void accept(acc_txn_t txn);
    cha_rc_line record;
    if (outstanding.exists(txn.tag))
      fail($sformatf("tag %0d accepted again before its response", txn.tag));
    record = ref_model.get(txn.line);
    txn.accepted = fab_cycle;
    txn.lenient = 0;
    record.pending.push_back(txn);
    outstanding[txn.tag] = txn;
    if (accepted == 0) first_accept_cycle = fab_cycle;
    last_accept_cycle = fab_cycle;
    accepted++;
  endfunction

  function void respond(cha_rc_acc_rsp_t rsp);
    acc_txn_t txn;
    cha_rc_line record;
    int unsigned position;
    responded++;
    last_response_cycle = fab_cycle;
    if (!outstanding.exists(int'(rsp.tag))) begin
      fail($sformatf("response for tag %0d, which has no request outstanding", rsp.tag));
      return;
    end
    txn = outstanding[int'(rsp.tag)];
    outstanding.delete(int'(rsp.tag));
    record = ref_model.get(txn.line);
    position = record.pending.size();
    foreach (record.pending[i])
      if (record.pending[i].tag == txn.tag && position == record.pending.size()) position = i;
    if (position != 0)
      fail($sformatf("tag %0d (line 0x%0h) answered before %0d older requests of its line, oldest tag %0d",
                     txn.tag, txn.line, position, record.pending[0].tag));
    if (position < record.pending.size()) begin
      txn = record.pending[position];
      record.pending.delete(position);
    end
    if (rsp.opcode != txn.opcode)
      fail($sformatf("tag %0d: response opcode %s for a %s", txn.tag, rsp.opcode.name(),
                     txn.opcode.name()));

    // Error responses: only lines outside the windows, or requests caught by an abort
    if (rsp.error) begin
      error_responses++;
      if (txn.lenient) lenient_errors++;
      else if (!is_error_line(txn.line))
        fail($sformatf("tag %0d line 0x%0h: error response for a line inside the windows",
                       txn.tag, txn.line));
      return;
    end
    if (is_error_line(txn.line)) begin
      fail($sformatf("tag %0d line 0x%0h: no error for a line the home refuses", txn.tag,
                     txn.line));
      return;
    end

    if (txn.opcode == ACC_LOAD) begin
      if (rsp.poison != 0) poisoned_loads++;
      if (!txn.lenient) ref_model.check_load(txn, rsp.data, rsp.poison);
    end else if (txn.lenient) begin
      ref_model.forget_stores(txn.line, '{txn});
    end else begin
      ref_model.apply(txn);
    end
  endfunction

  // The fabric was reset: no response of an old request may reach the new fabric
  function void fabric_reset();
    acc_txn_t stores[$];
    cha_line_t touched[$];
    foreach (outstanding[tag]) begin
      forgotten++;
      orphaned[outstanding[tag].line] = 1;
      if (outstanding[tag].opcode == ACC_STORE) begin
        bit known = 0;
        foreach (touched[i]) if (touched[i] == outstanding[tag].line) known = 1;
        if (!known) touched.push_back(outstanding[tag].line);
      end
    end
    foreach (touched[i]) begin
      cha_rc_line record;
      record = ref_model.get(touched[i]);
      stores.delete();
      foreach (record.pending[j]) if (record.pending[j].opcode == ACC_STORE) stores.push_back(record.pending[j]);
      ref_model.forget_stores(touched[i], stores);
    end
    foreach (outstanding[tag]) begin
      cha_rc_line record;
      record = ref_model.get(outstanding[tag].line);
      record.pending.delete();
    end
    outstanding.delete();
  endfunction

  // Home h was aborted: its lines go back to memory values, and its waiting requests may end
  // with an error response
  function void abort_home(int unsigned home);
    foreach (ref_model.lines[line]) begin
      cha_rc_line record;
      if (home_of(line) != home) continue;
      record = ref_model.lines[line];
      foreach (record.pending[i]) begin
        record.pending[i].lenient = 1;
        outstanding[record.pending[i].tag].lenient = 1;
      end
      ref_model.reload_from_memory(line);
    end
  endfunction

  function int unsigned outstanding_of_home(int unsigned home);
    int unsigned count = 0;
    foreach (outstanding[tag]) if (home_of(outstanding[tag].line) == home) count++;
    return count;
  endfunction

  function void report_outstanding(string when);
    int unsigned shown = 0;
    if (outstanding.size() == 0) return;
    fail($sformatf("%s: %0d requests without a response", when, outstanding.size()));
    foreach (outstanding[tag]) begin
      if (shown++ == 5) break;
      note($sformatf("  tag %0d %s line 0x%0h beat %0d accepted at fabric cycle %0d", tag,
                     outstanding[tag].opcode.name(), outstanding[tag].line, outstanding[tag].beat,
                     outstanding[tag].accepted));
    end
  endfunction
endclass
