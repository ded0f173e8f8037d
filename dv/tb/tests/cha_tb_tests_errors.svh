// Error and log tests

  // Answers and data that no transaction expects are taken, dropped, counted and logged
  task automatic test_unexpected_messages();
    logic [APB_DATA_W-1:0] status;
    start();
    quiet_knobs();
    enable_region(0);

    note("acknowledge from region 0 for an idle tracker");
    ref_model.unexpected_allowed = 1;
    region[0].push_rsp(RSP_ACK, 8'd7, KIND_ACK);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd1, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, 0, 7, '0, 1, "acknowledge for an idle tracker");

    note("snoop answer from the host with no snoop open");
    ref_model.unexpected_allowed = 1;
    host.push_rsp(RSP_SNP_ACK, 8'd9, KIND_SNOOP);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd2, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, HOST_PORT, 9, '0, 1, "snoop answer with no snoop open");

    note("a completion opcode sent by region 0");
    ref_model.unexpected_allowed = 1;
    region[0].push_rsp(RSP_COMP, 8'd3, KIND_ACK);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd3, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, 0, 3, '0, 1, "completion opcode from a requester");

    note("two data beats from region 0 for a tracker that asked for none");
    ref_model.unexpected_allowed = 2;
    region[0].push_line(8'd12, random_line(), '0, '1, KIND_DATA);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd5, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_DATA, 0, 12, '0, 1, "data beat for no data request");
    u_apb.read(12'h030, status);
    if (status[7:0] != 0) expect_log(ERR_UNEXP_DATA, 0, 12, '0, 1, "second unexpected beat");
    if (ref_model.unexpected_allowed != 0)
      fail("an unexpected message did not reach the home (testbench)");

    note("ordinary traffic afterwards");
    host.pool = make_pool(32, 'h5000, 256);
    region[0].pool = make_pool(32, 'h5000, 256);
    host.random_on = 1;
    region[0].random_on = 1;
    tick(3000);
    flush_and_compare();
  endtask

  // Random traffic with RPOISON and RRESP errors injected on memory reads
  task automatic test_mem_errors_random();
    start();
    enable_region(0);
    enable_region(1);
    noisy_knobs();
    u_memory.rpoison_pct = 3;
    u_memory.rresp_error_pct = 1;
    host.pool = make_pool(64, 'h700, 256);
    host.issue_pct = 40;
    host.random_on = 1;
    for (int r = 0; r < 2; r++) begin
      region[r].pool = host.pool;
      region[r].issue_pct = 40;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < 10 && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d grants checked, %0d memory reads", ref_model.grants_checked, u_memory.reads_accepted
           ));
    end
    u_memory.rpoison_pct = 0;
    u_memory.rresp_error_pct = 0;
    quiet_knobs();
    flush_and_compare();
  endtask

  task automatic expect_log(cha_err_e code, int unsigned port, int unsigned txn_id,
                            logic [ADDR_W-1:0] addr, bit request_record, string what);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    u_apb.read(12'h030, status);
    u_apb.read(12'h034, info);
    u_apb.read(12'h038, addr_lo);
    u_apb.read(12'h03c, addr_hi);
    if (status[7:0] == 0 || !info[31]) begin
      fail($sformatf("%s: no error log record", what));
      return;
    end
    if (info[3:0] != code)
      fail($sformatf("%s: log code %0d, expected %s", what, info[3:0], code.name()));
    if (request_record && (info[6:4] != port || info[23:16] != txn_id[7:0]))
      fail($sformatf(
           "%s: log port %0d txn_id %0d, expected port %0d txn_id %0d",
           what,
           info[6:4],
           info[23:16],
           port,
           txn_id
           ));
    if ({addr_hi[15:0], addr_lo[31:OFFSET_W]} != addr[ADDR_W-1:OFFSET_W])
      fail($sformatf("%s: log address 0x%0h, expected 0x%0h", what, {addr_hi[15:0], addr_lo}, addr
           ));
    u_apb.write(12'h040, 32'h1);
  endtask

  task automatic error_case(int unsigned port, cha_opcode_e opcode, logic [ADDR_W-1:0] addr,
                            cha_err_e code, string what);
    int unsigned id;
    if (port == HOST_PORT) begin
      host.issue_raw(opcode, addr);
      id = host.req_q[$].txn_id;
    end else begin
      region[port].issue_raw(opcode, addr);
      id = region[port].req_q[$].txn_id;
    end
    wait_idle(what);

    // The record may reach the log a few cycles after the answer
    tick(10);
    expect_log(code, port, id, addr, 1, what);
  endtask

  // Window, instance and opcode errors, registers, and memory errors
  task automatic test_errors();
    cha_line_t base;
    cha_line_t limit;
    cha_line_t window_line;
    cha_line_t outside_line;
    cha_line_t poisoned;
    cha_line_t failing;
    logic [ADDR_W-1:0] wrong;
    logic [APB_DATA_W-1:0] value;
    cha_line_t touched[$];
    cha_req_t stray;
    longint unsigned pulses;
    start();
    quiet_knobs();

    note("registers");
    u_apb.read_expect(12'h000, '1, ID_VALUE, "ID");
    u_apb.read_expect(12'h004, '1, {12'h0, 8'(NUM_VICTIMS), 8'(NUM_TRACKERS), 4'(NUM_REGIONS)},
                      "CONFIG");
    u_apb.read_expect(12'h010, 32'h00ffffff, 32'd4096, "TIMEOUT");
    u_apb.read_expect(12'h014, 32'h1f, WALK_MAX, "WALK_LIMIT");
    u_apb.read_expect(12'h12c, 32'hf, REGION_CREDITS, "region 0 CREDITS");
    u_apb.read(12'h0f0, value, 1);
    u_apb.write(12'h000, 32'h0, 1);
    u_apb.read_expect(12'h000, '1, ID_VALUE, "ID after a refused write");
    u_apb.read(12'h100 + 12'h040 * NUM_REGIONS, value, 1);
    u_apb.write(12'h024, IRQ_ERROR_LOGGED | IRQ_MEMORY_ERROR);

    base = line_at('h1000);
    limit = line_at('h10ff);
    window_line = line_at('h1010);
    outside_line = line_at('h2010);
    enable_region_window(0, base, limit);
    wrong = addr_of(line_at('h1020)) ^ (ADDR_W'(1) << OFFSET_W);

    note("host errors");
    error_case(HOST_PORT, OP_NONE, addr_of(line_at('h1001)), ERR_OPCODE, "host OP_NONE");
    error_case(HOST_PORT, OP_READ_OWN, addr_of(line_at('h1002)), ERR_OPCODE, "host OP_READ_OWN");
    error_case(HOST_PORT, OP_WRITE_PARTIAL, addr_of(line_at('h1003)), ERR_OPCODE,
               "host OP_WRITE_PARTIAL");
    error_case(HOST_PORT, cha_opcode_e'(4'h9), addr_of(line_at('h1004)), ERR_OPCODE,
               "host opcode 9");
    error_case(HOST_PORT, OP_READ_SHARED, wrong, ERR_INSTANCE, "host read-shared, wrong instance");
    error_case(HOST_PORT, OP_WRITEBACK, wrong, ERR_INSTANCE, "host writeback, wrong instance");
    error_case(HOST_PORT, OP_NONE, wrong, ERR_INSTANCE, "host OP_NONE, wrong instance");
    note("region errors");
    error_case(0, OP_READ_SHARED, addr_of(line_at('h1005)), ERR_OPCODE, "region read-shared");
    error_case(0, OP_CLEAN_UNIQUE, addr_of(line_at('h1006)), ERR_OPCODE, "region clean-unique");
    error_case(0, OP_READ_OWN, addr_of(outside_line), ERR_WINDOW,
               "region read-own outside_line windows");
    error_case(0, OP_WRITE_PARTIAL, addr_of(line_at('h2011)), ERR_WINDOW,
               "region write-partial outside_line windows");
    error_case(0, OP_WRITEBACK, addr_of(line_at('h2012)), ERR_WINDOW,
               "region writeback outside_line windows");
    error_case(0, OP_READ_OWN, wrong, ERR_INSTANCE, "region read-own, wrong instance");
    error_case(0, OP_READ_OWN, addr_of(line_at('h0fff)), ERR_WINDOW,
               "region read-own one line below the window");
    error_case(0, OP_READ_OWN, addr_of(line_at('h1100)), ERR_WINDOW,
               "region read-own one line above the window");
    u_apb.read_expect(12'h030, 32'hff, 32'h0, "ERRLOG_STATUS after popping every record");
    if (irq !== 1'b1) fail("irq_o low with the error-logged bit set and enabled");
    u_apb.write(12'h020, IRQ_ERROR_LOGGED);
    tick(2);
    if (irq !== 1'b0) fail("irq_o still high after clearing the error-logged bit");

    note("nothing touched: no memory access and no snoop for the refused lines");
    touched = '{
        line_at('h1001),
        line_at('h1002),
        line_at('h1003),
        line_at('h1004),
        line_at('h1005),
        line_at('h1006),
        outside_line,
        line_at('h2011),
        line_at('h2012),
        line_at('h0fff),
        line_at('h1100)
    };
    foreach (touched[i]) begin
      if (mem_reads.exists(touched[i]) || mem_writes.exists(touched[i]))
        fail($sformatf("refused request to line 0x%0h reached memory", touched[i]));
    end
    foreach (touched[i]) host_do(OP_READ_UNIQUE, touched[i]);
    wait_idle("host reads of the refused lines");
    foreach (touched[i]) begin
      for (int r = 0; r < NUM_REGIONS; r++)
      if (region[r].snoops_seen.exists(touched[i]))
        fail($sformatf("line 0x%0h refused to region %0d was recalled later", touched[i], r));
    end
    note("a legal region request window_line the window still works");
    region_do(0, OP_READ_OWN, window_line);
    wait_idle("region read-own in the window");
    if (region[0].state_of(window_line) != OWN_CLEAN) fail("legal region read-own was not granted");

    note("stale epoch and isolated region: dropped, counted and logged, no credit returned");
    stray = '0;
    stray.opcode = OP_READ_OWN;
    stray.txn_id = 8'd200;
    stray.addr = addr_of(line_at('h1030));
    stray.epoch = region_epoch_expected[0] ^ 2'b10;
    pulses = credit_pulses;
    @(negedge clk);
    g_region[0].u_region.send_forced(stray);
    tick(50);
    if (credit_pulses != pulses) fail("a credit came back for a request with a stale epoch");
    u_apb.read_expect(12'h130, '1, 32'h1, "region 0 DROP_STALE");
    expect_log(ERR_STALE_EPOCH, 0, 200, stray.addr, 1, "stale epoch");
    stray.txn_id = 8'd201;
    stray.epoch  = '0;
    @(negedge clk);
    g_region[1].u_region.send_forced(stray);
    tick(50);
    u_apb.read_expect(12'h174, '1, 32'h1, "region 1 DROP_ISOLATED");
    expect_log(ERR_ISOLATED, 1, 201, stray.addr, 1, "isolated region");
    if (mem_reads.exists(line_at('h1030))) fail("a dropped request reached memory");

    note("memory errors: RPOISON and RRESP");
    poisoned = fresh_line();
    failing = fresh_line();
    u_memory.inject_poison[poisoned] = 8'h05;
    host_do(OP_READ_SHARED, poisoned);
    wait_idle("poisoned read");
    if (!host.last_grant_poison.exists(poisoned) || host.last_grant_poison[poisoned] != 8'h05)
      fail("RPOISON on words 0 and 2 did not reach the host as poison on exactly those words");
    expect_log(ERR_MEM_POISON, 0, 0, addr_of(poisoned), 0, "RPOISON");
    u_memory.inject_rresp[failing] = 1;
    host_do(OP_READ_SHARED, failing);
    wait_idle("read with RRESP error");
    if (!host.last_grant_poison.exists(failing) || host.last_grant_poison[failing] != '1)
      fail("RRESP error did not deliver a fully poisoned line");
    expect_log(ERR_MEM_RRESP, 0, 0, addr_of(failing), 0, "RRESP");
    u_apb.read(12'h020, value);
    if (!value[18]) fail("IRQ_STATUS memory-error bit not set after an RRESP error");
    flush_and_compare();
  endtask

  // ---------------------------------------------------------------------------
  // Error log against the reference model

  localparam int unsigned LOG_REORDER_CYCLES = 8;

  typedef cha_tb_ref_model::err_event_t err_event_t;

  function automatic string record_text(err_event_t record);
    return $sformatf(
        "%s port %0d txn_id %0d address 0x%0h%s%s",
        record.code.name(),
        record.port,
        record.txn_id,
        record.addr,
        record.any_source ? " (any source)" : "",
        record.any_addr ? " (any address)" : ""
    );
  endfunction

  // Read and pop every record; returns the held and lost counts seen before the first pop
  task automatic read_log(output err_event_t records[$], output int unsigned held,
                          output int unsigned lost);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    err_event_t record;
    records.delete();
    u_apb.read(REG_ERRLOG_STATUS, status);
    held = status[7:0];
    lost = status[31:16];
    for (int i = 0; i <= LOG_DEPTH; i++) begin
      u_apb.read(REG_ERRLOG_INFO, info);
      if (!info[31]) break;
      u_apb.read(REG_ERRLOG_ADDR_LO, addr_lo);
      u_apb.read(REG_ERRLOG_ADDR_HI, addr_hi);
      record.code = cha_err_e'(info[3:0]);
      record.port = info[6:4];
      record.txn_id = info[23:16];
      record.addr = {addr_hi[15:0], addr_lo};
      record.cycle = cycle;
      records.push_back(record);
      u_apb.write(REG_ERRLOG_POP, 32'h1);
    end
    if (records.size() != held)
      fail($sformatf(
           "ERRLOG_STATUS said %0d records, %0d could be read before ERRLOG_INFO went invalid",
           held,
           records.size()
           ));
  endtask

  // Empty the log without checking its records
  task automatic drain_log();
    err_event_t records[$];
    int unsigned held;
    int unsigned lost;
    read_log(records, held, lost);
  endtask

  // Port and txn_id are left out where the model cannot name the source, and the address
  // where it cannot name the tracker's line
  function automatic bit record_matches(err_event_t seen, err_event_t want);
    if (seen.code != want.code) return 0;
    if (!want.any_source && (seen.port != want.port || seen.txn_id != want.txn_id)) return 0;
    return want.any_addr || seen.addr == want.addr;
  endfunction

  // Compare the log with the events the reference model saw since first_event, when the log
  // was empty and had lost lost_before records. With strict set the records must be the first
  // events in order; otherwise events within a few cycles of each other may swap.
  task automatic check_log(string what, int unsigned first_event, int unsigned lost_before,
                           bit strict = 0);
    err_event_t want[$];
    err_event_t records[$];
    bit used[$];
    int unsigned held;
    int unsigned lost;
    int unsigned events;
    int unsigned want_held;
    int unsigned want_lost;
    int unsigned head;
    int found;
    tick(20);
    for (int i = first_event; i < ref_model.error_events.size(); i++)
      want.push_back(ref_model.error_events[i]);
    events = want.size();
    want_held = (events < LOG_DEPTH) ? events : LOG_DEPTH;
    want_lost = lost_before + events - want_held;
    if (want_lost > 16'hffff) want_lost = 16'hffff;
    read_log(records, held, lost);
    note($sformatf(
         "%s: %0d error events, log holds %0d records and has lost %0d (expected %0d and %0d)",
         what,
         events,
         held,
         lost,
         want_held,
         want_lost
         ));
    if (held != want_held)
      fail($sformatf("%s: ERRLOG_STATUS holds %0d records, expected %0d", what, held, want_held));
    if (lost != want_lost)
      fail($sformatf("%s: ERRLOG_STATUS lost count %0d, expected %0d", what, lost, want_lost));
    foreach (want[i]) used.push_back(0);
    head = 0;
    foreach (records[i]) begin
      while (head < want.size() && used[head]) head++;
      found = -1;
      for (int j = head; j < want.size() && found < 0; j++) begin
        if (used[j]) continue;
        if (strict && j != head) break;
        if (want[j].cycle > want[head].cycle + LOG_REORDER_CYCLES) break;
        if (record_matches(records[i], want[j])) found = j;
      end
      if (found < 0) begin
        fail($sformatf(
             "%s: log record %0d is %s; expected %s", what, i, record_text(records[i]),
             (head < want.size()) ? record_text(want[head]) : "no further record"));
        return;
      end
      used[found] = 1;
    end
  endtask

  // Wait until nothing is pending and the log has taken every record
  task automatic settle_log();
    wait_idle("error events");
    tick(30);
  endtask

  function automatic cha_req_t stray_request(cha_opcode_e opcode, logic [TXN_ID_W-1:0] id,
                                             cha_line_t line, cha_epoch_t epoch);
    cha_req_t req;
    req = '0;
    req.opcode = opcode;
    req.txn_id = id;
    req.addr = addr_of(line);
    req.epoch = epoch;
    return req;
  endfunction

  // Every error type of the specification, each with its record
  task automatic test_errlog_records();
    cha_line_t base;
    cha_line_t limit;
    cha_line_t line;
    cha_line_t owned;
    logic [ADDR_W-1:0] wrong;
    int unsigned first_event;
    int unsigned r_fail;
    int unsigned r_iso;
    cha_epoch_t stale;
    longint unsigned failed_at;
    start();
    quiet_knobs();
    base = line_at('h6000);
    limit = line_at('h60ff);
    enable_region_window(0, base, limit);
    wrong = addr_of(line_at('h6010)) ^ (ADDR_W'(1) << OFFSET_W);
    r_iso = 1;
    r_fail = NUM_REGIONS - 1;

    note("window, instance and opcode errors");
    first_event = ref_model.error_events.size();
    region[0].issue_raw(OP_READ_OWN, addr_of(line_at('h6100)) | ADDR_W'('h25));
    region[0].issue_raw(OP_WRITE_PARTIAL, addr_of(line_at('h5fff)));
    region[0].issue_raw(OP_READ_OWN, wrong);
    region[0].issue_raw(OP_READ_SHARED, addr_of(line_at('h6011)));
    region[0].issue_raw(cha_opcode_e'(4'hf), addr_of(line_at('h6012)));
    host.issue_raw(OP_READ_UNIQUE, wrong | ADDR_W'('h3f));
    host.issue_raw(OP_NONE, addr_of(line_at('h6013)));
    host.issue_raw(OP_READ_OWN, addr_of(line_at('h6014)));
    host.issue_raw(cha_opcode_e'(4'h9), addr_of(line_at('h6015)));
    settle_log();
    check_log("request errors", first_event, 0);

    note("stale epoch on a request, a response and a data beat");
    first_event = ref_model.error_events.size();
    stale = 2'(region_epoch_expected[0] + 2);
    region[0].forced_q.push_back(stray_request(OP_READ_OWN, 8'd41, line_at('h6020), stale));
    region[0].push_stale_rsp(stale, 8'd42);
    region[0].push_stale_dat(stale, 8'd43);
    settle_log();
    check_log("stale epoch", first_event, 0);
    u_apb.read_expect(region_addr(0, RG_DROP_STALE), '1, 32'd3, "r0.DROP_STALE");

    note($sformatf("isolated region %0d: a request, a response and a data beat", r_iso));
    first_event = ref_model.error_events.size();
    region[r_iso].forced_q.push_back(stray_request(OP_READ_OWN, 8'd51, line_at('h6021), '0));
    region[r_iso].push_stale_rsp('0, 8'd52);
    region[r_iso].push_stale_dat('0, 8'd53);
    settle_log();
    check_log("isolated region", first_event, 0);
    u_apb.read_expect(region_addr(r_iso, RG_DROP_ISOLATED), '1, 32'd3, "DROP_ISOLATED");

    note("unexpected responses and data beats");
    first_event = ref_model.error_events.size();
    ref_model.unexpected_allowed = 5;
    region[0].push_rsp(RSP_ACK, 8'd7, KIND_ACK);
    host.push_rsp(RSP_SNP_ACK, 8'd9, KIND_SNOOP);
    region[0].push_rsp(RSP_COMP, 8'd3, KIND_ACK);
    region[0].push_line(8'd12, random_line(), '0, '1, KIND_DATA);
    settle_log();
    check_log("unexpected messages", first_event, 0);
    u_apb.read_expect(REG_DROP_UNEXPECTED, '1, ref_model.drop_unexpected, "DROP_UNEXPECTED");
    if (ref_model.unexpected_allowed != 0)
      fail("an unexpected message did not reach the home (testbench)");

    note("RPOISON on both beats, RRESP on beat 1, BRESP");
    first_event = ref_model.error_events.size();
    line = fresh_line();
    u_memory.inject_poison[line] = 8'b0001_0001;
    host_do(OP_READ_SHARED, line);
    settle_log();
    line = line_at('h6030);
    u_memory.inject_rresp_beats[line] = 2'b10;
    region_do(0, OP_READ_OWN, line);
    settle_log();
    owned = fresh_line();
    host_do(OP_READ_UNIQUE, owned);
    wait_host_state(owned, HOST_E);
    void'(host.store(owned));
    u_memory.inject_bresp[owned] = 1;
    host_do(OP_WRITEBACK, owned);
    ref_model.expected_writer[owned] = '{port: HOST_PORT, txn_id: host.req_q[$].txn_id};
    settle_log();
    wait_memory_quiet("the writeback with a BRESP error");
    check_log("memory errors", first_event, 0);

    note($sformatf("timeout of region %0d", r_fail));
    enable_region(r_fail);
    u_apb.write(REG_TIMEOUT, 32'd300);
    u_apb.write(REG_IRQ_ENABLE, 32'h1 << (4 + r_fail));
    owned = fresh_line();
    region[r_fail].set_hold(KIND_ACK, 1);
    first_event = ref_model.error_events.size();
    region_do(r_fail, OP_READ_OWN, owned);
    watch_failure(r_fail, 5000, failed_at);
    region[r_fail].reset();
    tick(30);
    check_log("timeout", first_event, 0);
    u_apb.read_expect(region_addr(r_fail, RG_STATE), 32'h3, REGION_FAILED, "STATE after timeout");
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    flush_and_compare();
  endtask

  // Fill the log, count the overflow, and check that later records are not written
  task automatic test_errlog_overflow();
    int unsigned first_event;
    err_event_t records[$];
    int unsigned held;
    int unsigned lost;
    logic [APB_DATA_W-1:0] status;
    start();
    quiet_knobs();

    note("16 errors fill the log");
    first_event = ref_model.error_events.size();
    for (int i = 0; i < LOG_DEPTH; i++) begin
      host.issue_raw(OP_NONE, addr_of(line_at('h6200 + i)));
      wait_idle("opcode error");
    end
    tick(30);
    u_apb.read_expect(REG_ERRLOG_STATUS, '1, LOG_DEPTH, "ERRLOG_STATUS with a full log");
    u_apb.read(REG_IRQ_STATUS, status);
    if (status[IRQ_OVERFLOW_BIT]) fail("log overflow bit set before any record was lost");

    note("5 more errors are lost and counted");
    for (int i = 0; i < 5; i++) begin
      host.issue_raw(OP_EVICT, addr_of(line_at('h6300 + i)) ^ (ADDR_W'(1) << OFFSET_W));
      wait_idle("instance error");
    end
    tick(30);
    u_apb.read_expect(REG_ERRLOG_STATUS, '1, {16'd5, 16'(LOG_DEPTH)},
                      "ERRLOG_STATUS after 5 lost records");
    u_apb.read_expect(REG_IRQ_STATUS, 32'h1 << IRQ_OVERFLOW_BIT, 32'h1 << IRQ_OVERFLOW_BIT,
                      "IRQ_STATUS log overflow bit");
    check_log("full log", first_event, 0, 1);

    note("after the log is read, new records are written again; the lost count stays");
    first_event = ref_model.error_events.size();
    host.issue_raw(OP_NONE, addr_of(line_at('h6400)));
    settle_log();
    check_log("record after the overflow", first_event, 5, 1);
    flush_and_compare();
  endtask

  // An error on the host port in every cycle for 64 cycles
  task automatic test_errors_back_to_back();
    localparam int unsigned COUNT = 64;
    int unsigned first_event;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    start();
    quiet_knobs();
    first_event = ref_model.error_events.size();
    note($sformatf("%0d opcode and instance errors queued at the host port at once", COUNT));
    for (int i = 0; i < COUNT; i++) begin
      if (i % 4 == 3) host.issue_raw(OP_READ_SHARED, addr_of(line_at('h6500 + i)) ^
                                                     (ADDR_W'(1) << OFFSET_W));
      else host.issue_raw(OP_NONE, addr_of(line_at('h6500 + i)));
    end
    settle_log();
    first_cycle = ref_model.error_events[first_event].cycle;
    last_cycle = ref_model.error_events[$].cycle;
    note($sformatf(
         "%0d requests taken in %0d cycles", ref_model.error_events.size() - first_event,
         last_cycle - first_cycle + 1));
    if (last_cycle - first_cycle + 1 != COUNT)
      note("the requests were not taken in consecutive cycles");
    check_log("64 back-to-back errors", first_event, 0, 1);
    flush_and_compare();
  endtask

  // The model's record of a memory error must name the requester the test used
  function automatic void expect_model_source(int unsigned index, cha_err_e code, int unsigned port,
                                              logic [TXN_ID_W-1:0] id);
    if (index >= ref_model.error_events.size() || ref_model.error_events[index].code != code ||
        ref_model.error_events[index].any_source || ref_model.error_events[index].port != port ||
        ref_model.error_events[index].txn_id != id)
      fail($sformatf("reference model did not name port %0d txn_id %0d for %s (testbench)", port,
                     id, code.name()));
  endfunction

  // A read with an RRESP error and a write with a BRESP error, each logged with its requester
  task automatic test_mem_error_records();
    cha_line_t line;
    cha_line_t written;
    int unsigned first_event;
    logic [TXN_ID_W-1:0] id;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);

    note("region 1 read-own with RRESP error on beat 0");
    line = fresh_line();
    first_event = ref_model.error_events.size();
    u_memory.inject_rresp_beats[line] = 2'b01;
    region_do(1, OP_READ_OWN, line);
    id = region[1].req_q[$].txn_id;
    settle_log();
    if (region[1].last_grant_poison[line] != '1)
      fail("read-own after an RRESP error was not fully poisoned");
    expect_model_source(first_event, ERR_MEM_RRESP, 1, id);
    check_log("RRESP on a region read", first_event, 0);

    note("host read-unique with RPOISON on word 5");
    line = fresh_line();
    first_event = ref_model.error_events.size();
    u_memory.inject_poison[line] = 8'b0010_0000;
    host_do(OP_READ_UNIQUE, line);
    id = host.req_q[$].txn_id;
    settle_log();
    expect_model_source(first_event, ERR_MEM_POISON, HOST_PORT, id);
    check_log("RPOISON on a host read", first_event, 0);

    note("region 0 writeback with BRESP error");
    written = fresh_line();
    region_do(0, OP_READ_OWN, written);
    wait_region_state(0, written, OWN_CLEAN);
    void'(region[0].store(written));
    first_event = ref_model.error_events.size();
    u_memory.inject_bresp[written] = 1;
    region_do(0, OP_WRITEBACK, written);
    ref_model.expected_writer[written] = '{port: 0, txn_id: region[0].req_q[$].txn_id};
    settle_log();
    wait_memory_quiet("the writeback with a BRESP error");
    check_log("BRESP on a region writeback", first_event, 0);

    note("host writeback with BRESP error");
    written = fresh_line();
    host_do(OP_READ_UNIQUE, written);
    wait_host_state(written, HOST_E);
    void'(host.store(written));
    first_event = ref_model.error_events.size();
    u_memory.inject_bresp[written] = 1;
    host_do(OP_WRITEBACK, written);
    ref_model.expected_writer[written] = '{port: HOST_PORT, txn_id: host.req_q[$].txn_id};
    settle_log();
    wait_memory_quiet("the writeback with a BRESP error");
    check_log("BRESP on a host writeback", first_event, 0);
    flush_and_compare();
  endtask

  // Two regions time out in one cycle: two timeout records, both failed bits. The waits start
  // a cycle apart under a long TIMEOUT, which is then lowered below both, so that both timers
  // see it expire in the same cycle.
  task automatic test_two_region_timeout();
    localparam int unsigned LONG_TIMEOUT = 20000;
    localparam int unsigned SHORT_TIMEOUT = 100;
    cha_line_t lines[2];
    longint unsigned presented[2];
    longint unsigned withdrawn[2];
    longint unsigned lowered;
    int unsigned first_event;
    int unsigned waited;
    logic [APB_DATA_W-1:0] status;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    u_apb.write(REG_TIMEOUT, LONG_TIMEOUT);

    note("regions 0 and 1 each own a dirty line");
    for (int r = 0; r < 2; r++) begin
      lines[r] = fresh_line();
      region_do(r, OP_READ_OWN, lines[r]);
      wait_region_state(r, lines[r], OWN_CLEAN);
      void'(region[r].store(lines[r]));
    end

    note("both hold their recall ready low; the host reads both lines in back-to-back cycles");
    first_event = ref_model.error_events.size();
    for (int r = 0; r < 2; r++) begin
      region[r].snp_ready_pct = 0;
      ref_model.set_hung(r, 1);
      presented[r] = 0;
      withdrawn[r] = 0;
    end
    host_do(OP_READ_UNIQUE, lines[0]);
    host_do(OP_READ_UNIQUE, lines[1]);
    waited = 0;
    while ((presented[0] == 0 || presented[1] == 0) && waited < 2000) begin
      tick();
      waited++;
      for (int r = 0; r < 2; r++)
        if (presented[r] == 0 && region_snp_valid[r]) presented[r] = cycle;
    end
    tick(4 * SHORT_TIMEOUT);
    u_apb.write(REG_TIMEOUT, SHORT_TIMEOUT);
    lowered = cycle;
    waited = 0;
    while ((withdrawn[0] == 0 || withdrawn[1] == 0) && waited < 2 * LONG_TIMEOUT) begin
      tick();
      waited++;
      for (int r = 0; r < 2; r++) begin
        if (presented[r] != 0 && withdrawn[r] == 0 && !region_snp_valid[r]) withdrawn[r] = cycle;
      end
    end
    if (withdrawn[0] == 0 || withdrawn[1] == 0) begin
      fail("the waiting recalls were never withdrawn");
      return;
    end
    note($sformatf(
         "recalls presented at %0d and %0d, TIMEOUT lowered at %0d, withdrawn at %0d and %0d",
         presented[0],
         presented[1],
         lowered,
         withdrawn[0],
         withdrawn[1]
         ));
    if (withdrawn[0] != withdrawn[1])
      note("the two recalls were withdrawn in different cycles, so the failures may not share one");
    for (int r = 0; r < 2; r++) begin
      ref_model.region_failed(r, withdrawn[r] - 4);
      u_monitor.set_region_active(r, 0);
      region[r].reset();
      region[r].snp_ready_pct = 100;
    end
    tick(30);
    u_apb.read(REG_IRQ_STATUS, status);
    if (status[5:4] != 2'b11)
      fail($sformatf("failed bits of regions 0 and 1 are %b, expected 11", status[5:4]));
    check_log("two timeouts", first_event, 0);
    wait_idle("host reads of the lost lines");
    for (int r = 0; r < 2; r++) begin
      ref_model.set_hung(r, 0);
      if (host.last_grant_poison[lines[r]] != '1)
        fail($sformatf("host read of region %0d's lost line was not poisoned", r));
    end
    flush_and_compare();
  endtask

  // Stale-epoch messages from region 0 in every cycle; the counter must be exact
  task automatic stale_flood(int unsigned requests, int unsigned responses, int unsigned beats);
    int unsigned first_event;
    longint unsigned pulses;
    cha_epoch_t stale;
    int unsigned total;
    start();
    quiet_knobs();
    enable_region(0);
    total = requests + responses + beats;
    stale = 2'(region_epoch_expected[0] + 1);
    first_event = ref_model.error_events.size();
    pulses = region[0].credit_pulses;
    note($sformatf(
         "%0d requests, %0d responses and %0d data beats with epoch %0d (current %0d)",
         requests,
         responses,
         beats,
         stale,
         region_epoch_expected[0]
         ));
    for (int i = 0; i < requests; i++)
      region[0].forced_q.push_back(stray_request(OP_READ_OWN, 8'(i), line_at('h7000 + i), stale));
    for (int i = 0; i < responses; i++) region[0].push_stale_rsp(stale, 8'(i));
    for (int i = 0; i < beats; i++) region[0].push_stale_dat(stale, 8'(i));
    while ((region[0].forced_q.size() != 0 || region[0].rsp_q.size() != 0 ||
            region[0].dat_q.size() != 0) && error_count == 0)
      tick();
    tick(30);
    if (ref_model.drop_stale[0] != total)
      fail($sformatf("%0d stale messages reached the port, %0d sent (testbench)",
                     ref_model.drop_stale[0], total));
    u_apb.read_expect(region_addr(0, RG_DROP_STALE), '1, total, "r0.DROP_STALE after the flood");
    u_apb.read_expect(region_addr(0, RG_DROP_ISOLATED), '1, 32'd0,
                      "r0.DROP_ISOLATED after the flood");
    u_apb.read_expect(REG_DROP_UNEXPECTED, '1, 32'd0, "DROP_UNEXPECTED after the flood");
    if (region[0].credit_pulses != pulses)
      fail($sformatf("%0d credits came back during the flood", region[0].credit_pulses - pulses));
    check_log("stale flood", first_event, 0, beats + responses == 0);

    note("region 0 still works");
    region_do(0, OP_READ_OWN, fresh_line());
    region_do(0, OP_WRITE_PARTIAL, fresh_line());
    wait_idle("region 0 after the flood");
    flush_and_compare();
  endtask

  task automatic test_stale_flood();
    stale_flood(1000, 0, 0);
  endtask

  task automatic test_stale_flood_mixed();
    stale_flood(400, 300, 300);
  endtask

  // Region 1 fails while the data of its read-own waits at its port: the line never left the
  // home, so the host reads it back unpoisoned
  task automatic test_fail_read_own_at_port();
    localparam int unsigned TIMEOUT = 300;
    cha_line_t modified;
    cha_line_t clean;
    line_data_t host_data;
    longint unsigned presented;
    longint unsigned failed_at;
    int unsigned waited;
    start();
    quiet_knobs();
    enable_region(1);
    u_apb.write(REG_TIMEOUT, TIMEOUT);
    u_apb.write(REG_IRQ_ENABLE, 32'h1 << 5);
    modified = fresh_line();
    clean = fresh_line();

    note("the host holds one line Modified");
    host_do(OP_READ_UNIQUE, modified);
    wait_host_state(modified, HOST_E);
    void'(host.store(modified));
    host_data = host.lines[modified].data;

    note("region 1 holds its data ready low and reads both lines");
    region[1].dat_ready_pct = 0;
    region_do(1, OP_READ_OWN, modified);
    region_do(1, OP_READ_OWN, clean);
    presented = 0;
    waited = 0;
    while (presented == 0 && waited < 2000) begin
      tick();
      waited++;
      if (region_dat_out_valid[1]) presented = cycle;
    end
    if (presented == 0) begin
      fail("no read data presented to region 1");
      return;
    end
    if (host.state_of(modified) != HOST_I) fail("the host was not snooped for the read-own");
    note($sformatf("region 1 read data waits at its port from cycle %0d", presented));

    watch_failure(1, TIMEOUT + 2000, failed_at);
    measure("expiry_after_data_presented", real'(failed_at - presented), "cycles",
            "TIMEOUT 300 to 308, plus up to 2 for the interrupt");
    if (failed_at - presented > TIMEOUT + 8 + 2)
      fail($sformatf("region 1 failed %0d cycles after its data was presented",
                     failed_at - presented));
    region[1].reset();
    region[1].dat_ready_pct = 100;
    wait_idle("region 1 failure");

    note("the host reads both lines back: its own data and memory data, unpoisoned");
    host_do(OP_READ_SHARED, modified);
    host_do(OP_READ_SHARED, clean);
    wait_idle("host reads");
    if (!host.last_grant_poison.exists(modified) || !host.last_grant_poison.exists(clean)) begin
      fail("the host reads were not answered");
      return;
    end
    if (host.last_grant_poison[modified] != '0)
      fail($sformatf("host line 0x%0h came back poisoned (%b) although region 1 never took it",
                     modified, host.last_grant_poison[modified]));
    else if (host.last_grant_data[modified] != host_data)
      fail("host line did not come back with the data the host wrote");
    if (host.last_grant_poison[clean] != '0)
      fail($sformatf("line 0x%0h came back poisoned (%b) although region 1 never took it",
                     clean, host.last_grant_poison[clean]));
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    flush_and_compare();
  endtask

  // A recall answer that arrives while the recall still waits at the region's port answers
  // nothing: it is dropped and logged, and the recall completes only on the answer that follows
  task automatic test_early_recall_answer();
    cha_line_t line;
    int unsigned recall_trk;
    int unsigned waited;
    start();
    quiet_knobs();
    enable_region(1);
    line = fresh_line();

    note("region 1 owns a line and stops taking snoops");
    region_do(1, OP_READ_OWN, line);
    wait_region_state(1, line, OWN_CLEAN);
    region[1].snp_ready_pct = 0;

    note("the host reads the line, so a recall waits at region 1's port");
    host_do(OP_READ_SHARED, line);
    waited = 0;
    while (!region_snp_valid[1] && waited < 200 && error_count == 0) begin
      tick();
      waited++;
    end
    if (!region_snp_valid[1]) fail("the recall never reached region 1's port");
    recall_trk = region_snp[1].trk_id;
    tick(5);

    note($sformatf("region 1 answers recall %0d before taking it", recall_trk));
    ref_model.unexpected_allowed = 1;
    region[1].push_rsp(RSP_SNP_ACK, 8'(recall_trk), KIND_SNOOP);
    tick(30);
    if (!region_snp_valid[1]) fail("the recall left region 1's port without a handshake");
    u_apb.read_expect(12'h044, '1, 32'd1, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, 1, recall_trk, addr_of(line), 1, "recall answer before the recall");
    if (ref_model.unexpected_allowed != 0)
      fail("the early answer did not reach the home (testbench)");

    note("region 1 takes the recall and answers it; the host gets the line");
    region[1].snp_ready_pct = 100;
    wait_idle("the recall and the host read");
    flush_and_compare();
  endtask
