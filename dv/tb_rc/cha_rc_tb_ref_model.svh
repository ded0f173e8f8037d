// Reference model: every line's bytes and poison

// The value of one line: the memory copy at the homes and the coherent value that loads see
class cha_rc_line;
  cha_line_t line;
  // Values the line may hold; more than one only after a fabric reset or an abort left
  // stores whose outcome the accelerator never learned
  line_value_t candidates[$];
  // Accepted requests of this line without a response, in the order the cache took them
  acc_txn_t pending[$];

  function new(cha_line_t line_in, line_value_t value);
    line = line_in;
    candidates.push_back(value);
  endfunction

  function int unsigned pending_stores();
    int unsigned count = 0;
    foreach (pending[i]) if (pending[i].opcode == ACC_STORE) count++;
    return count;
  endfunction
endclass

class cha_rc_ref_model;
  line_value_t memory[cha_line_t];
  cha_rc_line lines[cha_line_t];
  // Chance, per mille a word, that a line starts with that word poisoned in memory
  int unsigned initial_poison_per_mille;
  cha_rc_rng rng;
  // Statistics
  int unsigned loads_checked;
  int unsigned stores_applied;
  int unsigned owner_data_checked;
  int unsigned clean_checked;
  int unsigned poisoned_words_seen;

  function new(int unsigned seed);
    rng = new(seed, 1);
    initial_poison_per_mille = 0;
  endfunction

  function line_value_t memory_value(cha_line_t line);
    line_value_t value;
    if (!memory.exists(line)) begin
      value.data = initial_data(line);
      for (int w = 0; w < LINE_WORDS; w++)
        value.poison[w] = rng.chance(initial_poison_per_mille);
      memory[line] = value;
    end
    return memory[line];
  endfunction

  function cha_rc_line get(cha_line_t line);
    if (!lines.exists(line)) lines[line] = new(line, memory_value(line));
    return lines[line];
  endfunction

  // A home wrote the line: recall data, writeback data or a line lost at a failure
  function void write_memory(cha_line_t line, line_value_t value);
    memory[line] = value;
  endfunction

  // Another agent rewrote the line in memory; only legal with no request of it in the cache
  function bit rewrite_memory(cha_line_t line, line_value_t value);
    cha_rc_line record;
    record = get(line);
    if (record.pending.size() != 0 || record.candidates.size() != 1) return 0;
    memory[line] = value;
    record.candidates.delete();
    record.candidates.push_back(value);
    return 1;
  endfunction

  // Set every candidate of a line to its memory value, after an abort dropped the cache's copy
  function void reload_from_memory(cha_line_t line);
    cha_rc_line record;
    record = get(line);
    record.candidates.delete();
    record.candidates.push_back(memory_value(line));
  endfunction

  // Data that leaves the cache as owner (recall data, writeback data) or a clean answer
  // (memory must then hold the line): it must be a candidate with some prefix of the stores
  // taken but not yet answered, because the cache may have served those before the recall
  function bit owner_value_ok(cha_line_t line, line_value_t seen);
    cha_rc_line record;
    line_value_t value;
    record = get(line);
    foreach (record.candidates[c]) begin
      value = record.candidates[c];
      if (line_matches(seen, value)) return 1;
      foreach (record.pending[i]) begin
        if (record.pending[i].opcode != ACC_STORE) continue;
        value = apply_store(value, record.pending[i]);
        if (line_matches(seen, value)) return 1;
      end
    end
    return 0;
  endfunction

  function void check_owner_data(cha_line_t line, line_value_t seen, string what);
    owner_data_checked++;
    if (!owner_value_ok(line, seen)) begin
      fail($sformatf("%s of line 0x%0h: data or poison differs from the reference (%s)", what,
                     line, describe(line, seen)));
    end
  endfunction

  function void check_clean(cha_line_t line, string what);
    clean_checked++;
    if (!owner_value_ok(line, memory_value(line)))
      fail($sformatf("%s of line 0x%0h answered clean, but the line has stores memory lacks (%s)",
                     what, line, describe(line, memory_value(line))));
  endfunction

  function string describe(cha_line_t line, line_value_t seen);
    cha_rc_line record;
    record = get(line);
    for (int w = 0; w < LINE_WORDS; w++) begin
      if (seen.poison[w] !== record.candidates[0].poison[w]
          || (!seen.poison[w] && seen.data[64*w+:64] !== record.candidates[0].data[64*w+:64]))
        return $sformatf("word %0d seen %016h poison %0b, expected %016h poison %0b, %0d pending",
                         w, seen.data[64*w+:64], seen.poison[w], record.candidates[0].data[64*w+:64],
                         record.candidates[0].poison[w], record.pending.size());
    end
    return $sformatf("matches the first value, %0d pending stores", record.pending_stores());
  endfunction

  // A load's response, in the line's order: keep only the candidates that it matches
  function void check_load(acc_txn_t txn, logic [DATA_W-1:0] data, logic [POISON_W-1:0] poison);
    cha_rc_line record;
    line_value_t kept[$];
    record = get(txn.line);
    loads_checked++;
    poisoned_words_seen += $countones(poison);
    foreach (record.candidates[c])
      if (beat_matches(data, poison, record.candidates[c].data[256*txn.beat+:256],
                       record.candidates[c].poison[BEAT_WORDS*txn.beat+:BEAT_WORDS]))
        kept.push_back(record.candidates[c]);
    if (kept.size() == 0) begin
      fail($sformatf("load tag %0d line 0x%0h beat %0d: seen data %064h poison %04b, expected %064h poison %04b",
                     txn.tag, txn.line, txn.beat, data, poison,
                     record.candidates[0].data[256*txn.beat+:256],
                     record.candidates[0].poison[BEAT_WORDS*txn.beat+:BEAT_WORDS]));
      return;
    end
    record.candidates = kept;
  endfunction

  function void apply(acc_txn_t txn);
    cha_rc_line record;
    record = get(txn.line);
    stores_applied++;
    foreach (record.candidates[c]) record.candidates[c] = apply_store(record.candidates[c], txn);
  endfunction

  // Stores whose responses will never come may or may not have been done, and the stores of
  // one line are done in order, so the line may hold any prefix of them
  function void forget_stores(cha_line_t line, acc_txn_t stores[$]);
    cha_rc_line record;
    line_value_t grown[$];
    line_value_t value;
    record = get(line);
    foreach (record.candidates[c]) begin
      value = record.candidates[c];
      grown.push_back(value);
      foreach (stores[i]) begin
        value = apply_store(value, stores[i]);
        grown.push_back(value);
      end
    end
    record.candidates.delete();
    foreach (grown[i]) begin
      bit seen_before = 0;
      foreach (record.candidates[j])
        if (record.candidates[j] == grown[i]) seen_before = 1;
      if (!seen_before) record.candidates.push_back(grown[i]);
    end
  endfunction
endclass
