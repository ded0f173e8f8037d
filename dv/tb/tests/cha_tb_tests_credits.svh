// Credit overrun tests

  localparam int unsigned OVERRUN = 4;
  localparam int unsigned CREDIT_WAIT_LIMIT = 20000;

  // Host and regions 1 to 3 on lines of their own, region 0 at full rate when asked
  task automatic credit_traffic(bit on, bit region0);
    if (on && host.pool.size() == 0) begin
      host.pool = make_pool(64, 'h4000, 1024);
      for (int r = 0; r < NUM_REGIONS; r++)
        region[r].pool = make_pool(48, 'h8000 + r * 'h1000, 512);
    end
    host.issue_pct = 40;
    host.random_on = on;
    for (int r = 1; r < NUM_REGIONS; r++) begin
      region[r].issue_pct = 40;
      region[r].random_on = on;
    end
    region[0].issue_pct = 100;
    region[0].random_on = on && region0;
  endtask

  // Wait until a region has sent nothing for a while and holds every credit it can
  task automatic wait_region_quiet(int unsigned r, int unsigned credits, string what);
    int unsigned waited;
    waited = 0;
    while ((!region[r].idle() || region[r].credits != credits) && waited < CREDIT_WAIT_LIMIT &&
           error_count == 0) begin
      tick();
      waited++;
    end
    if (!region[r].idle() || region[r].credits != credits)
      fail($sformatf("%s: region %0d not idle with %0d credits after %0d cycles (holds %0d)", what,
                     r, credits, waited, region[r].credits));
    tick(20);
  endtask

  // DROP_CREDIT and CREDIT_COUNT at a quiet point, against the test's and the model's counts
  task automatic expect_credit_registers(int unsigned r, int unsigned count, string what);
    if (u_monitor.home_credit_q[r] != count)
      fail($sformatf("%s: credit model of region %0d holds %0d, the test expects %0d (testbench)",
                     what, r, u_monitor.home_credit_q[r], count));
    u_apb.read_expect(u_apb.region_reg(r, RG_DROP_CREDIT), '1, 32'(ref_model.drop_credit[r]),
                      $sformatf("%s: r%0d.DROP_CREDIT", what, r));
    u_apb.read_expect(u_apb.region_reg(r, RG_CREDIT_COUNT), '1, 32'(count),
                      $sformatf("%s: r%0d.CREDIT_COUNT", what, r));
  endtask

  // Let region 0 send OVERRUN requests without a credit, each as soon as it holds none. With
  // top_up set it also keeps read-owns and write-partials of fresh lines queued, which fill the
  // trackers against the memory latency so that its credits run out.
  task automatic overrun_region0(string what, bit top_up);
    int unsigned waited;
    int unsigned sent;
    longint unsigned drops_before;
    drops_before = ref_model.drop_credit[0];
    region[0].credit_fault = OVERRUN;
    waited = 0;
    sent = 0;
    while (region[0].credit_fault != 0 && waited < CREDIT_WAIT_LIMIT && error_count == 0) begin
      if (top_up && region[0].req_q.size() < 2) begin
        region_do(0, (sent % 4 == 3) ? OP_WRITE_PARTIAL : OP_READ_OWN, fresh_line());
        sent++;
      end
      tick();
      waited++;
    end
    if (region[0].credit_fault != 0)
      fail($sformatf("%s: region 0 sent only %0d of %0d requests without a credit", what,
                     OVERRUN - region[0].credit_fault, OVERRUN));
    tick(2);
    note($sformatf("%s: %0d requests sent without a credit, %0d dropped by the credit model",
                   what, OVERRUN, ref_model.drop_credit[0] - drops_before));
    if (ref_model.drop_credit[0] - drops_before != OVERRUN)
      fail($sformatf("%s: the credit model dropped %0d of the %0d overrun requests (testbench)",
                     what, ref_model.drop_credit[0] - drops_before, OVERRUN));
  endtask

  // Every record since first_event, and the drop count of every region
  task automatic check_credit_drops(string what, int unsigned first_event);
    int unsigned codes;
    codes = 0;
    for (int i = first_event; i < ref_model.error_events.size(); i++)
      if (ref_model.error_events[i].code == ERR_CODE_NO_CREDIT) codes++;
    if (codes != OVERRUN)
      fail($sformatf("%s: %0d credit drops expected in the log, the test sent %0d (testbench)",
                     what, codes, OVERRUN));
    check_log(what, first_event, 0, 1);
    for (int r = 0; r < NUM_REGIONS; r++)
      u_apb.read_expect(u_apb.region_reg(r, RG_DROP_CREDIT), '1, 32'(ref_model.drop_credit[r]),
                        $sformatf("%s: r%0d.DROP_CREDIT", what, r));
  endtask

  // A region sends requests beyond its credits while active, with traffic everywhere
  task automatic test_credit_overrun_active();
    int unsigned first_event;
    start();
    noisy_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    wait_region_quiet(0, REGION_CREDITS, "after the enable");
    for (int r = 0; r < NUM_REGIONS; r++)
      expect_credit_registers(r, REGION_CREDITS, "after the enable");
    first_event = ref_model.error_events.size();

    note("host and regions 1 to 3 run traffic, region 0 at full rate");
    credit_traffic(1, 1);
    tick(1500);
    overrun_region0("active", 1);
    tick(1500);

    note("traffic stops; every other request must have been answered");
    credit_traffic(0, 0);
    wait_idle("traffic after the overrun");
    tick(30);
    for (int r = 0; r < NUM_REGIONS; r++) expect_credit_registers(r, REGION_CREDITS, "quiet");
    check_credit_drops("active overrun", first_event);
    flush_and_compare();
  endtask

  // A quiescing region spends its held credits behind the walk and sends more
  task automatic test_credit_overrun_quiesce();
    localparam int unsigned OWNED = 1024;
    int unsigned first_event;
    bit seen;
    logic [APB_DATA_W-1:0] state;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    note($sformatf("region 0 takes %0d lines and dirties them", OWNED));
    fill_region(0, 'h10000, OWNED);
    credit_traffic(1, 0);
    tick(500);
    wait_region_quiet(0, REGION_CREDITS, "before the quiesce");
    expect_credit_registers(0, REGION_CREDITS, "before the quiesce");
    first_event = ref_model.error_events.size();

    note("quiesce region 0; once the walk runs it sends its 8 held credits and 4 more");
    u_apb.write(12'h024, 32'h1);
    u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
    tick(200);
    for (int i = 0; i < REGION_CREDITS + OVERRUN; i++)
      region_do(0, (i % 2) ? OP_WRITE_PARTIAL : OP_READ_OWN, fresh_line());
    overrun_region0("quiescing", 0);
    u_apb.read(u_apb.region_reg(0, 12'h000), state);
    if (state[1:0] != REGION_QUIESCING)
      fail($sformatf("region 0 STATE 0x%0h while its walk should still run", state));

    wait_irq(32'h1, 60000, "the quiesce of region 0", seen);
    u_monitor.set_region_active(0, 0);
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 isolated while it holds %0d lines", region[0].held_lines()));
    if (!region[0].idle()) fail("region 0 isolated with requests unanswered");

    note("traffic stops; the isolated region holds no credit at the home");
    credit_traffic(0, 0);
    wait_idle("traffic after the quiesce");
    tick(30);
    expect_credit_registers(0, 0, "isolated");
    check_credit_drops("quiescing overrun", first_event);
    flush_and_compare();
  endtask

  // Overrun after a re-enable in mid-traffic: the count is loaded full at the enable,
  // whatever the region left unspent when it was isolated
  task automatic test_credit_overrun_reenable();
    localparam int unsigned SPENT = (REGION_CREDITS > 3) ? 3 : 1;
    int unsigned first_event;
    bit seen;
    start();
    noisy_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    wait_region_quiet(0, REGION_CREDITS, "after the enable");
    first_event = ref_model.error_events.size();

    note("every requester runs traffic, then region 0 stops and is quiesced");
    credit_traffic(1, 1);
    tick(2000);
    region[0].random_on = 0;
    wait_region_quiet(0, REGION_CREDITS, "before the quiesce");
    expect_credit_registers(0, REGION_CREDITS, "before the quiesce");
    u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
    for (int i = 0; i < SPENT; i++) region_do(0, OP_READ_OWN, fresh_line());
    wait_irq(32'h1, 60000, "the quiesce of region 0", seen);
    u_monitor.set_region_active(0, 0);
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 isolated while it holds %0d lines", region[0].held_lines()));
    expect_credit_registers(0, REGION_CREDITS - SPENT, "isolated");

    note("re-enable region 0 while the others run, then overrun its credits");
    region[0].pool = make_pool(48, 'hc000, 512);
    enable_region(0);
    wait_region_quiet(0, REGION_CREDITS, "after the re-enable");
    expect_credit_registers(0, REGION_CREDITS, "after the re-enable");
    region[0].random_on = 1;
    tick(500);
    overrun_region0("re-enabled", 1);
    tick(1500);

    credit_traffic(0, 0);
    wait_idle("traffic after the overrun");
    tick(30);
    for (int r = 0; r < NUM_REGIONS; r++) expect_credit_registers(r, REGION_CREDITS, "quiet");
    check_credit_drops("overrun after a re-enable", first_event);
    flush_and_compare();
  endtask
