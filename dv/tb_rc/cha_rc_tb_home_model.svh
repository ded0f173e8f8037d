// Behavioural home: one region port of a home agent, seen from the region

typedef enum int {
  HOME_READ_OWN,
  HOME_WRITEBACK,
  HOME_EVICT,
  HOME_RECALL
} home_kind_e;

typedef enum int {
  HOME_QUEUED,
  HOME_DELAY,
  HOME_WAIT_ACK,
  HOME_WAIT_DATA,
  HOME_WAIT_ANSWER,
  HOME_DONE
} home_state_e;

class cha_rc_home_txn;
  home_kind_e kind;
  home_state_e state;
  cha_line_t line;
  logic [TXN_ID_W-1:0] txn_id;
  int unsigned trk;
  longint unsigned due;
  longint unsigned waiting_since;
  longint unsigned sent_cycle;
  bit answered;
  bit answer_with_data;
  logic [BEATS-1:0] beats_seen;
  logic [BEATS-1:0] grant_beats_taken;
  line_value_t collected;
  logic [LINE_BYTES-1:0] byte_en;
endclass

class cha_rc_home_line;
  cha_rc_home_txn txns[$];
  bit recall_queued;
endclass

typedef struct {
  cha_rsp_t msg;
  cha_rc_home_txn txn;
} home_rsp_item_t;

typedef struct {
  cha_dat_t msg;
  cha_rc_home_txn txn;
} home_dat_item_t;

typedef struct {
  cha_snp_t msg;
  cha_rc_home_txn txn;
} home_snp_item_t;

class cha_rc_home_model;
  int unsigned home;
  virtual cha_rc_home_if vif;
  cha_rc_ref_model ref_model;
  cha_rc_rng rng;

  // Settings: latencies in home cycles, rates per mille
  int unsigned grant_min;
  int unsigned grant_max;
  int unsigned comp_min;
  int unsigned comp_max;
  int unsigned recall_per_mille;
  // Chance that a host request to a line is taken just ahead of the cache's writeback or evict
  int unsigned crossing_per_mille;
  int unsigned rewrite_per_mille;
  int unsigned rewrite_poison_per_mille;
  int unsigned in_ready_per_mille;
  int unsigned out_valid_per_mille;
  int unsigned take_per_mille;
  int unsigned tracker_limit;
  int unsigned answer_timeout;
  bit credit_hold;
  bit fifo_hold;
  bit dat_hold;
  bit dat_out_hold;
  bit rsp_out_hold;
  bit silent;
  // Recall every line this many cycles after its acknowledge; negative turns it off
  int recall_after_ack;

  // Port state
  logic [EPOCH_W-1:0] epoch;
  bit failed;
  bit enable_pending;
  bit fail_pending;
  int unsigned count;
  int unsigned enable_pulses_owed;
  int unsigned return_pulses_owed;
  bit pulse_is_return;
  cha_req_t fifo[$];
  longint unsigned fifo_arrival[$];
  bit owner[cha_line_t];
  cha_line_t owned_list[$];
  // Lines still counted owned after the home refused their writeback or evict
  bit refused_owned[cha_line_t];
  cha_rc_home_line lines[cha_line_t];
  cha_rc_home_txn by_trk[int unsigned];
  bit trk_busy[NUM_TRACKERS];
  int unsigned trackers_busy;
  home_snp_item_t snp_q[$];
  home_rsp_item_t rsp_q[$];
  home_dat_item_t dat_q[$];
  bit snp_presenting;
  bit rsp_presenting;
  bit dat_presenting;
  longint unsigned snp_since;
  longint unsigned rsp_since;
  longint unsigned dat_since;
  cha_line_t timed_recall_lines[$];
  longint unsigned timed_recall_due[$];
  // Messages of entries an abort ended may still arrive for a few cycles after an epoch change
  longint unsigned grace_until;
  longint unsigned late_messages;

  // Measurements
  longint unsigned requests;
  longint unsigned read_owns;
  longint unsigned grants;
  longint unsigned acks;
  longint unsigned error_answers;
  longint unsigned writebacks;
  longint unsigned stale_completions;
  longint unsigned evicts;
  longint unsigned recalls;
  longint unsigned recall_data_answers;
  longint unsigned owner_recalls;
  longint unsigned rewrites;
  longint unsigned dropped;
  int unsigned misses_in_flight;
  int unsigned misses_in_flight_max;
  int unsigned ack_latency_max;
  int unsigned recall_latency_max;
  longint unsigned ack_cycles[$];
  longint unsigned recall_answer_cycles[$];
  longint unsigned recall_sent_cycles[$];
  longint unsigned recall_done_cycles[$];
  int unsigned recall_latencies[$];
  cha_line_t writeback_lines[$];
  cha_line_t evict_lines[$];

  function new(int unsigned home_in, virtual cha_rc_home_if vif_in, cha_rc_ref_model ref_in,
               int unsigned seed);
    home = home_in;
    vif = vif_in;
    ref_model = ref_in;
    rng = new(seed, 10 + home_in);
    grant_min = 10;
    grant_max = 60;
    comp_min = 4;
    comp_max = 30;
    recall_per_mille = 0;
    crossing_per_mille = 0;
    rewrite_per_mille = 0;
    rewrite_poison_per_mille = 0;
    in_ready_per_mille = 1000;
    out_valid_per_mille = 1000;
    take_per_mille = 1000;
    tracker_limit = NUM_TRACKERS;
    answer_timeout = 4000;
    credit_hold = 0;
    fifo_hold = 0;
    dat_hold = 0;
    dat_out_hold = 0;
    rsp_out_hold = 0;
    silent = 0;
    recall_after_ack = -1;
    reset();
  endfunction

  function void reset();
    epoch = '0;
    failed = 0;
    enable_pending = 0;
    fail_pending = 0;
    count = 0;
    enable_pulses_owed = 0;
    return_pulses_owed = 0;
    pulse_is_return = 0;
    forget_all();
    vif.credit = 1'b0;
    vif.epoch = '0;
    vif.snp_valid = 1'b0;
    vif.snp = '0;
    vif.rsp_in_valid = 1'b0;
    vif.rsp_in = '0;
    vif.dat_in_valid = 1'b0;
    vif.dat_in = '0;
    vif.rsp_out_ready = 1'b0;
    vif.dat_out_ready = 1'b0;
  endfunction

  // Drop every transaction, queued message and line the home tracks
  function void forget_all();
    fifo.delete();
    fifo_arrival.delete();
    owner.delete();
    owned_list.delete();
    refused_owned.delete();
    lines.delete();
    by_trk.delete();
    foreach (trk_busy[t]) trk_busy[t] = 0;
    trackers_busy = 0;
    snp_q.delete();
    rsp_q.delete();
    dat_q.delete();
    snp_presenting = 0;
    rsp_presenting = 0;
    dat_presenting = 0;
    misses_in_flight = 0;
    timed_recall_lines.delete();
    timed_recall_due.delete();
  endfunction

  // Unexpected message: tolerated right after an epoch change, otherwise a failure
  function void unexpected(string what);
    if (cycle <= grace_until) begin
      late_messages++;
      return;
    end
    fail($sformatf("%s: %s", name(), what));
  endfunction

  function void enable();
    enable_pending = 1;
  endfunction

  function void fail_now();
    fail_pending = 1;
  endfunction

  // Print every event of one line, chosen with +trace_line=HEX
  function void trace(cha_line_t line, string what);
    cha_line_t traced;
    if ($value$plusargs("trace_line=%h", traced) && traced == line)
      note($sformatf("%s line 0x%0h: %s", name(), line, what));
  endfunction

  function string name();
    return $sformatf("home %0d", home);
  endfunction

  function cha_rc_home_line line_record(cha_line_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  function int take_trk();
    if (trackers_busy >= tracker_limit) return -1;
    foreach (trk_busy[t])
      if (!trk_busy[t]) begin
        trk_busy[t] = 1;
        trackers_busy++;
        return t;
      end
    return -1;
  endfunction

  function void free_trk(int unsigned trk);
    if (trk_busy[trk]) trackers_busy--;
    trk_busy[trk] = 0;
    if (by_trk.exists(trk)) by_trk.delete(trk);
  endfunction

  function int unsigned delay(int unsigned low, int unsigned high);
    return rng.range(low, high);
  endfunction

  // Home-initiated recall of a line, as a host request to it would make
  function bit recall(cha_line_t line);
    cha_rc_home_txn txn;
    cha_rc_home_line record;
    int trk;
    record = line_record(line);
    if (record.recall_queued) return 0;
    trk = take_trk();
    if (trk < 0) return 0;
    txn = new();
    txn.kind = HOME_RECALL;
    txn.state = HOME_QUEUED;
    txn.line = line;
    txn.trk = trk;
    record.recall_queued = 1;
    record.txns.push_back(txn);
    return 1;
  endfunction

  function void set_owner(cha_line_t line, bit value);
    if (refused_owned.exists(line)) refused_owned.delete(line);
    if (value) begin
      if (!(owner.exists(line) && owner[line])) owned_list.push_back(line);
      owner[line] = 1;
    end else if (owner.exists(line)) begin
      owner.delete(line);
    end
  endfunction

  function bit owns(cha_line_t line);
    return owner.exists(line) && owner[line];
  endfunction

  // Any transaction or message left at the port
  function bit busy();
    if (fifo.size() != 0 || snp_q.size() != 0 || rsp_q.size() != 0 || dat_q.size() != 0
        || by_trk.size() != 0 || timed_recall_lines.size() != 0)
      return 1;
    foreach (lines[line]) if (lines[line].txns.size() != 0) return 1;
    return 0;
  endfunction

  function int unsigned owned_count();
    return owner.size();
  endfunction

  // Request from the cache, checked as the home's port checks it
  function void on_request(cha_req_t req);
    requests++;
    trace(req.addr[ADDR_W-1:OFFSET_W], $sformatf("request %s txn_id 0x%02h", req.opcode.name(), req.txn_id));
    if (failed) begin
      dropped++;
      return;
    end
    if (req.epoch != epoch) begin
      fail($sformatf("%s: request %s line 0x%0h with epoch %0d, current %0d", name(),
                     req.opcode.name(), req.addr[ADDR_W-1:OFFSET_W], req.epoch, epoch));
      return;
    end
    if (count == 0) begin
      fail($sformatf("%s: request %s line 0x%0h without a credit", name(), req.opcode.name(),
                     req.addr[ADDR_W-1:OFFSET_W]));
      return;
    end
    count--;
    if (req.opcode != OP_READ_OWN && owns(req.addr[ADDR_W-1:OFFSET_W]) && rng.chance(crossing_per_mille))
      void'(recall(req.addr[ADDR_W-1:OFFSET_W]));
    fifo.push_back(req);
    fifo_arrival.push_back(cycle);
    if (req.opcode == OP_READ_OWN) begin
      read_owns++;
      misses_in_flight++;
      if (misses_in_flight > misses_in_flight_max) misses_in_flight_max = misses_in_flight;
    end
  endfunction

  // A request leaves the ingress FIFO: error answer at once, or a transaction on its line
  function bit take_request();
    cha_req_t req;
    cha_rc_home_txn txn;
    cha_line_t line;
    int trk;
    bit refused;
    req = fifo[0];
    line = req.addr[ADDR_W-1:OFFSET_W];
    trk = take_trk();
    if (trk < 0) return 0;
    void'(fifo.pop_front());
    void'(fifo_arrival.pop_front());
    return_pulses_owed++;
    refused = is_error_line(line);
    if (RC_HOMES > 1 && home_of(line) != home) begin
      fail($sformatf("%s: request %s for line 0x%0h of home %0d", name(), req.opcode.name(), line,
                     home_of(line)));
      refused = 1;
    end
    if (!(req.opcode inside {OP_READ_OWN, OP_WRITEBACK, OP_EVICT})) begin
      fail($sformatf("%s: request with opcode %s", name(), req.opcode.name()));
      refused = 1;
    end
    if (refused) begin
      error_answers++;
      send_error(req, trk);
      if (req.opcode == OP_READ_OWN) misses_in_flight--;
      free_trk(trk);
      return 1;
    end
    txn = new();
    txn.line = line;
    txn.txn_id = req.txn_id;
    txn.trk = trk;
    txn.state = HOME_QUEUED;
    case (req.opcode)
      OP_READ_OWN: txn.kind = HOME_READ_OWN;
      OP_WRITEBACK: txn.kind = HOME_WRITEBACK;
      default: txn.kind = HOME_EVICT;
    endcase
    line_record(line).txns.push_back(txn);
    return 1;
  endfunction

  function void send_error(cha_req_t req, int unsigned trk);
    cha_dat_t beat;
    cha_rsp_t rsp;
    home_dat_item_t dat_item;
    home_rsp_item_t rsp_item;
    if (req.opcode != OP_READ_OWN && owns(req.addr[ADDR_W-1:OFFSET_W]))
      refused_owned[req.addr[ADDR_W-1:OFFSET_W]] = 1;
    if (req.opcode == OP_READ_OWN) begin
      beat = '0;
      beat.txn_id = req.txn_id;
      beat.trk_id = TXN_ID_W'(trk);
      beat.grant = GRANT_NONE;
      beat.error = 1'b1;
      beat.byte_en = '1;
      beat.poison = '1;
      for (int b = 0; b < BEATS; b++) begin
        beat.beat = BEAT_W'(b);
        dat_item.msg = beat;
        dat_item.txn = null;
        dat_q.push_back(dat_item);
      end
    end else begin
      rsp = '0;
      rsp.opcode = RSP_COMP;
      rsp.txn_id = req.txn_id;
      rsp.trk_id = TXN_ID_W'(trk);
      rsp.grant = GRANT_NONE;
      rsp.error = 1'b1;
      rsp_item.msg = rsp;
      rsp_item.txn = null;
      rsp_q.push_back(rsp_item);
    end
  endfunction

  function void send_rsp(cha_rc_home_txn txn, cha_rsp_op_e opcode);
    home_rsp_item_t item;
    item.msg = '0;
    item.msg.opcode = opcode;
    item.msg.txn_id = txn.txn_id;
    item.msg.trk_id = TXN_ID_W'(txn.trk);
    item.msg.grant = GRANT_NONE;
    item.txn = txn;
    rsp_q.push_back(item);
  endfunction

  function void send_grant(cha_rc_home_txn txn);
    line_value_t value;
    home_dat_item_t item;
    value = ref_model.memory_value(txn.line);
    for (int b = 0; b < BEATS; b++) begin
      item.msg = '0;
      item.msg.txn_id = txn.txn_id;
      item.msg.trk_id = TXN_ID_W'(txn.trk);
      item.msg.beat = BEAT_W'(b);
      item.msg.grant = GRANT_OWNED;
      item.msg.byte_en = '1;
      item.msg.poison = value.poison[BEAT_WORDS*b+:BEAT_WORDS];
      item.msg.data = value.data[256*b+:256];
      item.txn = txn;
      dat_q.push_back(item);
    end
    grants++;
  endfunction

  // Move a recall of the line to the head of its queue, ahead of the read-own that found the line
  // owned, or queue a new one there
  function bit recall_ahead(cha_line_t line);
    cha_rc_home_line record;
    cha_rc_home_txn txn;
    int trk;
    record = line_record(line);
    foreach (record.txns[i]) begin
      if (record.txns[i].kind == HOME_RECALL) begin
        txn = record.txns[i];
        record.txns.delete(i);
        record.txns.push_front(txn);
        return 1;
      end
    end
    trk = take_trk();
    if (trk < 0) return 0;
    txn = new();
    txn.kind = HOME_RECALL;
    txn.state = HOME_QUEUED;
    txn.line = line;
    txn.trk = trk;
    record.recall_queued = 1;
    record.txns.push_front(txn);
    return 1;
  endfunction

  function void end_txn(cha_rc_home_txn txn);
    cha_rc_home_line record;
    record = line_record(txn.line);
    txn.state = HOME_DONE;
    if (record.txns.size() != 0 && record.txns[0] == txn) void'(record.txns.pop_front());
    if (txn.kind == HOME_RECALL) record.recall_queued = 0;
    free_trk(txn.trk);
  endfunction

  // The head of a line's queue acts once its delay has passed
  function void act(cha_rc_home_txn txn);
    home_snp_item_t snp_item;
    trace(txn.line, $sformatf("%s tracker %0d acts, owned %0d", txn.kind.name(), txn.trk, owns(txn.line)));
    case (txn.kind)
      HOME_READ_OWN: begin
        // Recall a refused line first and grant it once the recall has ended. Without a free
        // tracker the read-own stays in its delay state and tries again in the next cycle.
        if (owns(txn.line) && refused_owned.exists(txn.line)) begin
          if (recall_ahead(txn.line)) begin
            txn.state = HOME_QUEUED;
            owner_recalls++;
            trace(txn.line, "read-own of a refused line, recalled first");
          end
          return;
        end
        if (owns(txn.line))
          fail($sformatf("%s: read-own of line 0x%0h, which the cache still owns", name(), txn.line));
        send_grant(txn);
        txn.state = HOME_WAIT_ACK;
        by_trk[txn.trk] = txn;
      end
      HOME_WRITEBACK: begin
        if (owns(txn.line)) begin
          send_rsp(txn, RSP_COMP_DATAREQ);
          txn.state = HOME_WAIT_DATA;
          txn.beats_seen = '0;
          by_trk[txn.trk] = txn;
          writebacks++;
          writeback_lines.push_back(txn.line);
        end else begin
          send_rsp(txn, RSP_COMP);
          stale_completions++;
          end_txn(txn);
        end
      end
      HOME_EVICT: begin
        if (owns(txn.line)) begin
          ref_model.check_clean(txn.line, $sformatf("%s evict", name()));
          set_owner(txn.line, 0);
          evict_lines.push_back(txn.line);
        end else begin
          stale_completions++;
        end
        evicts++;
        send_rsp(txn, RSP_COMP);
        end_txn(txn);
      end
      default: begin
        if (owns(txn.line)) begin
          snp_item.msg = '0;
          snp_item.msg.opcode = SNP_RECALL;
          snp_item.msg.trk_id = TXN_ID_W'(txn.trk);
          snp_item.msg.addr = addr_of(txn.line);
          snp_item.txn = txn;
          snp_q.push_back(snp_item);
          txn.state = HOME_WAIT_ANSWER;
          txn.beats_seen = '0;
          txn.answered = 0;
          txn.sent_cycle = 0;
          by_trk[txn.trk] = txn;
          recalls++;
        end else begin
          end_txn(txn);
        end
      end
    endcase
    txn.waiting_since = cycle;
  endfunction

  // Recall answered in full: memory takes the data, and another agent may then rewrite it
  function void finish_recall(cha_rc_home_txn txn);
    line_value_t value;
    int unsigned latency;
    if (txn.answer_with_data) begin
      ref_model.check_owner_data(txn.line, txn.collected, $sformatf("%s recall data", name()));
      ref_model.write_memory(txn.line, txn.collected);
      recall_data_answers++;
    end else begin
      ref_model.check_clean(txn.line, $sformatf("%s recall answer", name()));
    end
    set_owner(txn.line, 0);
    end_txn(txn);
    recall_done_cycles.push_back(cycle);
    if (rng.chance(rewrite_per_mille)) begin
      value.data = {rng.beat(), rng.beat()};
      for (int w = 0; w < LINE_WORDS; w++) value.poison[w] = rng.chance(rewrite_poison_per_mille);
      if (ref_model.rewrite_memory(txn.line, value)) rewrites++;
    end
  endfunction

  function void on_response(cha_rsp_t rsp);
    cha_rc_home_txn txn;
    int unsigned trk;
    int unsigned latency;
    if (failed) begin
      dropped++;
      return;
    end
    if (rsp.epoch != epoch)
      fail($sformatf("%s: response %s with epoch %0d, current %0d", name(), rsp.opcode.name(),
                     rsp.epoch, epoch));
    trk = int'(rsp.trk_id);
    if (!by_trk.exists(trk)) begin
      unexpected($sformatf("unexpected response %s for tracker %0d", rsp.opcode.name(), trk));
      return;
    end
    txn = by_trk[trk];
    trace(txn.line, $sformatf("response %s tracker %0d", rsp.opcode.name(), trk));
    case (rsp.opcode)
      RSP_ACK: begin
        if (txn.state != HOME_WAIT_ACK || txn.grant_beats_taken != '1) begin
          unexpected($sformatf("acknowledge for tracker %0d before its grant was taken", trk));
          return;
        end
        latency = int'(cycle - txn.waiting_since);
        if (latency > ack_latency_max) ack_latency_max = latency;
        acks++;
        ack_cycles.push_back(cycle);
        misses_in_flight--;
        set_owner(txn.line, 1);
        end_txn(txn);
        if (recall_after_ack >= 0) begin
          timed_recall_lines.push_back(txn.line);
          timed_recall_due.push_back(cycle + longint'(recall_after_ack));
        end
      end
      RSP_SNP_ACK, RSP_SNP_ACK_DATA: begin
        if (txn.state != HOME_WAIT_ANSWER || txn.sent_cycle == 0 || txn.answered) begin
          unexpected($sformatf("unexpected recall answer for tracker %0d", trk));
          return;
        end
        latency = int'(cycle - txn.sent_cycle);
        if (latency > recall_latency_max) recall_latency_max = latency;
        recall_latencies.push_back(latency);
        recall_answer_cycles.push_back(cycle);
        txn.answered = 1;
        txn.answer_with_data = rsp.opcode == RSP_SNP_ACK_DATA;
        if (!txn.answer_with_data && txn.beats_seen != 0)
          fail($sformatf("%s: recall of line 0x%0h answered without data after data beats", name(),
                         txn.line));
        if (!txn.answer_with_data || txn.beats_seen == '1) finish_recall(txn);
      end
      default: fail($sformatf("%s: response opcode %s from the cache", name(), rsp.opcode.name()));
    endcase
  endfunction

  function void on_data(cha_dat_t beat);
    cha_rc_home_txn txn;
    int unsigned trk;
    int unsigned b;
    if (failed) begin
      dropped++;
      return;
    end
    if (beat.epoch != epoch)
      fail($sformatf("%s: data beat with epoch %0d, current %0d", name(), beat.epoch, epoch));
    trk = int'(beat.trk_id);
    b = int'(beat.beat);
    if (!by_trk.exists(trk) || !(by_trk[trk].state inside {HOME_WAIT_DATA, HOME_WAIT_ANSWER})
        || by_trk[trk].beats_seen[b] || (by_trk[trk].state == HOME_WAIT_ANSWER
        && (by_trk[trk].sent_cycle == 0 || (by_trk[trk].answered && !by_trk[trk].answer_with_data)))) begin
      unexpected($sformatf("unexpected data beat %0d for tracker %0d", b, trk));
      return;
    end
    txn = by_trk[trk];
    trace(txn.line, $sformatf("data beat %0d tracker %0d", b, trk));
    if (txn.state == HOME_WAIT_ANSWER && beat.byte_en != '1)
      fail($sformatf("%s: recall data of line 0x%0h without every byte enabled", name(), txn.line));
    if (txn.beats_seen == 0) begin
      txn.collected = ref_model.memory_value(txn.line);
      txn.byte_en = '0;
    end
    txn.beats_seen[b] = 1'b1;
    for (int i = 0; i < BE_W; i++)
      if (beat.byte_en[i]) begin
        txn.collected.data[256*b+8*i+:8] = beat.data[8*i+:8];
        txn.byte_en[BE_W*b+i] = 1'b1;
      end
    for (int w = 0; w < BEAT_WORDS; w++) begin
      if (beat.poison[w]) txn.collected.poison[BEAT_WORDS*b+w] = 1'b1;
      else if (&beat.byte_en[8*w+:8]) txn.collected.poison[BEAT_WORDS*b+w] = 1'b0;
    end
    if (txn.beats_seen != '1) return;
    if (txn.state == HOME_WAIT_DATA) begin
      ref_model.check_owner_data(txn.line, txn.collected, $sformatf("%s writeback data", name()));
      ref_model.write_memory(txn.line, txn.collected);
      set_owner(txn.line, 0);
      end_txn(txn);
    end else if (txn.answered) begin
      finish_recall(txn);
    end
  endfunction

  // Failure: the home stops answering, and every line the cache held is lost with poison
  function void apply_failure();
    line_value_t value;
    foreach (owner[line]) begin
      value = ref_model.memory_value(line);
      value.poison = '1;
      ref_model.write_memory(line, value);
    end
    foreach (by_trk[trk])
      if (by_trk[trk].kind == HOME_READ_OWN && by_trk[trk].grant_beats_taken != 0) begin
        value = ref_model.memory_value(by_trk[trk].line);
        value.poison = '1;
        ref_model.write_memory(by_trk[trk].line, value);
      end
    forget_all();
    failed = 1;
    count = 0;
    enable_pulses_owed = 0;
    return_pulses_owed = 0;
    note($sformatf("%s failed: it answers nothing more", name()));
  endfunction

  function void check_waits();
    foreach (by_trk[trk]) begin
      if (by_trk[trk].state inside {HOME_WAIT_ACK, HOME_WAIT_DATA, HOME_WAIT_ANSWER}
          && cycle - by_trk[trk].waiting_since > answer_timeout) begin
        fail($sformatf("%s: tracker %0d (line 0x%0h, %s) waited %0d cycles on the cache; the home would fail the region",
                       name(), trk, by_trk[trk].line, by_trk[trk].state.name(), answer_timeout));
        by_trk[trk].waiting_since = cycle;
      end
    end
    if ((snp_presenting && cycle - snp_since > answer_timeout)
        || (rsp_presenting && cycle - rsp_since > answer_timeout)
        || (dat_presenting && cycle - dat_since > answer_timeout)) begin
      fail($sformatf("%s: a message waited %0d cycles for the cache to take it", name(),
                     answer_timeout));
      snp_since = cycle;
      rsp_since = cycle;
      dat_since = cycle;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        reset();
        continue;
      end
      step();
    end
  endtask

  function void step();
    cha_rc_home_txn txn;
    bit pulse;

    // Take what the cache sent in the cycle that ends here
    if (vif.credit && pulse_is_return && !failed) count++;
    if (vif.req_valid) on_request(vif.req);
    if (vif.rsp_out_valid && vif.rsp_out_ready) on_response(vif.rsp_out);
    if (vif.dat_out_valid && vif.dat_out_ready) on_data(vif.dat_out);

    // Retire what the cache took
    if (vif.snp_valid && vif.snp_ready && snp_q.size() != 0) begin
      snp_q[0].txn.sent_cycle = cycle;
      recall_sent_cycles.push_back(cycle);
      snp_q[0].txn.waiting_since = cycle;
      void'(snp_q.pop_front());
      snp_presenting = 0;
    end
    if (vif.rsp_in_valid && vif.rsp_in_ready && rsp_q.size() != 0) begin
      void'(rsp_q.pop_front());
      rsp_presenting = 0;
    end
    if (vif.dat_in_valid && vif.dat_in_ready && dat_q.size() != 0) begin
      if (dat_q[0].txn != null) begin
        dat_q[0].txn.grant_beats_taken[dat_q[0].msg.beat] = 1'b1;
        if (dat_q[0].txn.grant_beats_taken == '1) dat_q[0].txn.waiting_since = cycle;
      end
      void'(dat_q.pop_front());
      dat_presenting = 0;
    end

    // Failure and enable, as software and the home's timer would make them
    if (fail_pending) begin
      fail_pending = 0;
      apply_failure();
    end
    if (enable_pending) begin
      enable_pending = 0;
      forget_all();
      failed = 0;
      epoch = epoch + 1'b1;
      count = REGION_CREDITS;
      enable_pulses_owed = REGION_CREDITS;
      return_pulses_owed = 0;
      vif.epoch <= epoch;
      vif.credit <= 1'b0;
      grace_until = cycle + 8;
      pulse_is_return = 0;
      note($sformatf("%s enabled with epoch %0d", name(), epoch));
    end else begin
      // One credit pulse a cycle: those of the enable first, then returns
      pulse = 0;
      pulse_is_return = 0;
      if (!failed && enable_pulses_owed != 0) begin
        enable_pulses_owed--;
        pulse = 1;
      end else if (!failed && !credit_hold && return_pulses_owed != 0) begin
        return_pulses_owed--;
        pulse = 1;
        pulse_is_return = 1;
      end
      vif.credit <= pulse;
    end

    if (!failed && !silent) begin
      // Take one request out of the FIFO, at the earliest in the cycle after it arrived
      if (!fifo_hold && fifo.size() != 0 && fifo_arrival[0] < cycle && rng.chance(take_per_mille))
        void'(take_request());

      // Recalls timed from acknowledges
      while (timed_recall_due.size() != 0 && timed_recall_due[0] <= cycle) begin
        if (!recall(timed_recall_lines[0])) break;
        void'(timed_recall_lines.pop_front());
        void'(timed_recall_due.pop_front());
      end

      // Recall a random owned line now and then
      if (owned_list.size() != 0 && rng.chance(recall_per_mille)) begin
        int unsigned pick;
        pick = rng.range(0, owned_list.size() - 1);
        if (owns(owned_list[pick])) void'(recall(owned_list[pick]));
        else owned_list.delete(pick);
      end

      // Advance the head transaction of every line
      foreach (lines[line]) begin
        if (lines[line].txns.size() == 0) continue;
        txn = lines[line].txns[0];
        if (txn.state == HOME_QUEUED) begin
          txn.state = HOME_DELAY;
          txn.due = cycle + ((txn.kind == HOME_READ_OWN) ? delay(grant_min, grant_max)
                                                           : delay(comp_min, comp_max));
          if (txn.kind == HOME_RECALL) txn.due = cycle + 1;
        end
        if (txn.state == HOME_DELAY && cycle >= txn.due) act(txn);
      end
      check_waits();
    end

    drive();
  endfunction

  function void drive();
    bit ready_in;
    if (failed) begin
      vif.snp_valid <= 1'b0;
      vif.rsp_in_valid <= 1'b0;
      vif.dat_in_valid <= 1'b0;
      vif.rsp_out_ready <= 1'b1;
      vif.dat_out_ready <= 1'b1;
      return;
    end
    if (!snp_presenting && snp_q.size() != 0 && rng.chance(out_valid_per_mille)) begin
      snp_presenting = 1;
      snp_since = cycle;
    end
    if (!rsp_presenting && rsp_q.size() != 0 && rng.chance(out_valid_per_mille)) begin
      rsp_presenting = 1;
      rsp_since = cycle;
    end
    // Beat 1 of a line follows beat 0 without a gap
    if (!dat_presenting && dat_q.size() != 0
        && (dat_q[0].msg.beat == 1 || (!dat_hold && rng.chance(out_valid_per_mille)))) begin
      dat_presenting = 1;
      dat_since = cycle;
    end
    vif.snp_valid <= snp_presenting;
    if (snp_presenting) vif.snp <= snp_q[0].msg;
    vif.rsp_in_valid <= rsp_presenting;
    if (rsp_presenting) vif.rsp_in <= rsp_q[0].msg;
    vif.dat_in_valid <= dat_presenting;
    if (dat_presenting) vif.dat_in <= dat_q[0].msg;
    ready_in = rng.chance(in_ready_per_mille);
    vif.rsp_out_ready <= ready_in && !rsp_out_hold;
    vif.dat_out_ready <= rng.chance(in_ready_per_mille) && !dat_out_hold;
  endfunction
endclass
