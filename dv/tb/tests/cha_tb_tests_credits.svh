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
      if (ref_model.error_events[i].code == ERR_NO_CREDIT) codes++;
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
    expect_credit_registers(0, 0, "isolated");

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

  // Isolation at the end of a quiesce

  localparam int unsigned ISOLATION_LIMIT = 6000;
  localparam logic [TXN_ID_W-1:0] STRAY_TXN = 8'd240;
  localparam int unsigned FLOOD_IDS = 16;

  // Answers that carry a txn_id the tests below never hand to a request the home may take
  int unsigned stray_answers[NUM_REGIONS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_rsp_out_valid[r] && region_rsp_out_ready[r] &&
            region_rsp_out[r].txn_id >= STRAY_TXN)
          stray_answers[r]++;
        if (region_dat_out_valid[r] && region_dat_out_ready[r] &&
            region_dat_out[r].txn_id >= STRAY_TXN)
          stray_answers[r]++;
      end
    end
  end

  // Arm a region driver to present a request at its next epoch step
  task automatic arm_epoch_request(int unsigned r, cha_req_t req);
    case (r)
      0: g_region[0].u_region.send_at_epoch_change(req);
`ifdef CHA_FORMAL_SIZE
      default: g_region[1].u_region.send_at_epoch_change(req);
`else
      1: g_region[1].u_region.send_at_epoch_change(req);
      2: g_region[2].u_region.send_at_epoch_change(req);
      default: g_region[3].u_region.send_at_epoch_change(req);
`endif
    endcase
  endtask

  function automatic longint unsigned epoch_request_cycle(int unsigned r);
    case (r)
      0: return g_region[0].u_region.epoch_request_cycle;
`ifdef CHA_FORMAL_SIZE
      default: return g_region[1].u_region.epoch_request_cycle;
`else
      1: return g_region[1].u_region.epoch_request_cycle;
      2: return g_region[2].u_region.epoch_request_cycle;
      default: return g_region[3].u_region.epoch_request_cycle;
`endif
    endcase
  endfunction

  // Count the clock edges from the return of the quiesce write until the region's epoch
  // steps; the last edge ends the first cycle of the new epoch
  task automatic wait_epoch_step(int unsigned r, logic [EPOCH_W-1:0] old_epoch,
                                 output int unsigned edges);
    edges = 0;
    while (region_epoch[r] == old_epoch && edges < ISOLATION_LIMIT && error_count == 0) begin
      tick();
      edges++;
    end
    if (region_epoch[r] == old_epoch)
      fail($sformatf("region %0d: epoch still %0d %0d cycles after the quiesce command", r,
                     old_epoch, edges));
  endtask

  // Quiesce-done bit, STATE and the drop counters of a region isolated by a quiesce
  task automatic expect_quiesce_isolated(int unsigned r, string what);
    u_apb.read_expect(12'h020, 32'h1 << r, 32'h1 << r, $sformatf("%s: quiesce-done bit", what));
    u_apb.write(12'h020, 32'h1 << r);
    u_monitor.set_region_active(r, 0);
    u_apb.read_expect(u_apb.region_reg(r, RG_STATE), 32'h33,
                      {26'h0, 2'(region_epoch_expected[r]), 2'h0, REGION_ISOLATED},
                      $sformatf("%s: r%0d.STATE", what, r));
    u_apb.read_expect(u_apb.region_reg(r, RG_CREDIT_COUNT), '1, 32'h0,
                      $sformatf("%s: r%0d.CREDIT_COUNT", what, r));
    u_apb.read_expect(u_apb.region_reg(r, RG_DROP_ISOLATED), '1, 32'(ref_model.drop_isolated[r]),
                      $sformatf("%s: r%0d.DROP_ISOLATED", what, r));
    u_apb.read_expect(u_apb.region_reg(r, RG_DROP_STALE), '1, 32'(ref_model.drop_stale[r]),
                      $sformatf("%s: r%0d.DROP_STALE", what, r));
    u_apb.read_expect(u_apb.region_reg(r, RG_DROP_CREDIT), '1, 32'(ref_model.drop_credit[r]),
                      $sformatf("%s: r%0d.DROP_CREDIT", what, r));
  endtask

  // Re-enable a region isolated by a quiesce and have one read-own answered
  task automatic reenable_and_serve(int unsigned r);
    cha_line_t line;
    longint unsigned done;
    line = fresh_line();
    enable_region(r);
    done = region[r].completed;
    region_do(r, OP_READ_OWN, line);
    wait_idle($sformatf("a read-own of region %0d after its re-enable", r));
    if (region[r].completed != done + 1 || region[r].state_of(line) != OWN_CLEAN)
      fail($sformatf("region %0d: read-own after the re-enable not served", r));
  endtask

  // A region presents a request in the first cycle of the epoch that ends its quiesce,
  // which is dropped as isolated. A request one cycle earlier is taken and answered, and
  // the isolation waits for it.
  task automatic test_quiesce_request_at_isolation();
    int unsigned edges[NUM_REGIONS];
    int unsigned first_event;
    int unsigned isolated_events;
    longint unsigned step_cycle;
    longint unsigned done;
    logic [EPOCH_W-1:0] old_epoch;
    cha_line_t line;
    cha_req_t stray;
    start();
    quiet_knobs();
    for (int r = 1; r < NUM_REGIONS; r++) enable_region(r);
    for (int r = 1; r < NUM_REGIONS; r++) wait_region_quiet(r, REGION_CREDITS, "after the enable");
    first_event = ref_model.error_events.size();

    // Drop at the epoch step, on regions 1 and 3
    for (int r = 1; r < NUM_REGIONS; r += 2) begin
      note($sformatf("region %0d holds its credits and presents a read-own at its epoch step", r));
      old_epoch = region_epoch[r];
      stray = stray_request(OP_READ_OWN, STRAY_TXN, fresh_line(), cha_epoch_t'(old_epoch));
      arm_epoch_request(r, stray);
      u_apb.write(u_apb.region_reg(r, RG_CMD), CMD_QUIESCE);
      wait_epoch_step(r, old_epoch, edges[r]);
      step_cycle = cycle;
      tick(3);
      if (epoch_request_cycle(r) != step_cycle)
        fail($sformatf("region %0d: request in cycle %0d, epoch step in %0d (testbench)", r,
                       epoch_request_cycle(r), step_cycle));
      note($sformatf("region %0d: epoch %0d to %0d and the request %0d cycles after the write", r,
                     old_epoch, region_epoch[r], edges[r]));
      expect_quiesce_isolated(r, $sformatf("request at the isolation of region %0d", r));
      if (ref_model.drop_isolated[r] != 1)
        fail($sformatf("region %0d: the model counts %0d isolated drops, expected 1 (testbench)", r,
                       ref_model.drop_isolated[r]));
    end
    if (edges[1] != edges[3])
      fail($sformatf("idle quiesce of %0d cycles on region 1 and %0d on region 3 (testbench)",
                     edges[1], edges[3]));
    isolated_events = 0;
    for (int i = first_event; i < ref_model.error_events.size(); i++)
      if (ref_model.error_events[i].code == ERR_ISOLATED) isolated_events++;
    if (isolated_events != 2)
      fail($sformatf("%0d ERR_ISOLATED events in the model, expected 2 (testbench)",
                     isolated_events));

    // Request one cycle before the epoch step, on region 2
    note($sformatf("region 2 spends a held credit %0d cycles after its quiesce write",
                   edges[1] - 1));
    line = fresh_line();
    done = region[2].completed;
    old_epoch = region_epoch[2];
    u_apb.write(u_apb.region_reg(2, RG_CMD), CMD_QUIESCE);
    tick(edges[1] - 3);
    @(negedge clk);
    region_do(2, OP_READ_OWN, line);
    tick(2);
    if (!region_req_valid[2] || region_req[2].addr != addr_of(line) ||
        region_epoch[2] != old_epoch)
      fail($sformatf("region 2: read-own not presented %0d cycles after the write (testbench)",
                     edges[1] - 1));
    tick();
    if (region_epoch[2] != old_epoch)
      fail("region 2 isolated in the cycle after it presented a read-own on a held credit");
    wait_epoch_step(2, old_epoch, edges[2]);
    edges[2] += edges[1];
    note($sformatf("region 2 isolated %0d cycles after the quiesce write", edges[2]));
    expect_quiesce_isolated(2, "request before the isolation");
    if (region[2].completed != done + 1 || !region[2].idle())
      fail("region 2: the read-own sent before the isolation was not answered");
    if (!region[2].snoops_seen.exists(line))
      fail("region 2: the line granted during the quiesce was not recalled before the isolation");

    note("every region is enabled again and served");
    for (int r = 1; r < NUM_REGIONS; r++) reenable_and_serve(r);
    check_log("requests at the isolation", first_event, 0, 1);
    flush_and_compare();
    for (int r = 0; r < NUM_REGIONS; r++)
      if (stray_answers[r] != 0)
        fail($sformatf("region %0d: %0d answers to a dropped request", r, stray_answers[r]));
  endtask

  // Keep a region's request valid high with requests that the home must drop, until the
  // epoch steps. Returns the cycles from started to the step.
  task automatic flood_until_isolated(int unsigned r, cha_epoch_t epoch, cha_line_t line,
                                      longint unsigned started, output longint unsigned cycles);
    logic [EPOCH_W-1:0] old_epoch;
    int unsigned sent;
    int unsigned gaps;
    bit stepped;
    old_epoch = region_epoch[r];
    sent = 0;
    gaps = 0;
    stepped = 0;
    @(negedge clk);
    while (!stepped && cycle - started < ISOLATION_LIMIT && error_count == 0) begin
      while (region[r].forced_q.size() < 2) begin
        region[r].forced_q.push_back(stray_request(OP_READ_OWN,
                                                   STRAY_TXN + TXN_ID_W'(sent % FLOOD_IDS),
                                                   line, epoch));
        sent++;
      end
      tick();
      stepped = region_epoch[r] != old_epoch;
      if (sent > 2 && !region_req_valid[r]) gaps++;
      @(negedge clk);
    end
    cycles = cycle - started;
    if (!stepped) begin
      fail($sformatf("region %0d not isolated within %0d cycles of its quiesce command", r,
                     ISOLATION_LIMIT));
      return;
    end
    while (region[r].forced_q.size() != 0) tick();
    tick(3);
    if (gaps != 0)
      fail($sformatf("region %0d: request valid low in %0d cycles of the flood (testbench)", r,
                     gaps));
    note($sformatf("region %0d: %0d requests sent, isolated %0d cycles after the quiesce write",
                   r, sent, cycles));
  endtask

  // A region whose request valid stays high through a quiesce, with every request dropped,
  // is still isolated, and can be enabled and served again
  task automatic test_quiesce_stuck_request();
    int unsigned first_event;
    logic [APB_DATA_W-1:0] status;
    longint unsigned started;
    longint unsigned cycles;
    int unsigned waited;
    cha_epoch_t stale;
    start();
    quiet_knobs();
    for (int r = 1; r < 3; r++) enable_region(r);
    for (int r = 1; r < 3; r++) wait_region_quiet(r, REGION_CREDITS, "after the enable");

    note("region 1 spends its 8 held credits after the quiesce, then sends without a credit");
    first_event = ref_model.error_events.size();
    u_apb.write(12'h024, 32'h1 << 1);
    u_apb.write(u_apb.region_reg(1, RG_CMD), CMD_QUIESCE);
    started = cycle - 1;
    for (int i = 0; i < REGION_CREDITS; i++) region_do(1, OP_READ_OWN, fresh_line());
    waited = 0;
    while ((region[1].credits != 0 || region[1].req_q.size() != 0) && waited < 100) begin
      tick();
      waited++;
    end
    if (region[1].credits != 0) fail("region 1 did not spend its held credits (testbench)");
    flood_until_isolated(1, cha_epoch_t'(region_epoch[1]), fresh_line(), started, cycles);
    wait_idle("the read-owns of region 1");
    expect_quiesce_isolated(1, "flood without a credit");
    note($sformatf("region 1: %0d requests dropped without a credit and %0d as isolated",
                   ref_model.drop_credit[1], ref_model.drop_isolated[1]));
    if (ref_model.drop_credit[1] == 0 || ref_model.drop_isolated[1] == 0)
      fail($sformatf("region 1: %0d credit drops and %0d isolated drops, both expected (testbench)",
                     ref_model.drop_credit[1], ref_model.drop_isolated[1]));
    check_log("flood without a credit", first_event, 0, 1);
    u_apb.write(12'h024, 32'h0);
    reenable_and_serve(1);

    note("region 2 holds 8 credits and sends every request with a stale epoch through a quiesce");
    u_apb.read(REG_ERRLOG_STATUS, status);
    first_event = ref_model.error_events.size();
    stale = cha_epoch_t'(region_epoch[2] - 1);
    u_apb.write(12'h024, 32'h1 << 2);
    u_apb.write(u_apb.region_reg(2, RG_CMD), CMD_QUIESCE);
    started = cycle - 1;
    flood_until_isolated(2, stale, fresh_line(), started, cycles);
    expect_quiesce_isolated(2, "flood with a stale epoch");
    note($sformatf("region 2: %0d requests dropped as stale and %0d as isolated",
                   ref_model.drop_stale[2], ref_model.drop_isolated[2]));
    if (ref_model.drop_stale[2] == 0 || ref_model.drop_isolated[2] == 0 ||
        ref_model.drop_credit[2] != 0)
      fail($sformatf("region 2: %0d stale, %0d isolated and %0d credit drops (testbench)",
                     ref_model.drop_stale[2], ref_model.drop_isolated[2],
                     ref_model.drop_credit[2]));
    check_log("flood with a stale epoch", first_event, status[31:16], 1);
    u_apb.write(12'h024, 32'h0);
    reenable_and_serve(2);
    flush_and_compare();
    for (int r = 0; r < NUM_REGIONS; r++)
      if (stray_answers[r] != 0)
        fail($sformatf("region %0d: %0d answers to a dropped request", r, stray_answers[r]));
  endtask
