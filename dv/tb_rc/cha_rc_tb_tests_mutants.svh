// Region cache tests for deliberate test bugs

  // Queue unexpected responses at every home
  task automatic send_unexpected_responses(int unsigned per_home);
    home_rsp_item_t item;
    item.msg = '0;
    item.msg.opcode = RSP_SNP_ACK;
    item.msg.grant = GRANT_NONE;
    item.txn = null;
    for (int h = 0; h < RC_HOMES; h++)
      for (int unsigned i = 0; i < per_home; i++) begin
        item.msg.trk_id = TXN_ID_W'(i);
        homes[h].rsp_q.push_back(item);
      end
  endtask

  // Wait until every queued response has been taken
  task automatic wait_responses_taken(int unsigned limit, string when);
    int unsigned queued;
    for (int unsigned i = 0; i < limit; i++) begin
      queued = 0;
      for (int h = 0; h < RC_HOMES; h++) queued += homes[h].rsp_q.size();
      if (queued == 0) return;
      @(posedge clk);
    end
    fail($sformatf("%s: %0d responses still queued after %0d cycles", when, queued, limit));
  endtask

  // Lost records past half the lost counter's range, then up to its saturation
  // Every unexpected response is one record, so all but the eight the log holds are lost.
  task automatic test_errlog_lost_count();
    localparam int unsigned FIRST_PER_HOME = 8400;
    localparam int unsigned SECOND_PER_HOME = 8000;
    longint unsigned records;
    longint unsigned lost;
    cha_line_t lines[$];
    start(1.0);

    send_unexpected_responses(FIRST_PER_HOME);
    wait_responses_taken(100000, "first batch");
    wait_cycles(8);
    records = longint'(RC_HOMES) * FIRST_PER_HOME;
    lost = records - RC_LOG_DEPTH;
    note($sformatf("%0d unexpected responses sent, %0d records expected lost", records, lost));
    apb.expect_read(RC_REG_ERRLOG_STATUS, (32'(lost) << 16) | RC_LOG_DEPTH, '1,
                    "full log, lost count past half its range");

    send_unexpected_responses(SECOND_PER_HOME);
    wait_responses_taken(100000, "second batch");
    wait_cycles(8);
    records += longint'(RC_HOMES) * SECOND_PER_HOME;
    lost = records - RC_LOG_DEPTH;
    if (lost > 16'hffff) lost = 16'hffff;
    note($sformatf("%0d unexpected responses sent, lost count expected at %0d", records, lost));
    apb.expect_read(RC_REG_ERRLOG_STATUS, (32'(lost) << 16) | RC_LOG_DEPTH, '1,
                    "full log, lost count saturated");

    // Check that requests still run
    add_lines(lines, 8, 140);
    foreach (lines[i]) send(ACC_LOAD, lines[i], i % 2);
    drain(3000, "loads after the lost records");
  endtask

  // Home abort while filled misses still hold their acknowledges
  // The home takes no acknowledge, so every filled miss keeps its entry until the abort, and the
  // misses after the abort must still get their writeback reservations.
  task automatic test_abort_acks_held(bit by_epoch);
    cha_line_t held[$];
    cha_line_t after[$];
    int unsigned victim_home;
    victim_home = (RC_HOMES > 2) ? 2 : 0;
    start(1.0);
    homes[victim_home].in_ready_per_mille = 0;
    for (int s = 0; s < 8; s++) add_set_lines(held, victim_home, 40 + s, 2, 800);
    foreach (held[i]) send(ACC_LOAD, held[i], i % 2);
    drain(3000, "misses whose acknowledges are held");
    wait_cycles(20);
    note($sformatf("home %0d aborted with %0d filled misses", victim_home, held.size()));

    // Abort by a new epoch, with the acknowledges still held
    if (by_epoch) begin
      scoreboard.abort_home(victim_home);
      homes[victim_home].enable();
      wait_cycles(REGION_CREDITS + 4);
      homes[victim_home].in_ready_per_mille = 1000;
    end

    // Abort by the register command, then fail the home as its timer would. The reference reloads
    // the home's lines after the failure, which poisons the lines the cache held.
    if (!by_epoch) begin
      apb.write(RC_REG_HOME_CMD, 32'h1 << victim_home);
      homes[victim_home].fail_now();
      homes[victim_home].in_ready_per_mille = 1000;
      wait_cycles(2);
      scoreboard.abort_home(victim_home);
      wait_cycles(100);
      apb.expect_read(RC_REG_HOME_STATUS, 0, 32'hf, "ABORT_BUSY after the abort");
      homes[victim_home].enable();
      wait_cycles(REGION_CREDITS + 4);
    end

    // Misses on every home, the aborted one included, with dirty victims
    for (int h = 0; h < RC_HOMES; h++)
      for (int s = 0; s < 4; s++) add_set_lines(after, h, 40 + s, RC_WAYS + 2, 900);
    foreach (after[i]) send(ACC_STORE, after[i], i % 2);
    drain(20000, "misses after the abort");
    foreach (held[i]) send(ACC_LOAD, held[i], 0);
    drain(5000, "lines of the aborted home read again");
  endtask

  // Second abort of a home while the first abort's error responses still drain
  // The entries the first abort ended stay valid until each waiting request has had its error
  // response, so the second abort meets them again. It must give back no writeback reservation a
  // second time, or the misses after it would find the writeback table short.
  task automatic test_abort_during_errors();
    localparam int unsigned PER_LINE = 4;
    cha_line_t waiting[$];
    cha_line_t after[$];
    int unsigned victim_home;
    int unsigned requests;
    int unsigned drained;
    int unsigned errors;
    int unsigned held;
    int unsigned responses_before;
    longint unsigned errors_before;
    logic [EPOCH_W-1:0] epoch_before;
    victim_home = (RC_HOMES > 2) ? 2 : 0;
    start(1.0);
    apb.write(RC_REG_IRQ_ENABLE, 32'hf0);

    // Fail the home, then queue several requests on each of its misses
    homes[victim_home].fail_now();
    wait_cycles(2);
    add_set_lines(waiting, victim_home, 20, 4, 1300);
    add_set_lines(waiting, victim_home, 21, 4, 1400);
    foreach (waiting[i])
      for (int r = 0; r < PER_LINE; r++) send((r == 2) ? ACC_STORE : ACC_LOAD, waiting[i], r % 2);
    requests = waiting.size() * PER_LINE;
    wait_cycles(400);
    held = scoreboard.outstanding_of_home(victim_home);
    if (held != requests)
      fail($sformatf("%0d requests wait on the failed home, expected %0d", held, requests));
    note($sformatf("home %0d failed, %0d requests waiting", victim_home, held));

    // Abort by the register command, then by a new epoch one or two cycles later
    apb.write(RC_REG_IRQ_STATUS, 32'hf0);
    errors_before = scoreboard.error_responses;
    responses_before = u_dut.u_cha_rc_tb_probe.responses;
    epoch_before = home_epoch[victim_home];
    scoreboard.abort_home(victim_home);
    apb.write(RC_REG_HOME_CMD, 32'h1 << victim_home);
    @(posedge clk);
    homes[victim_home].enable();
    while (home_epoch[victim_home] == epoch_before) @(posedge clk);
    drained = u_dut.u_cha_rc_tb_probe.responses - responses_before;
    note($sformatf("second abort with %0d of %0d error responses sent", drained, requests));
    if (drained >= requests / 2)
      fail($sformatf("%0d of %0d error responses sent before the second abort", drained, requests));

    // Check one error response for every waiting request
    drain(3000, "requests of the twice aborted home");
    errors = int'(scoreboard.error_responses - errors_before);
    if (errors != requests)
      fail($sformatf("%0d error responses after the aborts, expected %0d", errors, requests));
    wait_cycles(10);
    apb.expect_read(RC_REG_HOME_STATUS, 0, 32'hf, "ABORT_BUSY after both aborts");
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h10 << victim_home, 32'hf0, "abort done interrupt");
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * victim_home), 0, '1,
                    "lines of the aborted home");
    wait_cycles(REGION_CREDITS + 4);

    // Store to every home, so the misses need their writeback reservations back
    for (int h = 0; h < RC_HOMES; h++)
      for (int s = 0; s < 4; s++) add_set_lines(after, h, 40 + s, RC_WAYS + 2, 900);
    note($sformatf("%0d stores to lines of every home after the aborts", after.size()));
    foreach (after[i]) send(ACC_STORE, after[i], i % 2);
    drain(20000, "misses after both aborts");
    foreach (waiting[i]) send(ACC_LOAD, waiting[i], 0);
    drain(5000, "lines of the aborted home read again");
    recall_everything(20000);
  endtask

  // Whole reset in mid-traffic, then an empty error log before the homes are enabled
  // The homes send nothing between the reset and their enable, so no record may appear there.
  task automatic test_reset_errlog();
    lively_homes();
    start(0.9);
    for (int round = 0; round < 3; round++) begin
      random_traffic(600);
      wait_cycles(700 + 300 * round);
      note("whole reset in mid-traffic");
      reset_all();
      scoreboard.fabric_reset();
      foreach (ref_model.lines[line]) ref_model.reload_from_memory(line);
      wait_cycles(20);
      apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "error log after the reset");
      enable_homes();
      enable_port();
    end
    random_traffic(400);
    wait_sent(40000);
    drain(30000, "after the resets");
  endtask
