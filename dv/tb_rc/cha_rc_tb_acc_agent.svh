// Accelerator agent on the fabric clock

class cha_rc_acc_agent;
  virtual cha_rc_acc_if vif;
  cha_rc_scoreboard scoreboard;
  cha_rc_rng rng;

  // Traffic settings, per mille
  cha_line_t lines[$];
  int unsigned store_per_mille;
  int unsigned partial_per_mille;
  int unsigned empty_per_mille;
  int unsigned valid_per_mille;
  int unsigned ready_per_mille;
  int unsigned max_outstanding;
  bit sending;
  bit present_in_reset;
  longint unsigned send_limit;
  acc_txn_t directed[$];

  // State
  bit presenting;
  acc_txn_t current;
  bit tag_busy[RC_TAGS];
  int unsigned busy_count;
  longint unsigned sent;
  longint unsigned stall_cycles;
  longint unsigned valid_cycles;

  function new(virtual cha_rc_acc_if vif_in, cha_rc_scoreboard scoreboard_in, int unsigned seed);
    vif = vif_in;
    scoreboard = scoreboard_in;
    rng = new(seed, 2);
    store_per_mille = 400;
    partial_per_mille = 300;
    empty_per_mille = 20;
    valid_per_mille = 700;
    ready_per_mille = 800;
    max_outstanding = RC_TAGS;
    sending = 0;
    present_in_reset = 0;
    send_limit = 0;
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.rsp_ready = 1'b0;
  endfunction

  // Forget every request of the old fabric, so tags are free again at once
  function void fabric_reset();
    if (!present_in_reset) presenting = 0;
    foreach (tag_busy[t]) tag_busy[t] = 0;
    if (presenting) tag_busy[current.tag] = 1;
    busy_count = presenting;
    scoreboard.fabric_reset();
  endfunction

  function int free_tag();
    int unsigned start;
    start = rng.range(0, RC_TAGS - 1);
    for (int unsigned i = 0; i < RC_TAGS; i++)
      if (!tag_busy[(start+i)%RC_TAGS]) return int'((start + i) % RC_TAGS);
    return -1;
  endfunction

  function logic [BE_W-1:0] random_byte_en();
    logic [BE_W-1:0] byte_en;
    if (rng.chance(empty_per_mille)) return '0;
    if (!rng.chance(partial_per_mille)) return '1;
    for (int i = 0; i < BE_W / 32; i++) byte_en[32*i+:32] = rng.next();
    // Write some words whole, so poison is cleared as well as kept
    if (rng.chance(500)) byte_en[8*rng.range(0, BEAT_WORDS-1)+:8] = 8'hff;
    return byte_en;
  endfunction

  function bit next_request(output acc_txn_t txn);
    int tag;
    if (directed.size() != 0) begin
      txn = directed[0];
      if (txn.tag >= RC_TAGS) begin
        tag = free_tag();
        if (tag < 0) return 0;
        txn.tag = tag;
      end else if (tag_busy[txn.tag]) begin
        return 0;
      end
      void'(directed.pop_front());
      return 1;
    end
    if (!sending || lines.size() == 0 || busy_count >= max_outstanding) return 0;
    if (send_limit != 0 && sent >= send_limit) return 0;
    if (!rng.chance(valid_per_mille)) return 0;
    tag = free_tag();
    if (tag < 0) return 0;
    txn.tag = tag;
    txn.line = lines[rng.range(0, lines.size() - 1)];
    txn.beat = rng.next() & 1;
    txn.data = rng.beat();
    if (rng.chance(store_per_mille)) begin
      txn.opcode = ACC_STORE;
      txn.byte_en = random_byte_en();
    end else begin
      txn.opcode = ACC_LOAD;
      txn.byte_en = '0;
    end
    return 1;
  endfunction

  function cha_rc_acc_req_t to_port(acc_txn_t txn);
    cha_rc_acc_req_t req;
    req.opcode = txn.opcode;
    req.tag = cha_rc_tag_t'(txn.tag);
    req.addr = addr_of(txn.line) | (ADDR_W'(txn.beat) << (OFFSET_W - 1));
    req.byte_en = txn.byte_en;
    req.data = txn.data;
    return req;
  endfunction

  task run();
    acc_txn_t txn;
    forever begin
      @(posedge vif.clk);
      fab_cycle++;
      if (!vif.rst_n) begin
        vif.rsp_ready <= 1'b0;
        if (!present_in_reset) begin
          vif.req_valid <= 1'b0;
          presenting = 0;
        end else if (!presenting && next_request(txn)) begin
          current = txn;
          presenting = 1;
          tag_busy[txn.tag] = 1;
          busy_count++;
          vif.req_valid <= 1'b1;
          vif.req <= to_port(txn);
        end
        continue;
      end

      // Take what crossed at this edge
      if (vif.req_valid) valid_cycles++;
      if (vif.req_valid && vif.req_ready) begin
        scoreboard.accept(current);
        presenting = 0;
        sent++;
      end else if (vif.req_valid) begin
        stall_cycles++;
      end
      if (vif.rsp_valid && vif.rsp_ready) begin
        if (vif.rsp.tag < RC_TAGS && tag_busy[vif.rsp.tag] && !(presenting && current.tag == vif.rsp.tag)) begin
          tag_busy[vif.rsp.tag] = 0;
          busy_count--;
        end
        scoreboard.respond(vif.rsp);
      end

      // Present the next request; a request stays presented until taken
      if (!presenting && next_request(txn)) begin
        current = txn;
        presenting = 1;
        tag_busy[txn.tag] = 1;
        busy_count++;
        vif.req <= to_port(txn);
      end
      vif.req_valid <= presenting;
      vif.rsp_ready <= rng.chance(ready_per_mille);
    end
  endtask
endclass
