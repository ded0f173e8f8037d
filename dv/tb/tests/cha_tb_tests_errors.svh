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
  // Directed cases from dv/tests/cases
