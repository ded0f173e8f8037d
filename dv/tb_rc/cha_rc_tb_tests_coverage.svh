// Region cache tests for coverage holes

  // Victim requests held back from a home's model
  bit victim_hold[RC_HOMES];
  cha_req_t held_victims[RC_HOMES][$];
  int unsigned held_trackers[RC_HOMES][$];

  // Serve a home's request FIFO by hand: read-owns go to the model, writebacks and evicts are kept
  // here so the test can answer them late or with an error. Runs on the falling edge, between the
  // model's steps, so the model never takes a victim itself.
  task automatic serve_with_victims_held(int unsigned home);
    victim_hold[home] = 1;
    homes[home].fifo_hold = 1;
    while (victim_hold[home]) begin
      @(negedge clk);
      if (homes[home].failed || homes[home].fifo.size() == 0) continue;
      if (homes[home].fifo[0].opcode == OP_READ_OWN) begin
        if (homes[home].fifo_arrival[0] < cycle) void'(homes[home].take_request());
      end else begin
        int trk;
        trk = homes[home].take_trk();
        if (trk < 0) continue;
        held_victims[home].push_back(homes[home].fifo.pop_front());
        void'(homes[home].fifo_arrival.pop_front());
        held_trackers[home].push_back(trk);
        homes[home].return_pulses_owed++;
      end
    end
    homes[home].fifo_hold = 0;
  endtask

  function automatic cha_line_t line_of_req(cha_req_t req);
    return req.addr[ADDR_W-1:OFFSET_W];
  endfunction

  // Answer one held victim with an error completion
  function automatic void refuse_held_victim(int unsigned home, int unsigned index);
    homes[home].send_error(held_victims[home][index], held_trackers[home][index]);
    homes[home].free_trk(held_trackers[home][index]);
  endfunction

  // Messages that a home should never send, queued on its model's channels
  function automatic void inject_response(int unsigned home, cha_rsp_op_e opcode,
                                          logic [TXN_ID_W-1:0] txn_id);
    home_rsp_item_t item;
    item.msg = '0;
    item.msg.opcode = opcode;
    item.msg.txn_id = txn_id;
    item.msg.trk_id = TXN_ID_W'(NUM_TRACKERS - 1);
    item.msg.grant = GRANT_NONE;
    item.txn = null;
    homes[home].rsp_q.push_back(item);
  endfunction

  function automatic void inject_beat(int unsigned home, logic [TXN_ID_W-1:0] txn_id, bit beat);
    home_dat_item_t item;
    item.msg = '0;
    item.msg.txn_id = txn_id;
    item.msg.trk_id = TXN_ID_W'(NUM_TRACKERS - 1);
    item.msg.beat = BEAT_W'(beat);
    item.msg.grant = GRANT_OWNED;
    item.msg.byte_en = '1;
    item.msg.data = agent.rng.beat();
    item.txn = null;
    homes[home].dat_q.push_back(item);
  endfunction

  // Pop the head record and compare it; a line of 0 means the record carries none
  task automatic expect_record(cha_rc_err_e code, int unsigned home, cha_line_t line,
                               logic [TXN_ID_W-1:0] id, string what);
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    apb.read(RC_REG_ERRLOG_INFO, info);
    apb.read(RC_REG_ERRLOG_ADDR_LO, addr_lo);
    apb.read(RC_REG_ERRLOG_ADDR_HI, addr_hi);
    if (info[31] !== 1'b1 || info[27:24] !== code || int'(info[17:16]) !== home % 4 || info[7:0] !== id
        || {addr_hi[15:0], addr_lo} !== ((line == '0) ? '0 : addr_of(line)))
      fail($sformatf("%s: ERRLOG_INFO 0x%08h address 0x%04h%08h, expected code %0d home %0d id 0x%02h address 0x%012h",
                     what, info, addr_hi[15:0], addr_lo, code, home, id,
                     (line == '0) ? '0 : addr_of(line)));
    apb.write(RC_REG_ERRLOG_POP, 0);
  endtask

  // Pop one record for each line, in any order
  task automatic expect_records(cha_rc_err_e code, int unsigned home, cha_line_t lines[$],
                                logic [TXN_ID_W-1:0] ids[$], string what);
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    bit found[$];
    foreach (lines[i]) found.push_back(0);
    foreach (lines[n]) begin
      int match = -1;
      apb.read(RC_REG_ERRLOG_INFO, info);
      apb.read(RC_REG_ERRLOG_ADDR_LO, addr_lo);
      apb.read(RC_REG_ERRLOG_ADDR_HI, addr_hi);
      foreach (lines[i])
        if (!found[i] && match < 0 && {addr_hi[15:0], addr_lo} === addr_of(lines[i]) && info[7:0] === ids[i])
          match = i;
      if (info[31] !== 1'b1 || info[27:24] !== code || int'(info[17:16]) !== home % 4 || match < 0)
        fail($sformatf("%s: record %0d is ERRLOG_INFO 0x%08h address 0x%04h%08h, expected code %0d home %0d and one of the %0d lines",
                       what, n, info, addr_hi[15:0], addr_lo, code, home, lines.size()));
      else found[match] = 1;
      apb.write(RC_REG_ERRLOG_POP, 0);
    end
  endtask

  task automatic read_log_counts(output int unsigned held, output int unsigned lost);
    logic [APB_DATA_W-1:0] status;
    apb.read(RC_REG_ERRLOG_STATUS, status);
    held = status[3:0];
    lost = status[31:16];
  endtask

  task automatic wait_homes_idle(int unsigned limit);
    for (int unsigned i = 0; i < limit; i++) begin
      bit busy = 0;
      for (int h = 0; h < RC_HOMES; h++)
        if (homes[h].rsp_q.size() != 0 || homes[h].dat_q.size() != 0) busy = 1;
      if (!busy) break;
      @(posedge clk);
    end
    wait_cycles(10);
  endtask

  // Unexpected responses and data beats at the port and at both tables, records lost at the
  // port and in a full log, the lost count at its limit, and unaligned register addresses
  task automatic test_cov_unexpected();
    cha_line_t lines[$];
    logic [APB_DATA_W-1:0] hits;
    logic [APB_DATA_W-1:0] misses;
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] timeout;
    bit slverr;
    int unsigned held;
    int unsigned lost;
    int unsigned lost_before;
    int unsigned flood;
    start(1.0);
    add_lines(lines, 8, 150);
    warm(lines, 0);
    foreach (lines[i]) if (i % 2) send(ACC_STORE, lines[i], 1);
    drain(3000, "dirty half");
    read_counter(COUNTER_HITS, hits);
    read_counter(COUNTER_MISSES, misses);

    // One message of each kind, one home after another
    note("unexpected messages, one at a time");
    inject_response(0, RSP_ACK, 8'h21);
    wait_homes_idle(200);
    expect_record(RC_ERR_UNEXP_RSP, 0, '0, 8'h21, "acknowledge sent by a home");
    inject_response(1 % RC_HOMES, RSP_COMP, 8'h03);
    wait_homes_idle(200);
    expect_record(RC_ERR_UNEXP_RSP, 1 % RC_HOMES, '0, 8'h03, "completion for the miss table");
    inject_beat(3 % RC_HOMES, 8'h81, 0);
    wait_homes_idle(200);
    expect_record(RC_ERR_UNEXP_DATA, 3 % RC_HOMES, '0, 8'h81, "data beat for the writeback table");
    inject_beat(0, 8'h01, 1);
    wait_homes_idle(200);
    expect_record(RC_ERR_UNEXP_DATA, 0, '0, 8'h01, "data beat for a free miss entry");
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "log after the single messages");
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h1, 32'h7, "record interrupt");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_ERROR_ANSWERS, 0, '1, "ERROR_ANSWERS");

    // Nothing else changed: every warm line still hits with its data
    foreach (lines[i]) begin
      send(ACC_LOAD, lines[i], 0);
      send(ACC_LOAD, lines[i], 1);
    end
    drain(3000, "loads after the unexpected messages");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_HITS, hits + 2 * lines.size(), '1, "HITS");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_MISSES, misses, '1, "MISSES");
    if (scoreboard.error_responses != 0) fail("an unexpected message ended a request with an error");

    // A response and a data beat every cycle at one port: the port sends one record a cycle,
    // so each record is either logged or counted lost
    note("unexpected responses and beats together at one port");
    apb.write(RC_REG_IRQ_STATUS, 32'h3);
    for (int i = 0; i < 3; i++) begin
      inject_response(1 % RC_HOMES, RSP_SNP_ACK, 8'(8'h40 + i));
      inject_beat(1 % RC_HOMES, 8'(8'hc0 + i), 0);
    end
    wait_homes_idle(200);
    read_log_counts(held, lost);
    note($sformatf("%0d records logged and %0d lost of 6", held, lost));
    if (held + lost != 6) fail($sformatf("%0d logged and %0d lost records for 6 unexpected messages", held, lost));
    if (held == 6) fail("six records of two sources at one port in three cycles, none lost");
    if (lost != 0) apb.expect_read(RC_REG_IRQ_STATUS, 32'h2, 32'h2, "lost record interrupt");

    // A full log counts every further record as lost
    note("records into a full log");
    for (int i = 0; i < RC_LOG_DEPTH + 2; i++) inject_response(2 % RC_HOMES, RSP_SNP_ACK_DATA, 8'(i));
    wait_homes_idle(200);
    read_log_counts(held, lost_before);
    if (held != RC_LOG_DEPTH) fail($sformatf("log holds %0d records, expected it full", held));
    for (int i = 0; i < 50; i++) inject_response(3 % RC_HOMES, RSP_ACK, 8'(i));
    wait_homes_idle(300);
    read_log_counts(held, lost);
    if (lost != lost_before + 50)
      fail($sformatf("lost count went from %0d to %0d with 50 records into a full log", lost_before, lost));

    // Every port at once, until the lost count saturates
    flood = 32'hffff / RC_HOMES + 16;
    note($sformatf("%0d unexpected responses at each port", flood));
    for (int h = 0; h < RC_HOMES; h++)
      for (int i = 0; i < flood; i++) inject_response(h, RSP_ACK, 8'(i));
    wait_homes_idle(flood + 2000);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 32'hffff_0000 | RC_LOG_DEPTH, '1, "lost count at its limit");
    for (int i = 0; i < RC_LOG_DEPTH; i++) apb.write(RC_REG_ERRLOG_POP, 0);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 32'hffff_0000, '1, "log emptied, lost count kept");

    // Unaligned offsets are unmapped: PSLVERR, and a write changes nothing
    note("unaligned register offsets");
    apb.read(RC_REG_MISS_TIMEOUT, timeout);
    for (int offset = 1; offset < 4; offset++) begin
      apb.transfer(0, RC_REG_MISS_TIMEOUT + APB_ADDR_W'(offset), '0, '0, rdata, slverr);
      if (!slverr) fail($sformatf("no PSLVERR on a read of unaligned offset 0x%03h", RC_REG_MISS_TIMEOUT + offset));
      apb.transfer(1, RC_REG_MISS_TIMEOUT + APB_ADDR_W'(offset), 32'h5, '1, rdata, slverr);
      if (!slverr) fail($sformatf("no PSLVERR on a write of unaligned offset 0x%03h", RC_REG_MISS_TIMEOUT + offset));
    end
    apb.expect_read(RC_REG_MISS_TIMEOUT, timeout, '1, "MISS_TIMEOUT after unaligned writes");
    foreach (lines[i]) send(ACC_LOAD, lines[i], i % 2);
    drain(3000, "loads after the flood");
  endtask

  // A completion for a writeback entry that has freed: logged with line 0, nothing else changes
  task automatic test_cov_unexpected_wb_rsp();
    cha_line_t lines[$];
    cha_line_t victim;
    logic [TXN_ID_W-1:0] txn_id;
    logic [APB_DATA_W-1:0] valid_lines;
    cha_rc_home_txn writeback;
    cha_rc_home_line victim_record;
    int unsigned home;
    home = 2 % RC_HOMES;
    start(1.0);
    fork
      serve_with_victims_held(home);
    join_none
    add_set_lines(lines, home, 20, RC_WAYS + 1, 170);
    warm(lines, 1);
    for (int i = 0; i < 2000 && held_victims[home].size() == 0; i++) @(posedge clk);
    if (held_victims[home].size() != 1) fail($sformatf("%0d victims, expected one", held_victims[home].size()));
    victim = line_of_req(held_victims[home][0]);
    txn_id = held_victims[home][0].txn_id;
    victim_hold[home] = 0;
    wait_cycles(2);

    // Complete the writeback as the home would, then name its freed entry again
    writeback = new();
    writeback.kind = HOME_WRITEBACK;
    writeback.state = HOME_QUEUED;
    writeback.line = victim;
    writeback.txn_id = txn_id;
    writeback.trk = held_trackers[home][0];
    victim_record = homes[home].line_record(victim);
    victim_record.txns.push_back(writeback);
    held_victims[home].delete();
    held_trackers[home].delete();
    settle_homes(3000);
    apb.read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * home), valid_lines);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "log before the stale completion");
    inject_response(home, RSP_COMP, txn_id);
    wait_homes_idle(200);
    note($sformatf("completion for freed writeback entry 0x%02h of line 0x%0h", txn_id, victim));
    expect_record(RC_ERR_UNEXP_RSP, home, '0, txn_id, "completion for a freed writeback entry");
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * home), valid_lines, '1, "LINES_VALID");
    foreach (lines[i]) send(ACC_LOAD, lines[i], i % 2);
    drain(3000, "loads after the stale completion");
  endtask

  // Writeback and evict entries past their timeout, refused by error completions, and ended by
  // an abort while their requests wait at the home
  task automatic test_cov_victim_errors();
    cha_line_t dirty_set[$];
    cha_line_t clean_set[$];
    cha_line_t abort_set[$];
    cha_line_t fresh[$];
    cha_line_t victim_lines[$];
    logic [TXN_ID_W-1:0] victim_ids[$];
    logic [APB_DATA_W-1:0] counts_before[RC_COUNTERS];
    logic [APB_DATA_W-1:0] status;
    int unsigned expected_victims;
    int unsigned writebacks;
    int unsigned held;
    int unsigned lost;
    start(1.0);
    homes[0].grant_min = 20;
    homes[0].grant_max = 20;
    add_set_lines(dirty_set, 0, 40, RC_WAYS, 300);
    add_set_lines(clean_set, 0, 41, RC_WAYS, 320);
    add_set_lines(abort_set, 0, 42, RC_WAYS, 340);
    warm(dirty_set, 1);
    warm(clean_set, 0);
    for (int i = 0; i < RC_COUNTERS; i++) read_counter(i, counts_before[i]);
    apb.write(RC_REG_MISS_TIMEOUT, 100);
    apb.write(RC_REG_IRQ_ENABLE, 32'h4);

    // Two fills in each set send two writebacks and two evicts, which the home holds
    fork
      serve_with_victims_held(0);
    join_none
    add_set_lines(fresh, 0, 40, 2, 360);
    add_set_lines(fresh, 0, 41, 2, 380);
    foreach (fresh[i]) send(ACC_LOAD, fresh[i], 0);
    drain(3000, "fills with victims held");
    expected_victims = 4;
    writebacks = 0;
    for (int i = 0; i < 2000 && held_victims[0].size() < expected_victims; i++) @(posedge clk);
    if (held_victims[0].size() != expected_victims)
      fail($sformatf("%0d victims reached the home, expected %0d", held_victims[0].size(), expected_victims));
    for (int i = 0; i < held_victims[0].size(); i++) begin
      victim_lines.push_back(line_of_req(held_victims[0][i]));
      victim_ids.push_back(held_victims[0][i].txn_id);
      if (!held_victims[0][i].txn_id[RC_TXN_TABLE_BIT])
        fail($sformatf("victim request txn_id 0x%02h does not name the writeback table", held_victims[0][i].txn_id));
      if (held_victims[0][i].opcode == OP_WRITEBACK) writebacks++;
    end
    if (writebacks != 2) fail($sformatf("%0d writebacks among the four victims, expected 2", writebacks));

    // Each is reported once between one and two periods, and kept
    wait_cycles(400);
    apb.expect_read(RC_REG_ERRLOG_STATUS, expected_victims, '1, "writeback timeouts");
    expect_records(RC_ERR_WB_TIMEOUT, 0, victim_lines, victim_ids, "writeback entry timeout");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_TIMEOUTS, counts_before[COUNTER_TIMEOUTS] + expected_victims, '1,
                    "TIMEOUTS");
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h4, 32'h4, "timeout interrupt");
    if (!irq) fail("irq_o low with the timeout interrupt enabled");
    wait_cycles(300);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "no second report of a timed-out entry");

    // Refused: the entries free and the data of a refused writeback is lost
    apb.write(RC_REG_MISS_TIMEOUT, 0);
    for (int i = 0; i < held_victims[0].size(); i++) refuse_held_victim(0, i);
    held_victims[0].delete();
    held_trackers[0].delete();
    wait_cycles(40);
    expect_records(RC_ERR_ANSWER, 0, victim_lines, victim_ids, "refused victim");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_ERROR_ANSWERS,
                    counts_before[COUNTER_ERROR_ANSWERS] + expected_victims, '1, "ERROR_ANSWERS");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_WRITEBACKS, counts_before[COUNTER_WRITEBACKS] + 2, '1, "WRITEBACKS");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_EVICTS, counts_before[COUNTER_EVICTS] + 2, '1, "EVICTS");
    foreach (victim_lines[i]) begin
      ref_model.reload_from_memory(victim_lines[i]);
      homes[0].set_owner(victim_lines[i], 0);
    end
    foreach (victim_lines[i]) begin
      send(ACC_LOAD, victim_lines[i], 0);
      send(ACC_LOAD, victim_lines[i], 1);
    end
    drain(3000, "refused victims fetched again");
    if (scoreboard.error_responses != 0) fail("a refused victim gave an accelerator request an error");

    // Abort with writeback entries waiting at the home: the four victims of the fetches above
    // and two of a third set
    note("abort with writebacks outstanding");
    warm(abort_set, 1);
    fresh.delete();
    add_set_lines(fresh, 0, 42, 2, 400);
    foreach (fresh[i]) send(ACC_LOAD, fresh[i], 1);
    drain(3000, "fills before the abort");
    for (int i = 0; i < 2000 && held_victims[0].size() < 6; i++) @(posedge clk);
    if (held_victims[0].size() != 6)
      fail($sformatf("%0d victims held before the abort, expected 6", held_victims[0].size()));
    apb.write(RC_REG_IRQ_STATUS, 32'hff);
    apb.write(RC_REG_IRQ_ENABLE, 32'h10);
    scoreboard.abort_home(0);
    apb.write(RC_REG_HOME_CMD, 32'h1);
    wait_cycles(20);
    apb.expect_read(RC_REG_HOME_STATUS, 0, 32'h1, "ABORT_BUSY with no request waiting");
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h10, 32'h10, "abort done interrupt");
    apb.expect_read(RC_REG_LINES_VALID, 0, '1, "LINES_VALID0 after the abort");
    read_log_counts(held, lost);
    if (held != 1) fail($sformatf("%0d records after the abort, expected one", held));
    expect_record(RC_ERR_ABORT, 0, '0, '0, "abort of a home with writebacks");

    // The held requests are never answered; the home comes back with a new epoch
    victim_hold[0] = 0;
    wait_cycles(2);
    held_victims[0].delete();
    held_trackers[0].delete();
    homes[0].enable();
    wait_cycles(REGION_CREDITS + 8);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "no record from the new epoch");
    foreach (abort_set[i]) send(ACC_LOAD, abort_set[i], i % 2);
    foreach (fresh[i]) send(ACC_LOAD, fresh[i], 0);
    foreach (dirty_set[i]) send(ACC_LOAD, dirty_set[i], 0);
    drain(5000, "lines of the aborted home fetched again");
    read_status(status);
    if (!(status & STATUS_PORT_READY)) fail($sformatf("FAB_STATUS 0x%08h: port closed after the abort", status));
  endtask

  // Recalls right after every acknowledge while fills of every home arrive together, so a recall
  // meets its line's fill still waiting for the pipeline
  task automatic test_cov_recall_ready_fill();
    cha_line_t burst[$];
    start(1.0);
    for (int round = 0; round < 4; round++) begin
      burst.delete();
      for (int h = 0; h < RC_HOMES; h++) begin
        homes[h].grant_min = 60;
        homes[h].grant_max = 60;
        homes[h].recall_after_ack = round;
      end
      add_lines(burst, RC_MISS, 3000 + 100 * round);
      foreach (burst[i]) begin
        if (i % 2) send(ACC_STORE, burst[i], i % 4 == 1, 32'h00ff_ff00);
        send(ACC_LOAD, burst[i], 0);
        send(ACC_LOAD, burst[i], 1);
      end
      drain(8000, $sformatf("fill burst, recalls %0d cycles after the acknowledge", round));
      settle_homes(4000);
    end
    for (int h = 0; h < RC_HOMES; h++) homes[h].recall_after_ack = -1;
    foreach (burst[i]) send(ACC_LOAD, burst[i], 1);
    drain(4000, "lines fetched again after their recalls");
  endtask

  // Acknowledges held up by a home that rarely takes responses, so fills finish first
  task automatic test_cov_ack_after_fill();
    cha_line_t lines[$];
    start(1.0);
    for (int h = 0; h < RC_HOMES; h++) homes[h].in_ready_per_mille = 120;
    add_lines(lines, 24, 500);
    foreach (lines[i]) begin
      send((i % 3 == 0) ? ACC_STORE : ACC_LOAD, lines[i], i % 2);
      if (i % 4 == 0) send(ACC_LOAD, lines[i], 0);
    end
    drain(8000, "fills ahead of their acknowledges");
    settle_homes(4000);
    for (int h = 0; h < RC_HOMES; h++) homes[h].in_ready_per_mille = 1000;
    for (int h = 0; h < RC_HOMES; h++)
      if (homes[h].acks != homes[h].grants)
        fail($sformatf("home %0d: %0d grants, %0d acknowledges", h, homes[h].grants, homes[h].acks));
    recall_everything(4000);
    foreach (lines[i]) send(ACC_LOAD, lines[i], 0);
    drain(4000, "lines after their recalls");
  endtask

  // Abort of a home whose acknowledges wait at its port after their fills have completed
  task automatic test_cov_abort_acks_waiting();
    cha_line_t lines[$];
    logic [APB_DATA_W-1:0] status;
    int unsigned home;
    int unsigned held;
    int unsigned lost;
    home = 1 % RC_HOMES;
    start(1.0);
    homes[home].in_ready_per_mille = 0;
    add_set_lines(lines, home, 25, 1, 810);
    add_set_lines(lines, home, 26, 1, 820);
    add_set_lines(lines, home, 27, 1, 830);
    add_set_lines(lines, home, 28, 1, 840);
    foreach (lines[i]) send(ACC_LOAD, lines[i], i % 2);
    drain(3000, "fills with their acknowledges held");
    wait_cycles(20);
    if (homes[home].acks != 0) fail($sformatf("home %0d took %0d acknowledges while not ready", home, homes[home].acks));
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * home), lines.size(), '1, "lines filled before their acknowledges");

    // Abort: the filled entries end without an error response and without their acknowledges.
    // The home takes responses again as the abort lands, so the acknowledge already in the
    // port's register leaves within the checker's grace after the abort.
    scoreboard.abort_home(home);
    fork
      apb.write(RC_REG_HOME_CMD, 32'h1 << home);
      begin
        wait_cycles(3);
        homes[home].in_ready_per_mille = 1000;
      end
    join
    wait_cycles(10);
    if (homes[home].acks >= lines.size())
      fail($sformatf("all %0d acknowledges left, so no filled entry was waiting at the abort", homes[home].acks));
    note($sformatf("%0d of %0d acknowledges left around the abort", homes[home].acks, lines.size()));
    apb.expect_read(RC_REG_HOME_STATUS, 0, 32'h1 << home, "ABORT_BUSY with no request waiting");
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * home), 0, '1, "lines after the abort");
    read_log_counts(held, lost);
    if (held != 1) fail($sformatf("%0d records after the abort, expected one RC_ERR_ABORT", held));
    else expect_record(RC_ERR_ABORT, home, '0, '0, "abort that ended filled entries");
    if (scoreboard.error_responses != 0) fail("an abort after the fills gave an error response");
    wait_cycles(20);
    if (homes[home].acks > 2)
      fail($sformatf("%0d acknowledges left after the abort ended their entries", homes[home].acks));
    homes[home].enable();
    wait_cycles(REGION_CREDITS + 8);
    foreach (lines[i]) begin
      send(ACC_LOAD, lines[i], 0);
      send(ACC_STORE, lines[i], 1, 32'h00ff_ff00);
      send(ACC_LOAD, lines[i], 1);
    end
    drain(3000, "lines fetched again after the abort");
    read_status(status);
    if (!(status & STATUS_PORT_READY)) fail($sformatf("FAB_STATUS 0x%08h: port closed after the abort", status));
  endtask

  // Abort of a failed home with misses waiting: the abort ends entries, so it is logged
  task automatic test_cov_abort_miss_record();
    cha_line_t waiting[$];
    int unsigned home;
    int unsigned held;
    int unsigned lost;
    home = 3 % RC_HOMES;
    start(1.0);
    homes[home].fail_now();
    wait_cycles(2);
    add_set_lines(waiting, home, 30, 3, 860);
    foreach (waiting[i]) send(ACC_LOAD, waiting[i], 0);
    wait_cycles(200);
    if (scoreboard.outstanding_of_home(home) != waiting.size())
      fail($sformatf("%0d requests wait on the failed home, expected %0d", scoreboard.outstanding_of_home(home),
                     waiting.size()));
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "log before the abort");
    scoreboard.abort_home(home);
    apb.write(RC_REG_HOME_CMD, 32'h1 << home);
    drain(2000, "misses ended by the abort");
    if (scoreboard.error_responses != waiting.size())
      fail($sformatf("%0d error responses, expected %0d", scoreboard.error_responses, waiting.size()));
    read_log_counts(held, lost);
    note($sformatf("%0d records after an abort that ended %0d miss entries", held, waiting.size()));
    if (held != 1) fail($sformatf("%0d records after the abort, expected one RC_ERR_ABORT", held));
    else expect_record(RC_ERR_ABORT, home, '0, '0, "abort that ended miss entries");
    homes[home].enable();
    wait_cycles(REGION_CREDITS + 8);
    foreach (waiting[i]) send(ACC_LOAD, waiting[i], 1);
    drain(3000, "lines of the aborted home");
  endtask

  // Requests to one line keep arriving while its waiters replay after the fill
  task automatic test_cov_join_replay();
    cha_line_t line;
    start(1.0);
    agent.ready_per_mille = 1000;
    for (int delay = 0; delay < 24; delay++) begin
      line = make_line(delay % RC_HOMES, 60 + delay / RC_HOMES, 700 + delay);
      homes[delay % RC_HOMES].grant_min = 30;
      homes[delay % RC_HOMES].grant_max = 30;
      for (int i = 0; i < 4; i++)
        send((i == 1) ? ACC_STORE : ACC_LOAD, line, i % 2, 32'hf0f0_0ff0);
      wait_cycles(20 + delay);
      for (int i = 0; i < 8; i++)
        send((i % 3 == 2) ? ACC_STORE : ACC_LOAD, line, i % 2, 32'h0000_ffff << (i % 4));
      drain(3000, $sformatf("joins %0d cycles after the first misses", 20 + delay));
    end

    // Two stores wait, so the fill leaves one replay, and new requests arrive around the fill
    for (int delay = 0; delay < 32; delay++) begin
      line = make_line(delay % RC_HOMES, 70 + delay / RC_HOMES, 800 + delay);
      homes[delay % RC_HOMES].grant_min = 30;
      homes[delay % RC_HOMES].grant_max = 30;
      send(ACC_STORE, line, 0, 32'h0000_00ff);
      send(ACC_STORE, line, 1, 32'hff00_0000);
      wait_cycles(25 + delay);
      for (int i = 0; i < 3; i++) send(i == 1 ? ACC_STORE : ACC_LOAD, line, i % 2, 32'h00ff_0000);
      drain(3000, $sformatf("new requests %0d cycles after two waiting stores", 25 + delay));
    end
  endtask

  // Misses that find every writeback entry taken by victims the homes complete slowly, so they
  // reserve their entry later
  task automatic test_cov_wb_reserve_later();
    cha_line_t dirty[$];
    cha_line_t fresh[$];
    int unsigned sets;
    sets = (RC_WB / RC_WAYS) / RC_HOMES + 2;
    start(1.0);
    for (int h = 0; h < RC_HOMES; h++)
      for (int s = 0; s < sets; s++) add_set_lines(dirty, h, 70 + s, RC_WAYS, 900);
    warm(dirty, 1);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 10;
      homes[h].grant_max = 20;
      homes[h].comp_min = 600;
      homes[h].comp_max = 700;
    end
    for (int h = 0; h < RC_HOMES; h++)
      for (int s = 0; s < sets; s++) add_set_lines(fresh, h, 70 + s, RC_WAYS, 950);
    foreach (fresh[i]) begin
      send(ACC_LOAD, fresh[i], 0);
      if (i % 3 == 0) send(ACC_STORE, fresh[i], 1, 32'hffff_0000);
    end
    drain(20000, "misses behind slow writebacks");
    settle_homes(10000);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].comp_min = 4;
      homes[h].comp_max = 30;
    end
    foreach (dirty[i]) if (i % 5 == 0) send(ACC_LOAD, dirty[i], i % 2);
    drain(8000, "written-back lines fetched again");
    recall_everything(8000);
  endtask

  function automatic bit recall_offered(int unsigned home);
    return u_dut.u_pipe.home_pipe_recall_valid_i
        && (int'(u_dut.u_pipe.home_pipe_recall_i.home) == home);
  endfunction

  // A recall of home 0 waits for the pipeline behind the aborts of the other homes, and home 0
  // aborts after it has waited one to six cycles. The recall is withdrawn in the abort's cycle and
  // is never answered, the line is lost, and a load then reads memory's value.
  task automatic test_recall_withdrawn_by_abort();
    cha_line_t line;
    logic [APB_DATA_W-1:0] recalls_before;
    logic [APB_DATA_W-1:0] recalls_after;
    int unsigned waits;
    int unsigned withdrawn;
    if (RC_HOMES < 2) begin
      fail("the test needs a second home whose abort holds the pipeline");
      return;
    end
    waits = 2 * (RC_HOMES - 1);
    withdrawn = 0;
    start(1.0);
    for (int unsigned wait_count = 1; wait_count <= waits; wait_count++) begin
      int unsigned waited;
      int unsigned answers;
      int unsigned taken;
      bit offered_at_abort;
      line = make_line(0, 90 + wait_count, 1300 + wait_count);

      // Own the line dirty at home 0
      send(ACC_STORE, line, wait_count % 2, 32'h00ff_00ff);
      drain(2000, "store before the recall");
      settle_homes(2000);
      if (!homes[0].owns(line)) fail($sformatf("home 0 does not own line 0x%0h after its store", line));
      read_counter(COUNTER_RECALLS, recalls_before);

      // Queue the recall at home 0 without presenting it
      homes[0].out_valid_per_mille = 0;
      if (!homes[0].recall(line)) fail($sformatf("home 0 cannot recall line 0x%0h", line));
      wait_cycles(4);
      if (homes[0].snp_q.size() != 1)
        fail($sformatf("home 0 holds %0d recalls, expected the one of line 0x%0h", homes[0].snp_q.size(), line));

      // Present it as every other home aborts, so it reaches the pipeline behind their aborts
      @(negedge clk);
      for (int h = 1; h < RC_HOMES; h++) begin
        scoreboard.abort_home(h);
        homes[h].enable();
      end
      homes[0].out_valid_per_mille = 1000;
      waited = 0;
      for (int i = 0; i < 20 && waited < wait_count; i++) begin
        @(negedge clk);
        if (recall_offered(0) && u_dut.u_pipe.pipe_home_recall_ready_o) break;
        if (recall_offered(0)) waited++;
      end
      if (waited < wait_count) begin
        fail($sformatf("the recall of line 0x%0h waited %0d cycles for the pipeline, expected %0d",
                       line, waited, wait_count));
        continue;
      end

      // Abort home 0 by its new epoch in the next cycle
      scoreboard.abort_home(0);
      homes[0].enable();
      @(negedge clk);
      if (!u_dut.u_pipe.home_abort_i[0]) fail("home 0 is not aborted in the cycle after the recall waited");
      offered_at_abort = recall_offered(0);
      if (offered_at_abort) fail($sformatf("the recall of line 0x%0h is still offered in its home's abort cycle", line));
      else withdrawn++;
      note($sformatf("race: recall of line 0x%0h waited %0d cycles, withdrawn by its home's abort at cycle %0d",
                     line, waited, cycle));

      // Check that the recall is dropped unanswered
      answers = 0;
      taken = 0;
      for (int i = 0; i < 40; i++) begin
        if (recall_offered(0) && u_dut.u_pipe.pipe_home_recall_ready_o) taken++;
        if (home_rsp_out_valid[0] && (home_rsp_out[0].opcode inside {RSP_SNP_ACK, RSP_SNP_ACK_DATA}))
          answers++;
        if (home_dat_out_valid[0]) answers++;
        @(negedge clk);
      end
      if (taken != 0) fail($sformatf("the pipeline took the withdrawn recall of line 0x%0h", line));
      if (answers != 0)
        fail($sformatf("%0d recall answer cycles on home 0's port after the recall was withdrawn", answers));
      read_counter(COUNTER_RECALLS, recalls_after);
      if (recalls_after != recalls_before)
        fail($sformatf("RECALLS moved from %0d to %0d for a recall dropped by the abort", recalls_before,
                       recalls_after));
      apb.expect_read(RC_REG_LINES_VALID, 0, '1, "lines of home 0 after its abort");
      apb.expect_read(RC_REG_HOME_STATUS, 0, 32'hf, "ABORT_BUSY after aborts that ended nothing");
      apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "error log after aborts that ended nothing");

      // Load the line again, which reads memory's value because the store was lost with it
      wait_cycles(REGION_CREDITS + 4);
      send(ACC_LOAD, line, wait_count % 2);
      send(ACC_LOAD, line, (wait_count + 1) % 2);
      drain(2000, "line of home 0 fetched again after the abort");
    end
    note($sformatf("%0d of %0d recalls withdrawn by their home's abort", withdrawn, waits));
    recall_everything(4000);
  endtask

  // The home refuses the writeback of a dirty victim, so it still counts the line owned and the
  // store is lost. The accelerator loads the line again, and the home recalls it before granting
  // the read-own. The recall meets the miss entry that waits for the grant, is logged and answered
  // without data, and the load then reads memory's value.
  task automatic test_recall_after_refused_writeback();
    cha_line_t set_lines[$];
    cha_line_t fresh[$];
    cha_line_t line;
    cha_req_t victim;
    line_value_t stored;
    logic [APB_DATA_W-1:0] counts_before[RC_COUNTERS];
    logic [APB_DATA_W-1:0] counts_after[RC_COUNTERS];
    longint unsigned answers_before;
    longint unsigned data_answers_before;
    longint unsigned writebacks_before;
    longint unsigned owner_recalls_before;
    longint unsigned loads_before;
    int unsigned recalls_seen;
    int unsigned bare_answers;
    int unsigned data_answers;
    int unsigned acks;
    logic [TXN_ID_W-1:0] recall_trk;
    longint unsigned answer_cycle;
    longint unsigned grant_cycle;
    start(1.0);

    // Own every way of one set of home 0 dirty
    add_set_lines(set_lines, 0, 44, RC_WAYS, 1400);
    warm(set_lines, 1);
    settle_homes(2000);
    read_counters(counts_before);
    answers_before = port_answers[0];
    data_answers_before = port_data_answers[0];
    writebacks_before = port_writebacks[0];

    // Fill one more line of the set, and hold the writeback of its victim at the home
    fork
      serve_with_victims_held(0);
    join_none
    add_set_lines(fresh, 0, 44, 1, 1400 + RC_WAYS);
    send(ACC_LOAD, fresh[0], 0);
    drain(3000, "fill that displaces a dirty line");
    for (int i = 0; i < 2000 && held_victims[0].size() == 0; i++) @(posedge clk);
    if (held_victims[0].size() != 1 || held_victims[0][0].opcode != OP_WRITEBACK) begin
      fail($sformatf("%0d victim requests held at home 0, expected one writeback", held_victims[0].size()));
      victim_hold[0] = 0;
      return;
    end
    victim = held_victims[0][0];
    line = line_of_req(victim);

    // Refuse it: the entry frees, the store is lost, and the home keeps the line
    refuse_held_victim(0, 0);
    held_victims[0].delete();
    held_trackers[0].delete();
    victim_hold[0] = 0;
    wait_cycles(40);
    note($sformatf("writeback of line 0x%0h refused", line));
    expect_record(RC_ERR_ANSWER, 0, line, victim.txn_id, "refused writeback");
    stored = ref_model.get(line).candidates[0];
    ref_model.reload_from_memory(line);
    if (line_matches(stored, ref_model.memory_value(line)))
      fail($sformatf("the store to line 0x%0h left memory's value, so its loss cannot be seen", line));
    if (!homes[0].owns(line))
      fail($sformatf("home 0 no longer counts line 0x%0h owned after refusing its writeback", line));

    // Load the line again and follow home 0's port until the grant is acknowledged
    owner_recalls_before = homes[0].owner_recalls;
    loads_before = ref_model.loads_checked;
    recalls_seen = 0;
    bare_answers = 0;
    data_answers = 0;
    acks = 0;
    recall_trk = '0;
    answer_cycle = 0;
    grant_cycle = 0;
    send(ACC_LOAD, line, 1);
    for (int i = 0; i < 3000 && acks == 0; i++) begin
      @(negedge clk);
      if (home_snp_valid[0] && home_snp_ready[0] && home_snp[0].addr[ADDR_W-1:OFFSET_W] == line) begin
        recalls_seen++;
        recall_trk = home_snp[0].trk_id;
      end
      if (home_rsp_out_valid[0] && home_rsp_out_ready[0]) begin
        if (home_rsp_out[0].opcode == RSP_SNP_ACK && home_rsp_out[0].trk_id == recall_trk && recalls_seen != 0) begin
          bare_answers++;
          answer_cycle = cycle;
        end
        if (home_rsp_out[0].opcode == RSP_SNP_ACK_DATA) data_answers++;
        if (home_rsp_out[0].opcode == RSP_ACK) acks++;
      end
      if (home_dat_in_valid[0] && home_dat_in_ready[0] && !home_dat_in[0].txn_id[RC_TXN_TABLE_BIT]
          && grant_cycle == 0)
        grant_cycle = cycle;
    end
    drain(3000, "load of the refused line");
    settle_homes(2000);
    note($sformatf("recall of line 0x%0h with tracker %0d answered at cycle %0d, grant at cycle %0d",
                   line, recall_trk, answer_cycle, grant_cycle));

    // Check the recall, its answer and the grant that follows it
    if (recalls_seen != 1)
      fail($sformatf("%0d recalls of line 0x%0h reached the cache, expected 1", recalls_seen, line));
    if (homes[0].owner_recalls - owner_recalls_before != 1)
      fail($sformatf("home 0 recalled %0d refused lines ahead of their read-owns, expected 1",
                     homes[0].owner_recalls - owner_recalls_before));
    if (bare_answers != 1 || data_answers != 0)
      fail($sformatf("the recall got %0d RSP_SNP_ACK and %0d RSP_SNP_ACK_DATA answers, expected one RSP_SNP_ACK",
                     bare_answers, data_answers));
    if (port_answers[0] - answers_before != 1 || port_data_answers[0] - data_answers_before != 0)
      fail($sformatf("%0d recall answers (%0d with data) left home 0's port, expected 1 without data",
                     port_answers[0] - answers_before, port_data_answers[0] - data_answers_before));
    if (acks != 1 || grant_cycle == 0 || grant_cycle <= answer_cycle)
      fail($sformatf("grant at cycle %0d and %0d acknowledges after the answer at cycle %0d, expected one grant after it",
                     grant_cycle, acks, answer_cycle));
    if (!homes[0].owns(line)) fail($sformatf("home 0 does not own line 0x%0h after the new grant", line));
    if (ref_model.loads_checked - loads_before != 1)
      fail($sformatf("%0d loads of line 0x%0h checked, expected 1", ref_model.loads_checked - loads_before, line));

    // Check the log and the counters
    expect_record(RC_ERR_UNEXP_RECALL, 0, line, recall_trk, "recall of a line waiting for its grant");
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "error log after the two records");
    read_counters(counts_after);
    expect_rise("HITS", counts_before[COUNTER_HITS], counts_after[COUNTER_HITS], 0, "hits expected");
    expect_rise("MISSES", counts_before[COUNTER_MISSES], counts_after[COUNTER_MISSES], 2, "misses expected");
    expect_rise("RECALLS", counts_before[COUNTER_RECALLS], counts_after[COUNTER_RECALLS], 1, "recalls answered");
    expect_rise("RECALL_DATA", counts_before[COUNTER_RECALL_DATA], counts_after[COUNTER_RECALL_DATA], 0,
                "recalls answered with data");
    if (port_writebacks[0] - writebacks_before != 2)
      fail($sformatf("%0d writebacks left home 0's port, expected the refused one and that of the new fill's victim",
                     port_writebacks[0] - writebacks_before));
    expect_rise("WRITEBACKS", counts_before[COUNTER_WRITEBACKS], counts_after[COUNTER_WRITEBACKS],
                port_writebacks[0] - writebacks_before, "writebacks sent");
    expect_rise("EVICTS", counts_before[COUNTER_EVICTS], counts_after[COUNTER_EVICTS], 0, "evicts sent");
    expect_rise("ERROR_ANSWERS", counts_before[COUNTER_ERROR_ANSWERS], counts_after[COUNTER_ERROR_ANSWERS], 1,
                "error answers");
    recall_everything(4000);
  endtask
