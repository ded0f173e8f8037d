// Transaction-level reference model with shadow memory

class cha_tb_ref_model;

  typedef struct {
    bit valid;
    cha_opcode_e opcode;
    cha_line_t line;
    cha_err_e error;
    longint unsigned issue_cycle;
  } req_t;

  typedef struct {
    bit valid;
    cha_line_t line;
    bit answered;
    bit with_data;
    int unsigned beats;
    int unsigned full_beats;
    logic [BEATS-1:0] seen;
  } snoop_t;

  typedef struct {
    bit valid;
    cha_line_t line;
    cha_opcode_e opcode;
    int unsigned beats;
    logic [BEATS-1:0] seen;
  } data_req_t;

  typedef struct {
    bit enable;
    cha_line_t base;
    cha_line_t limit;
  } window_t;

  localparam int unsigned NUM_TRK_IDS = 1 << TXN_ID_W;

  // Requests and the messages the home owes or is owed, per port
  req_t reqs[NUM_PORTS][NUM_TXN_IDS];
  bit ack_expected[NUM_PORTS][NUM_TRK_IDS];
  cha_line_t ack_line[NUM_PORTS][NUM_TRK_IDS];
  int unsigned acks_on_line[NUM_PORTS][cha_line_t];
  snoop_t snoops[NUM_PORTS][NUM_TRK_IDS];
  data_req_t data_reqs[NUM_PORTS][NUM_TRK_IDS];
  bit beat1_expected[NUM_PORTS];
  logic [TXN_ID_W-1:0] beat1_txn[NUM_PORTS];

  // Shadow memory
  line_data_t shadow_data[cha_line_t];
  line_poison_t shadow_poison[cha_line_t];

  // Memory faults injected into the current transaction of a line
  line_poison_t pending_rpoison[cha_line_t];
  bit pending_rresp[cha_line_t];
  // Tracker whose snoop or recall brought the full line; only its own grant is covered
  int pending_cover[cha_line_t];

  // Who holds a line, from grants and answers seen at the ports
  bit host_holds[cha_line_t];
  bit host_present[cha_line_t];
  logic [NUM_REGIONS-1:0] region_holds[cha_line_t];
  int owner[cha_line_t];

  // Regions told to stop answering; their lines may come back lost (fully poisoned)
  bit hung[NUM_REGIONS];
  longint unsigned lines_lost;

  // Lines a failed region had sent an evict for: lost or not, depending on whether the
  // evict was decided before the failure
  bit maybe_lost[cha_line_t];

  // Last cycle a region's data for a line reached the home; data that lands after the
  // earliest cycle the failure can have happened may have been taken or dropped
  longint unsigned region_data_cycle[NUM_REGIONS][cha_line_t];

  // Windows as programmed and as latched at enable
  window_t programmed[NUM_REGIONS][2];
  window_t latched[NUM_REGIONS][2];

  // Error events in the order they reached the ports, and the drop counts they imply
  typedef struct {
    cha_err_e code;
    int unsigned port;
    logic [ADDR_W-1:0] addr;
    logic [TXN_ID_W-1:0] txn_id;
    longint unsigned cycle;
    bit any_source;
    bit any_addr;
  } err_event_t;

  // Memory read errors wait for the grant that names their requester
  typedef struct {
    int unsigned event_index;
    int unsigned rid;
    cha_line_t   line;
  } pending_source_t;

  typedef struct {
    int unsigned port;
    logic [TXN_ID_W-1:0] txn_id;
    cha_line_t line;
    longint unsigned cycle;
  } grant_seen_t;

  typedef struct {
    int unsigned port;
    logic [TXN_ID_W-1:0] txn_id;
  } writer_t;

  err_event_t error_events[$];
  pending_source_t pending_sources[$];
  grant_seen_t last_grant[int unsigned];
  // Requester of the next memory write of a line, where a test knows it
  writer_t expected_writer[cha_line_t];
  longint unsigned drop_stale[NUM_REGIONS];
  longint unsigned drop_isolated[NUM_REGIONS];
  longint unsigned drop_credit[NUM_REGIONS];
  longint unsigned drop_unexpected;

  // Statistics
  longint unsigned requests;
  longint unsigned grants_checked;
  longint unsigned bytes_checked;
  longint unsigned error_answers;
  longint unsigned shadow_writes;
  longint unsigned words_mismatched;

  function new();
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int w = 0; w < 2; w++) begin
        programmed[r][w] = '{enable: 0, base: '0, limit: '0};
        latched[r][w] = '{enable: 0, base: '0, limit: '0};
      end
    end
    clear();
  endfunction

  // Forget every transaction and holder, as after a reset of the home and its neighbours
  function void clear();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_TXN_IDS; i++) reqs[p][i].valid = 0;
      for (int i = 0; i < NUM_TRK_IDS; i++) begin
        ack_expected[p][i] = 0;
        snoops[p][i].valid = 0;
        data_reqs[p][i].valid = 0;
      end
      acks_on_line[p].delete();
      beat1_expected[p] = 0;
    end
    host_holds.delete();
    host_present.delete();
    region_holds.delete();
    owner.delete();
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int w = 0; w < 2; w++) latched[r][w].enable = 0;
      hung[r] = 0;
      drop_stale[r] = 0;
      drop_isolated[r] = 0;
      drop_credit[r] = 0;
    end
    drop_unexpected = 0;
    error_events.delete();
    pending_sources.delete();
    last_grant.delete();
    expected_writer.delete();
  endfunction

  // Take the memory content as the coherent value, after a reset dropped every cache
  function void sync_shadow_to_memory();
    shadow_data   = mem_data;
    shadow_poison = mem_poison;
    pending_rpoison.delete();
    pending_rresp.delete();
    pending_cover.delete();
    maybe_lost.delete();
  endfunction

  function line_data_t shadow_of(cha_line_t line);
    if (shadow_data.exists(line)) return shadow_data[line];
    return initial_line(line);
  endfunction

  function line_poison_t shadow_poison_of(cha_line_t line);
    if (shadow_poison.exists(line)) return shadow_poison[line];
    return '0;
  endfunction

  function void set_window(int unsigned region, int unsigned window, bit enable, cha_line_t base,
                           cha_line_t limit);
    programmed[region][window] = '{enable: enable, base: base, limit: limit};
  endfunction

  function void latch_windows(int unsigned region);
    for (int w = 0; w < 2; w++) latched[region][w] = programmed[region][w];
  endfunction

  function void note_injection(cha_line_t line, line_poison_t words, bit rresp);
    if (rresp) pending_rresp[line] = 1;
    else if (pending_rpoison.exists(line)) pending_rpoison[line] |= words;
    else pending_rpoison[line] = words;
  endfunction

  // A memory read belongs to the next grant of its line, because no other transaction reads
  // memory; completions are no boundary, since one can wait in a response queue while the
  // next transaction on its line starts
  function void clear_pending(cha_line_t line);
    pending_rpoison.delete(line);
    pending_rresp.delete(line);
    pending_cover.delete(line);
  endfunction

  function string port_name(int unsigned port);
    if (port == HOST_PORT) return "host";
    return $sformatf("region %0d", port);
  endfunction

  function void log_event(cha_err_e code, int unsigned port, logic [ADDR_W-1:0] addr,
                          logic [TXN_ID_W-1:0] txn_id, bit any_source = 0, bit any_addr = 0);
    error_events.push_back('{code: code, port: port, addr: addr, txn_id: txn_id, cycle: cycle,
                           any_source: any_source, any_addr: any_addr});
  endfunction

  // A region message dropped at the port: isolated or failed first, then a stale epoch
  function void on_region_drop(int unsigned region, bit isolated, bit is_request,
                               logic [ADDR_W-1:0] addr, logic [TXN_ID_W-1:0] id);
    if (isolated) drop_isolated[region]++;
    else drop_stale[region]++;
    log_event(isolated ? ERR_ISOLATED : ERR_STALE_EPOCH, region, is_request ? addr : '0, id);
  endfunction

  // A region request that passed the gate and the epoch check but found no credit
  function void on_credit_drop(int unsigned region, cha_req_t req);
    drop_credit[region]++;
    log_event(ERR_NO_CREDIT, region, req.addr, req.txn_id);
  endfunction

  // An R beat with an error: the record names the requester whose tracker number is the RID,
  // which the grant on that tracker shows, before or after the beat
  function void on_read_error(cha_err_e code, cha_line_t line, int unsigned rid,
                              longint unsigned ar_cycle);
    if (last_grant.exists(
            rid
        ) && last_grant[rid].line == line && last_grant[rid].cycle >= ar_cycle) begin
      log_event(code, last_grant[rid].port, addr_of(line), last_grant[rid].txn_id);
      return;
    end
    log_event(code, 0, addr_of(line), '0, 1);
    pending_sources.push_back('{event_index: error_events.size() - 1, rid: rid, line: line});
  endfunction

  function void resolve_sources(int unsigned port, cha_dat_t dat, cha_line_t line);
    last_grant[dat.trk_id] = '{port: port, txn_id: dat.txn_id, line: line, cycle: cycle};
    for (int i = pending_sources.size() - 1; i >= 0; i--) begin
      if (pending_sources[i].rid != dat.trk_id || pending_sources[i].line != line) continue;
      error_events[pending_sources[i].event_index].port = port;
      error_events[pending_sources[i].event_index].txn_id = dat.txn_id;
      error_events[pending_sources[i].event_index].any_source = 0;
      pending_sources.delete(i);
    end
  endfunction

  // A B with an error: the writer is known only where the test named it
  function void on_write_error(cha_line_t line);
    if (expected_writer.exists(line)) begin
      log_event(ERR_MEM_BRESP, expected_writer[line].port, addr_of(line),
                expected_writer[line].txn_id);
      expected_writer.delete(line);
    end else begin
      log_event(ERR_MEM_BRESP, 0, addr_of(line), '0, 1);
    end
  endfunction

  function void set_hung(int unsigned region, bit value);
    hung[region] = value;
  endfunction

  // A hung region that still holds or owns the line, or -1
  function int hung_holder(cha_line_t line);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (!hung[r]) continue;
      if (owner_of(line) == r) return r;
      if (region_holds.exists(line) && region_holds[line][r]) return r;
    end
    return -1;
  endfunction

  // The line a failed region held is lost: memory and every later reader see it poisoned
  function void lose_line(cha_line_t line, int unsigned region);
    shadow_data[line]   = shadow_of(line);
    shadow_poison[line] = '1;
    if (owner_of(line) == region) owner[line] = -1;
    set_region_hold(region, line, 0);
    lines_lost++;
  endfunction

  // The region failed: its lines are lost and nothing it was owed or owes is expected
  function void region_failed(int unsigned region, longint unsigned earliest);
    cha_line_t lines[$];
    longint unsigned arrivals[cha_line_t];
    log_event(ERR_TIMEOUT, region, '0, '0);
    foreach (owner[line]) begin
      if (owner[line] != region) continue;
      if (region_holds.exists(line) && region_holds[line][region]) continue;
      maybe_lost[line] = 1;
      owner[line] = -1;
    end
    foreach (region_holds[line]) if (region_holds[line][region]) lines.push_back(line);

    // A writeback or write-partial whose data never completed loses its line too
    for (int t = 0; t < NUM_TRK_IDS; t++) begin
      if (data_reqs[region][t].valid) lines.push_back(data_reqs[region][t].line);
    end
    arrivals = region_data_cycle[region];
    foreach (arrivals[line]) if (arrivals[line] >= earliest) maybe_lost[line] = 1;
    region_data_cycle[region].delete();
    foreach (lines[i]) lose_line(lines[i], region);
    forget_region(region);
  endfunction

  // A reloaded region starts afresh: no request, acknowledge, snoop or data of the old one
  function void forget_region(int unsigned region);
    for (int i = 0; i < NUM_TXN_IDS; i++) reqs[region][i].valid = 0;
    for (int t = 0; t < NUM_TRK_IDS; t++) begin
      ack_expected[region][t] = 0;
      snoops[region][t].valid = 0;
      data_reqs[region][t].valid = 0;
    end
    acks_on_line[region].delete();
    beat1_expected[region] = 0;
  endfunction

  // Error the home must answer with, or ERR_NONE
  function cha_err_e predict_error(int unsigned port, cha_req_t req);
    cha_line_t line;
    bit in_window;
    line = line_of(req.addr);
    if (req.addr[OFFSET_W+:INSTANCE_W] != instance_id) return ERR_INSTANCE;
    if (port == HOST_PORT) begin
      if (!(req.opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_WRITEBACK,
                               OP_EVICT}))
        return ERR_OPCODE;
    end else begin
      if (!(req.opcode inside {OP_WRITEBACK, OP_EVICT, OP_READ_OWN, OP_WRITE_PARTIAL}))
        return ERR_OPCODE;
    end
    if (port != HOST_PORT) begin
      in_window = 0;
      for (int w = 0; w < 2; w++) begin
        if (latched[port][w].enable && line >= latched[port][w].base &&
            line <= latched[port][w].limit)
          in_window = 1;
      end
      if (!in_window) return ERR_WINDOW;
    end
    return ERR_NONE;
  endfunction

  // Error answers come as data for reads and unknown opcodes, as a completion otherwise
  function bit error_answer_is_data(cha_opcode_e opcode);
    return !(opcode inside {OP_CLEAN_UNIQUE, OP_WRITEBACK, OP_EVICT, OP_WRITE_PARTIAL});
  endfunction

  function bit region_holds_any(cha_line_t line, int except_region);
    logic [NUM_REGIONS-1:0] holders;
    if (!region_holds.exists(line)) return 0;
    holders = region_holds[line];
    if (except_region >= 0) holders[except_region] = 1'b0;
    return holders != '0;
  endfunction

  function void set_region_hold(int unsigned region, cha_line_t line, bit value);
    logic [NUM_REGIONS-1:0] holders;
    holders = region_holds.exists(line) ? region_holds[line] : '0;
    holders[region] = value;
    region_holds[line] = holders;
  endfunction

  function int owner_of(cha_line_t line);
    if (owner.exists(line)) return owner[line];
    return -1;
  endfunction

  function bit present_of(cha_line_t line);
    if (host_present.exists(line)) return host_present[line];
    return 0;
  endfunction

  function bit host_holds_of(cha_line_t line);
    if (host_holds.exists(line)) return host_holds[line];
    return 0;
  endfunction

  // Request accepted at a port
  function void on_request(int unsigned port, cha_req_t req);
    int unsigned id;
    id = req.txn_id;
    requests++;
    if (reqs[port][id].valid) begin
      fail($sformatf("%s reused txn_id %0d while outstanding (testbench)", port_name(port), id));
      return;
    end
    reqs[port][id].valid = 1;
    reqs[port][id].opcode = req.opcode;
    reqs[port][id].line = line_of(req.addr);
    reqs[port][id].error = predict_error(port, req);
    reqs[port][id].issue_cycle = cycle;
    if (reqs[port][id].error != ERR_NONE)
      log_event(reqs[port][id].error, port, req.addr, req.txn_id);
    if (reqs[port][id].error != ERR_NONE || req.opcode != OP_EVICT) return;
    // An evicting requester drops its clean copy as it sends the evict
    if (port == HOST_PORT) host_holds[line_of(req.addr)] = 0;
    else set_region_hold(port, line_of(req.addr), 0);
  endfunction

  // Home-to-requester completion or data request
  function void on_rsp_out(int unsigned port, cha_rsp_t rsp);
    int unsigned id;
    cha_line_t line;
    string where;
    bit expect_datareq;
    id = rsp.txn_id;
    if (!reqs[port][id].valid) begin
      fail($sformatf(
           "%s: response %s for txn_id %0d, which has no request outstanding",
           port_name(
               port
           ),
           rsp.opcode.name(),
           id
           ));
      return;
    end
    line = reqs[port][id].line;
    where = $sformatf("%s %s txn_id %0d line 0x%0h", port_name(port), reqs[port][id].opcode.name(),
                      id, line);

    // Error answers
    if (reqs[port][id].error != ERR_NONE) begin
      if (error_answer_is_data(reqs[port][id].opcode))
        fail($sformatf(
             "%s: completion %s where error data was expected (%s)",
             where,
             rsp.opcode.name(),
             reqs[port][id].error.name()
             ));
      else if (rsp.opcode != RSP_COMP || !rsp.error || rsp.grant != GRANT_NONE)
        fail($sformatf(
             "%s: expected RSP_COMP error=1 GRANT_NONE (%s), seen %s error=%0d %s",
             where,
             reqs[port][id].error.name(),
             rsp.opcode.name(),
             rsp.error,
             rsp.grant.name()
             ));
      error_answers++;
      reqs[port][id].valid = 0;
      return;
    end
    if (rsp.error) begin
      fail($sformatf("%s: error answer to a legal request", where));
      reqs[port][id].valid = 0;
      return;
    end

    case (reqs[port][id].opcode)
      OP_CLEAN_UNIQUE: begin
        if (rsp.opcode != RSP_COMP || rsp.grant != GRANT_UNIQUE)
          fail($sformatf(
               "%s: expected RSP_COMP GRANT_UNIQUE, seen %s %s",
               where,
               rsp.opcode.name(),
               rsp.grant.name()
               ));
        else if (!present_of(line))
          fail($sformatf("%s: completion although the host was snooped out; data expected", where));
        if (region_holds_any(line, -1))
          fail($sformatf("%s: granted Unique while a region holds the line", where));
        host_holds[line]   = 1;
        host_present[line] = 1;
        clear_pending(line);
        expect_ack(port, rsp.trk_id, line);
      end
      OP_WRITEBACK: begin
        expect_datareq = (port == HOST_PORT) ? present_of(line) : (owner_of(line) == port);
        if (expect_datareq && rsp.opcode != RSP_COMP_DATAREQ)
          fail($sformatf("%s: expected RSP_COMP_DATAREQ, seen %s", where, rsp.opcode.name()));
        if (!expect_datareq && !(rsp.opcode == RSP_COMP && rsp.grant == GRANT_NONE))
          fail($sformatf(
               "%s: stale writeback expects RSP_COMP GRANT_NONE, seen %s %s",
               where,
               rsp.opcode.name(),
               rsp.grant.name()
               ));
        if (rsp.opcode == RSP_COMP_DATAREQ) open_data_request(port, rsp.trk_id, line, OP_WRITEBACK);
        if (port == HOST_PORT) begin
          host_present[line] = 0;
          host_holds[line]   = 0;
        end else begin
          if (owner_of(line) == port) owner[line] = -1;
          set_region_hold(port, line, 0);
        end
      end
      OP_EVICT: begin
        if (rsp.opcode != RSP_COMP || rsp.grant != GRANT_NONE)
          fail($sformatf(
               "%s: expected RSP_COMP GRANT_NONE, seen %s %s",
               where,
               rsp.opcode.name(),
               rsp.grant.name()
               ));
        if (port == HOST_PORT) host_present[line] = 0;
        else if (owner_of(line) == port) owner[line] = -1;
      end
      OP_WRITE_PARTIAL: begin
        if (hung_holder(line) >= 0) lose_line(line, hung_holder(line));
        if (rsp.opcode != RSP_COMP_DATAREQ)
          fail($sformatf("%s: expected RSP_COMP_DATAREQ, seen %s", where, rsp.opcode.name()));
        if (host_holds_of(line))
          fail($sformatf("%s: data request sent while the host still holds the line", where));
        if (region_holds_any(line, -1))
          fail($sformatf("%s: data request sent while a region still holds the line", where));
        if (rsp.opcode == RSP_COMP_DATAREQ)
          open_data_request(port, rsp.trk_id, line, OP_WRITE_PARTIAL);
        owner[line] = -1;
        host_present[line] = 0;
      end
      default:
      fail($sformatf("%s: completion %s where read data was expected", where, rsp.opcode.name()));
    endcase
    reqs[port][id].valid = 0;
  endfunction

  function void expect_ack(int unsigned port, logic [TXN_ID_W-1:0] trk, cha_line_t line);
    if (ack_expected[port][trk])
      fail($sformatf("%s: tracker %0d granted again before its acknowledge", port_name(port), trk));
    ack_expected[port][trk] = 1;
    ack_line[port][trk] = line;
    if (acks_on_line[port].exists(line)) acks_on_line[port][line]++;
    else acks_on_line[port][line] = 1;
  endfunction

  function void open_data_request(int unsigned port, logic [TXN_ID_W-1:0] trk, cha_line_t line,
                                  cha_opcode_e opcode);
    if (data_reqs[port][trk].valid)
      fail($sformatf(
           "%s: data request on tracker %0d while its previous one is open", port_name(port), trk));
    data_reqs[port][trk] = '{valid: 1, line: line, opcode: opcode, beats: 0, seen: '0};

    // Snoop data of a write-partial or writeback never meets a later memory read
    pending_cover.delete(line);
  endfunction

  // Home-to-requester data beat
  function void on_dat_out(int unsigned port, cha_dat_t dat);
    int unsigned id;
    cha_line_t line;
    string where;
    cha_grant_e want;
    id = dat.txn_id;

    // Beat order on the port
    if (beat1_expected[port]) begin
      if (dat.beat != 1 || dat.txn_id != beat1_txn[port])
        fail($sformatf(
             "%s: beat %0d of txn_id %0d between the beats of txn_id %0d",
             port_name(
                 port
             ),
             dat.beat,
             dat.txn_id,
             beat1_txn[port]
             ));
      beat1_expected[port] = 0;
    end else begin
      if (dat.beat != 0)
        fail($sformatf("%s: beat 1 of txn_id %0d without beat 0", port_name(port), id));
      beat1_expected[port] = 1;
      beat1_txn[port] = dat.txn_id;
    end

    if (!reqs[port][id].valid) begin
      fail($sformatf(
           "%s: data beat for txn_id %0d, which has no request outstanding", port_name(port), id));
      return;
    end
    line = reqs[port][id].line;
    where = $sformatf(
        "%s %s txn_id %0d line 0x%0h beat %0d",
        port_name(
            port
        ),
        reqs[port][id].opcode.name(),
        id,
        line,
        dat.beat
    );
    if (dat.byte_en != '1) fail($sformatf("%s: byte_en not all ones", where));

    // Error data
    if (reqs[port][id].error != ERR_NONE) begin
      if (!error_answer_is_data(reqs[port][id].opcode))
        fail($sformatf(
             "%s: error data where an error completion was expected (%s)",
             where,
             reqs[port][id].error.name()
             ));
      if (!dat.error || dat.poison != '1 || dat.data != '0 || dat.grant != GRANT_NONE)
        fail($sformatf(
             "%s: error data expected (%s) with poison all ones, data zero, GRANT_NONE; seen error=%0d poison=%b grant=%s",
             where,
             reqs[port][id].error.name(),
             dat.error,
             dat.poison,
             dat.grant.name()
             ));
      if (dat.beat == 1) begin
        error_answers++;
        reqs[port][id].valid = 0;
      end
      return;
    end
    if (dat.error) fail($sformatf("%s: error data for a legal request", where));

    // Grant and its holders
    case (reqs[port][id].opcode)
      OP_READ_SHARED: want = GRANT_SHARED;
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE: want = GRANT_UNIQUE;
      OP_READ_OWN: want = GRANT_OWNED;
      default: begin
        fail($sformatf("%s: data beat where a completion was expected", where));
        want = GRANT_NONE;
      end
    endcase
    if (dat.grant != want)
      fail($sformatf("%s: grant %s, expected %s", where, dat.grant.name(), want.name()));
    if (dat.beat == 0) begin
      resolve_sources(port, dat, line);
      if (hung_holder(line) >= 0 && hung_holder(line) != port) lose_line(line, hung_holder(line));
      if (reqs[port][id].opcode == OP_CLEAN_UNIQUE && present_of(line))
        fail($sformatf("%s: data although the host is still present; completion expected", where));
      if (port == HOST_PORT) begin
        if (region_holds_any(line, -1))
          fail($sformatf("%s: host granted the line while a region holds it", where));
        host_holds[line]   = 1;
        host_present[line] = 1;
      end else begin
        if (host_holds_of(line))
          fail($sformatf("%s: region granted the line while the host holds it", where));
        if (region_holds_any(line, port))
          fail($sformatf("%s: region granted the line while another region holds it", where));
        set_region_hold(port, line, 1);
        owner[line] = port;
        host_present[line] = 0;
      end
    end
    check_beat(where, line, dat);
    if (dat.beat == 1) begin
      clear_pending(line);
      grants_checked++;
      expect_ack(port, dat.trk_id, line);
      reqs[port][id].valid = 0;
    end
  endfunction

  // Every byte of a granted beat must be the shadow's, unless its word is poisoned
  function void check_beat(string where, cha_line_t line, cha_dat_t dat);
    line_data_t expected;
    line_poison_t poison;
    line_poison_t allowed;
    int unsigned word;
    logic [63:0] seen_word;
    logic [63:0] want_word;
    if (maybe_lost.exists(line) && dat.poison == '1) begin
      shadow_data[line]   = shadow_of(line);
      shadow_poison[line] = '1;
    end
    expected = shadow_of(line);
    poison   = shadow_poison_of(line);

    // An RRESP error poisons the whole line for the requester
    if (pending_rresp.exists(line)) begin
      if (dat.poison != '1) begin
        words_mismatched++;
        fail($sformatf("%s: poison %b after an RRESP error, expected all ones", where, dat.poison));
      end
      return;
    end

    // RPOISON counts only where memory data filled bytes, so never under full snoop data
    allowed = poison;
    if (pending_rpoison.exists(
            line
        ) && !(pending_cover.exists(
            line
        ) && pending_cover[line] == dat.trk_id))
      allowed |= pending_rpoison[line];
    for (int w = 0; w < BEAT_WORDS; w++) begin
      word = BEAT_WORDS * dat.beat + w;
      seen_word = dat.data[64*w+:64];
      want_word = expected[64*word+:64];
      if (dat.poison[w]) begin
        if (!allowed[word]) begin
          words_mismatched++;
          fail($sformatf("%s: word %0d poisoned, shadow is clean", where, word));
        end
      end else begin
        if (poison[word]) begin
          words_mismatched++;
          fail($sformatf("%s: word %0d delivered without its poison", where, word));
        end else if (seen_word !== want_word) begin
          words_mismatched++;
          fail($sformatf(
               "%s: word %0d is %016h, shadow holds %016h", where, word, seen_word, want_word));
        end
        bytes_checked += 8;
      end
    end
  endfunction

  // Snoop or recall sent by the home
  function void on_snoop(int unsigned port, cha_snp_t snp);
    cha_line_t line;
    string where;
    line  = line_of(snp.addr);
    where = $sformatf("%s: snoop tracker %0d line 0x%0h", port_name(port), snp.trk_id, line);
    if (snp.addr[OFFSET_W-1:0] != '0) fail($sformatf("%s: address offset not zero", where));
    if (port == HOST_PORT && snp.opcode != SNP_INVALIDATE)
      fail($sformatf("%s: opcode %s, expected SNP_INVALIDATE", where, snp.opcode.name()));
    if (port != HOST_PORT && snp.opcode != SNP_RECALL)
      fail($sformatf("%s: opcode %s, expected SNP_RECALL", where, snp.opcode.name()));
    if (snoops[port][snp.trk_id].valid)
      fail($sformatf("%s: tracker already has a snoop open on this port", where));
    for (int t = 0; t < NUM_TRK_IDS; t++) begin
      if (snoops[port][t].valid && snoops[port][t].line == line)
        fail($sformatf("%s: second snoop of the line before the first was answered", where));
    end
    if (acks_on_line[port].exists(line) && acks_on_line[port][line] != 0)
      fail($sformatf("%s: snoop sent before the requester acknowledged its read", where));
    snoops[port][snp.trk_id] = '{
        valid: 1,
        line: line,
        answered: 0,
        with_data: 0,
        beats: 0,
        full_beats: 0,
        seen: '0
    };
    if (port == HOST_PORT) host_present[line] = 0;
    else if (owner_of(line) == port) owner[line] = -1;
  endfunction

  // Messages a test sends on purpose with nothing expecting them; the home drops them
  int unsigned unexpected_allowed;
  longint unsigned unexpected_seen;

  function bit take_unexpected(string what, cha_err_e code, int unsigned port,
                               logic [TXN_ID_W-1:0] trk);
    string open_what;
    drop_unexpected++;

    // The record carries the line of the transaction on the tracker; with nothing open at any
    // port every tracker is free and the address is 0
    log_event(code, port, '0, trk, 0, code == ERR_UNEXP_RSP && trk < NUM_TRACKERS && open_items(
              open_what) != 0);
    if (unexpected_allowed == 0) begin
      fail($sformatf("%s (testbench)", what));
      return 0;
    end
    unexpected_allowed--;
    unexpected_seen++;
    return 1;
  endfunction

  // Requester-to-home answer
  function void on_rsp_in(int unsigned port, cha_rsp_t rsp);
    int unsigned trk;
    trk = rsp.trk_id;
    case (rsp.opcode)
      RSP_ACK: begin
        if (!ack_expected[port][trk]) begin
          void'(take_unexpected(
              $sformatf(
                  "%s: acknowledge for tracker %0d that granted nothing", port_name(port), trk
              ),
              ERR_UNEXP_RSP,
              port,
              rsp.trk_id
          ));
          return;
        end
        ack_expected[port][trk] = 0;
        acks_on_line[port][ack_line[port][trk]]--;
      end
      RSP_SNP_ACK, RSP_SNP_ACK_DATA: begin
        if (!snoops[port][trk].valid || snoops[port][trk].answered) begin
          void'(take_unexpected(
              $sformatf(
                  "%s: snoop answer for tracker %0d with no snoop open", port_name(port), trk
              ),
              ERR_UNEXP_RSP,
              port,
              rsp.trk_id
          ));
          return;
        end
        snoops[port][trk].answered  = 1;
        snoops[port][trk].with_data = (rsp.opcode == RSP_SNP_ACK_DATA);
        if (port == HOST_PORT) host_holds[snoops[port][trk].line] = 0;
        else set_region_hold(port, snoops[port][trk].line, 0);
        close_snoop(port, trk);
      end
      default:
      void'(take_unexpected(
          $sformatf(
              "%s: requester sent response %s", port_name(port), rsp.opcode.name()
          ),
          ERR_UNEXP_RSP,
          port,
          rsp.trk_id
      ));
    endcase
  endfunction

  function void close_snoop(int unsigned port, int unsigned trk);
    if (!snoops[port][trk].answered) return;
    if (snoops[port][trk].with_data && snoops[port][trk].beats < BEATS) return;
    if (!snoops[port][trk].with_data && snoops[port][trk].beats != 0)
      fail($sformatf("%s: snoop data sent with a dataless answer (testbench)", port_name(port)));
    if (snoops[port][trk].full_beats == BEATS) pending_cover[snoops[port][trk].line] = trk;
    snoops[port][trk].valid = 0;
  endfunction

  // Dirty data leaving a requester is the new coherent value of its bytes
  function void write_shadow(cha_line_t line, cha_dat_t dat);
    line_data_t   data;
    line_poison_t poison;
    line_mask_t   mask;
    line_data_t   beat_data;
    data = shadow_of(line);
    poison = shadow_poison_of(line);
    mask = '0;
    mask[BEAT_BYTES*dat.beat+:BEAT_BYTES] = dat.byte_en;
    beat_data = '0;
    beat_data[DATA_W*dat.beat+:DATA_W] = dat.data;
    data = merge_bytes(data, beat_data, mask);
    for (int w = 0; w < BEAT_WORDS; w++) begin
      poison[BEAT_WORDS*dat.beat+w] =
          poison_word(poison[BEAT_WORDS*dat.beat+w], dat.poison[w], dat.byte_en[8*w+:8]);
    end
    shadow_data[line]   = data;
    shadow_poison[line] = poison;
    maybe_lost.delete(line);
    shadow_writes++;
  endfunction

  function void on_dat_in(int unsigned port, cha_dat_t dat);
    int unsigned trk;
    trk = dat.trk_id;
    if (port != HOST_PORT) begin
      if (snoops[port][trk].valid) region_data_cycle[port][snoops[port][trk].line] = cycle;
      else if (data_reqs[port][trk].valid)
        region_data_cycle[port][data_reqs[port][trk].line] = cycle;
    end
    // A beat whose number already arrived on the tracker changes nothing
    if ((snoops[port][trk].valid && snoops[port][trk].seen[dat.beat]) ||
        (!snoops[port][trk].valid && data_reqs[port][trk].valid &&
         data_reqs[port][trk].seen[dat.beat])) begin
      void'(take_unexpected(
          $sformatf(
              "%s: second beat %0d for tracker %0d", port_name(port), dat.beat, trk
          ),
          ERR_UNEXP_DATA,
          port,
          dat.trk_id
      ));
      return;
    end
    if (snoops[port][trk].valid && (!snoops[port][trk].answered || snoops[port][trk].with_data)) begin
      snoops[port][trk].seen[dat.beat] = 1'b1;
      write_shadow(snoops[port][trk].line, dat);
      snoops[port][trk].beats++;
      if (dat.byte_en == '1) snoops[port][trk].full_beats++;
      close_snoop(port, trk);
    end else if (data_reqs[port][trk].valid) begin
      data_reqs[port][trk].seen[dat.beat] = 1'b1;
      write_shadow(data_reqs[port][trk].line, dat);
      data_reqs[port][trk].beats++;
      if (data_reqs[port][trk].beats == BEATS) data_reqs[port][trk].valid = 0;
    end else begin
      void'(take_unexpected(
          $sformatf(
              "%s: data beat for tracker %0d with nothing open", port_name(port), trk
          ),
          ERR_UNEXP_DATA,
          port,
          dat.trk_id
      ));
    end
  endfunction

  // Everything owed must have been answered
  function int unsigned open_items(output string what);
    int unsigned count;
    count = 0;
    what  = "";
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_TXN_IDS; i++) begin
        if (reqs[p][i].valid) begin
          if (count == 0)
            what = $sformatf(
                "%s %s txn_id %0d line 0x%0h unanswered",
                port_name(
                    p
                ),
                reqs[p][i].opcode.name(),
                i,
                reqs[p][i].line
            );
          count++;
        end
      end
      for (int t = 0; t < NUM_TRK_IDS; t++) begin
        if (ack_expected[p][t] || snoops[p][t].valid || data_reqs[p][t].valid) begin
          if (count == 0) what = $sformatf("%s tracker %0d has a message open", port_name(p), t);
          count++;
        end
      end
    end
    return count;
  endfunction

  // Memory after a flush must equal the shadow on every line either has touched
  function int unsigned compare_memory(output string what);
    int unsigned mismatches;
    cha_line_t lines[$];
    line_data_t mem;
    line_data_t want;
    line_poison_t mem_p;
    line_poison_t want_p;
    mismatches = 0;
    what = "";
    foreach (shadow_data[line]) lines.push_back(line);
    foreach (mem_data[line]) if (!shadow_data.exists(line)) lines.push_back(line);
    foreach (lines[i]) begin
      mem = mem_read_data(lines[i]);
      mem_p = mem_read_poison(lines[i]);
      want = shadow_of(lines[i]);
      want_p = shadow_poison_of(lines[i]);
      if (maybe_lost.exists(lines[i]) && mem_p == '1) want_p = '1;
      for (int w = 0; w < LINE_WORDS; w++) begin
        if (mem_p[w] != want_p[w] || (!want_p[w] && mem[64*w+:64] !== want[64*w+:64])) begin
          if (mismatches == 0)
            what = $sformatf(
                "line 0x%0h word %0d: memory %016h poison %0d, shadow %016h poison %0d",
                lines[i],
                w,
                mem[64*w+:64],
                mem_p[w],
                want[64*w+:64],
                want_p[w]
            );
          mismatches++;
        end
      end
    end
    return mismatches;
  endfunction

endclass
