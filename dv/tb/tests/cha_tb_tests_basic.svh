// Reset and basic tests

  // A host request held from the first cycle after reset is taken only after the filter clear
  task automatic test_reset_first_cycle();
    cha_line_t line;
    logic [APB_DATA_W-1:0] id;
    longint unsigned accepted_at;
    longint unsigned released;
    longint unsigned start_count;
    cha_req_t stray;
    int unsigned waited;
    apply_reset(10);
    released = cycle;
    line = fresh_line();
    start_count = host_accepts;
    host_do(OP_READ_SHARED, line);
    u_apb.read(12'h000, id);
    if (id !== ID_VALUE) fail($sformatf("ID read in the first cycles after reset is 0x%08h", id));
    waited = 0;
    while (host_accepts == start_count && waited < 2 * SF_SETS) begin
      tick();
      waited++;
    end
    tick();
    accepted_at = u_monitor.first_host_accept_edge;
    if (host_accepts == start_count) fail("the held host request was never taken");
    else if (accepted_at <= SF_SETS)
      fail($sformatf(
           "host request taken at rising edge %0d after reset, before the filter clear", accepted_at
           ));
    note($sformatf(
         "held host request taken at rising edge %0d after reset (first allowed %0d)",
         accepted_at,
         SF_SETS + 1
         ));
    wait_idle("the first request");

    // A region request while isolated is dropped and counted
    stray = '0;
    stray.opcode = OP_READ_OWN;
    stray.addr = addr_of(fresh_line());
    g_region[0].u_region.send_forced(stray);
    tick(20);
    u_apb.read_expect(12'h134, 32'hffffffff, 32'h1, "region 0 DROP_ISOLATED");
    flush_and_compare();
  endtask

  // Each host opcode once
  task automatic test_host_basic();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t d;
    start();
    a = fresh_line();
    b = fresh_line();
    c = fresh_line();
    d = fresh_line();
    note("read-shared, clean-unique, store, writeback");
    host_do(OP_READ_SHARED, a);
    wait_host_state(a, HOST_S);
    host_do(OP_CLEAN_UNIQUE, a);
    wait_host_state(a, HOST_E);
    void'(host.store(a));
    host_do(OP_WRITEBACK, a);
    wait_idle("writeback");
    note("read-unique and evict");
    host_do(OP_READ_UNIQUE, b);
    wait_host_state(b, HOST_E);
    host_do(OP_EVICT, b);
    note("read-shared and evict");
    host_do(OP_READ_SHARED, c);
    wait_host_state(c, HOST_S);
    host_do(OP_EVICT, c);
    note("read-unique, store, writeback, read back");
    host_do(OP_READ_UNIQUE, d);
    wait_host_state(d, HOST_E);
    void'(host.store(d));
    host_do(OP_WRITEBACK, d);
    wait_idle("second writeback");
    host_do(OP_READ_SHARED, d);
    host_do(OP_READ_SHARED, a);
    wait_idle("read back");
    if (host.error_answers != 0) fail("host got error answers to legal requests");
    flush_and_compare();
  endtask

  // Each region opcode once after an APB enable
  task automatic test_region_basic();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    start();
    enable_region(0);
    a = fresh_line();
    b = fresh_line();
    c = fresh_line();
    region[0].partial_wb_pct = 100;
    note("read-own, store, partial writeback");
    region_do(0, OP_READ_OWN, a);
    wait_region_state(0, a, OWN_CLEAN);
    void'(region[0].store(a));
    region_do(0, OP_WRITEBACK, a);
    wait_idle("region writeback");
    note("read-own and evict");
    region_do(0, OP_READ_OWN, b);
    wait_region_state(0, b, OWN_CLEAN);
    region_do(0, OP_EVICT, b);
    note("write-partial to an untracked line");
    region_do(0, OP_WRITE_PARTIAL, c);
    wait_idle("write-partial");
    note("host reads the written lines, region 0 takes one back");
    host_do(OP_READ_SHARED, a);
    host_do(OP_READ_SHARED, c);
    wait_idle("host reads");
    region_do(0, OP_READ_OWN, c);
    wait_idle("read-own of a host-present line");
    if (host.snoops_seen.exists(c) == 0) fail("read-own of a host-present line sent no snoop");
    if (region[0].error_answers != 0) fail("region 0 got error answers to legal requests");
    flush_and_compare();
  endtask

  // Reset in mid-traffic with the neighbours reset too, then traffic again
  task automatic test_reset_mid_traffic();
    start();
    enable_region(0);
    noisy_knobs();
    host.pool = make_pool(64, 'h400, 256);
    region[0].pool = host.pool;
    host.issue_pct = 50;
    region[0].issue_pct = 50;
    host.random_on = 1;
    region[0].random_on = 1;
    tick(3000);
    note($sformatf(
         "reset with %0d host and %0d region requests outstanding",
         host.outstanding,
         region[0].outstanding
         ));
    apply_reset(20);
    wait_filter_clear();
    enable_region(0);
    tick(4000);
    quiet_knobs();
    flush_and_compare();
  endtask
