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
