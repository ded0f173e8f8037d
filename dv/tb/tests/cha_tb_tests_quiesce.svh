// Quiesce, drain and reload tests

  // Quiesce a region that owns lines while others run, re-enable it, then wrap its epoch
  task automatic test_quiesce_reenable();
    line_list_t owned;
    line_list_t host_lines;
    longint unsigned started;
    longint unsigned drained;
    int unsigned waited;
    cha_req_t stray;
    logic [APB_DATA_W-1:0] state;
    start();
    enable_region(0);
    enable_region(1);
    noisy_knobs();
    u_apb.write(12'h024, 32'h1);

    note("region 0 takes 300 lines and dirties half of them");
    owned = make_pool(300, 'h900, 2048);
    foreach (owned[i]) begin
      region_do(0, OP_READ_OWN, owned[i]);
      while (region[0].req_q.size() > 4) tick();
    end
    wait_idle("region 0 reads");
    foreach (owned[i]) if (i % 2 == 0) void'(region[0].store(owned[i]));

    note("host and region 1 run random traffic, the host also on 16 of region 0's lines");
    host_lines = make_pool(48, 'h2000, 512);
    for (int i = 0; i < 16; i++) host_lines.push_back(owned[i]);
    host.pool = host_lines;
    host.issue_pct = 30;
    host.random_on = 1;
    region[1].pool = make_pool(48, 'h2800, 512);
    region[1].issue_pct = 30;
    region[1].random_on = 1;
    tick(500);

    note("quiesce region 0 with two requests sent on its held credits");
    @(negedge clk);
    region_do(0, OP_READ_OWN, fresh_line());
    region_do(0, OP_WRITE_PARTIAL, owned[20]);
    u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
    started = cycle;
    waited  = 0;
    while (irq !== 1'b1 && waited < 40000 && error_count == 0) begin
      tick();
      waited++;
    end
    drained = cycle - started;
    if (irq !== 1'b1) fail($sformatf("region 0 not isolated %0d cycles after quiesce", waited));
    note($sformatf("region 0 isolated %0d cycles after the quiesce write", drained));
    u_monitor.set_region_active(0, 0);
    u_apb.read(u_apb.region_reg(0, 12'h000), state);
    if (state[1:0] != REGION_ISOLATED || state[5:4] != region_epoch_expected[0])
      fail($sformatf(
           "region 0 STATE 0x%0h after quiesce, expected isolated with epoch %0d",
           state,
           region_epoch_expected[0]
           ));
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 still holds %0d lines after its quiesce", region[0].held_lines()));
    if (!region[0].idle()) fail("region 0 has requests unanswered after its quiesce");
    u_apb.write(12'h020, 32'h1);

    note("re-enable region 0 with a new window and run it again");
    enable_region_window(0, line_at('h900), line_at('hfff));
    region[0].pool = make_pool(48, 'h900, 256);
    region[0].issue_pct = 30;
    region[0].random_on = 1;
    tick(3000);
    host.random_on = 0;
    for (int r = 0; r < NUM_REGIONS; r++) region[r].random_on = 0;
    wait_idle("traffic after re-enable");
    void'(region[0].flush());
    wait_idle("region 0 flush");

    note("three more quiesce and enable rounds, two epoch steps each: the fifth enable gives 1");
    for (int round = 0; round < 3 && error_count == 0; round++) begin
      u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
      waited = 0;
      while (irq !== 1'b1 && waited < 40000 && error_count == 0) begin
        tick();
        waited++;
      end
      if (irq !== 1'b1) fail($sformatf("region 0 not isolated in round %0d", round));
      u_monitor.set_region_active(0, 0);
      u_apb.write(12'h020, 32'h1);
      enable_region(0);
    end
    if (region_epoch_expected[0] != 1) fail("epoch bookkeeping did not wrap to 1 (testbench)");

    note("a request carrying the epoch before the wrap is dropped");
    stray = '0;
    stray.opcode = OP_READ_OWN;
    stray.txn_id = 8'd220;
    stray.addr = addr_of(line_at('h950));
    stray.epoch = 2'd0;
    @(negedge clk);
    g_region[0].u_region.send_forced(stray);
    tick(50);
    u_apb.read_expect(u_apb.region_reg(0, 12'h030), '1, 32'h1, "region 0 DROP_STALE");
    region_do(0, OP_READ_OWN, line_at('h951));
    wait_idle("read-own after the wrap");
    quiet_knobs();
    flush_and_compare();
  endtask

  // Fill a region with lines spread evenly over the filter sets, dirty or clean
  task automatic fill_region(int unsigned r, longint unsigned base_index, int unsigned count,
                             bit dirty = 1);
    for (int i = 0; i < count && error_count == 0; i++) begin
      region_do(r, OP_READ_OWN, line_at(base_index + i));
      while (region[r].req_q.size() > 4) tick();
    end
    wait_idle("region fill", 100000);
    if (dirty) for (int i = 0; i < count; i++) void'(region[r].store(line_at(base_index + i)));
  endtask

  // Quiesce region r and return the cycles from the CMD write to the quiesce-done bit
  task automatic quiesce_and_time(int unsigned r, output longint unsigned cycles);
    longint unsigned started;
    int unsigned waited;
    u_apb.write(12'h024, 32'h1 << r);
    tick(3);
    @(negedge clk);
    u_apb.write(u_apb.region_reg(r, 12'h004), 32'h1);
    started = cycle - 1;
    waited  = 0;
    while (irq !== 1'b1 && waited < 60000 && error_count == 0) begin
      tick();
      waited++;
    end
    if (irq !== 1'b1)
      fail($sformatf("region %0d not isolated %0d cycles after quiesce", r, waited));
    cycles = cycle - started;
    u_monitor.set_region_active(r, 0);
    u_apb.write(12'h020, 32'h1 << r);
    u_apb.write(12'h024, 32'h0);
  endtask

  // A region owning 2,048 lines drains within 6,000 cycles, dirty or clean
  task automatic test_drain(bit dirty);
    localparam int unsigned LINES = 2048;
    localparam longint unsigned TARGET = 6000;
    longint unsigned cycles;
    string kind;
    kind = dirty ? "dirty" : "clean";
    start();
    quiet_knobs();
    enable_region(0);
    note($sformatf("region 0 takes 2,048 lines, four in every filter set, all %s", kind));
    fill_region(0, 'h10000, LINES, dirty);
    note($sformatf("region 0 holds %0d lines", region[0].held_lines()));
    quiesce_and_time(0, cycles);
    measure(dirty ? "drain_2048_lines" : "drain_2048_clean_lines", real'(cycles), "cycles",
            "within 6,000 cycles");
    if (cycles > TARGET) fail($sformatf("2,048 %s lines drained in %0d cycles", kind, cycles));
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 still holds %0d lines after the drain", region[0].held_lines()));
    flush_and_compare();
  endtask

  // A quiescing region spends every held credit on a read-own to a set the walk has passed,
  // one at a time over the drain, each once the line of the one before has been recalled.
  // Each line is recalled behind its read-own, so the region owns nothing at isolation and
  // the drain stays within its target.
  task automatic test_quiesce_read_own_behind_walk();
    localparam int unsigned LINES = 2048;
    localparam longint unsigned TARGET = 6000;
    localparam int unsigned SPACING = 220;
    cha_line_t late[$];
    bit stored[$];
    longint unsigned started;
    longint unsigned cycles;
    int unsigned waited;
    int unsigned recalled;
    int unsigned set;
    start();
    quiet_knobs();
    enable_region(0);
    note("region 0 takes 2,048 lines, four in every filter set, and dirties them all");
    fill_region(0, 'h10000, LINES);

    note($sformatf("quiesce region 0; every %0d recalls it spends a credit behind the walk",
                   SPACING));
    u_apb.write(12'h024, 32'h1);
    tick(3);
    @(negedge clk);
    u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
    started = cycle - 1;
    waited  = 0;
    while (irq !== 1'b1 && waited < 60000 && error_count == 0) begin
      // Recalls arrive in set order, four lines a set, so a set well below a quarter of the
      // recall count has been read by the walk
      recalled = region[0].snoops_seen.size();
      if (late.size() < REGION_CREDITS && recalled >= SPACING * (late.size() + 1)
          && (late.size() == 0 || region[0].snoops_seen.exists(late[$]))) begin
        set = (recalled / 4 - 8) % SF_SETS;
        late.push_back(line_at('h40000 + SF_SETS * late.size() + set));
        stored.push_back(0);
        note($sformatf("read-own %0d of line 0x%0h in set %0d after %0d recalls", late.size(),
                       late[$], set, recalled));
        region_do(0, OP_READ_OWN, late[$]);
      end
      foreach (late[i]) begin
        if (!stored[i] && region[0].state_of(late[i]) == OWN_CLEAN) begin
          void'(region[0].store(late[i]));
          stored[i] = 1;
        end
      end
      tick();
      waited++;
    end
    cycles = cycle - started;
    if (irq !== 1'b1) fail("region 0 not isolated after its late read-owns");
    u_monitor.set_region_active(0, 0);
    u_apb.write(12'h020, 32'h1);
    u_apb.write(12'h024, 32'h0);
    if (late.size() != REGION_CREDITS)
      fail($sformatf("only %0d of %0d late read-owns were sent", late.size(), REGION_CREDITS));
    foreach (stored[i])
      if (!stored[i]) fail($sformatf("late line 0x%0h was never granted and dirtied", late[i]));
    measure("drain_2048_lines_late_read_owns", real'(cycles), "cycles", "within 6,000 cycles");
    if (cycles > TARGET)
      fail($sformatf("drain with %0d late read-owns took %0d cycles", late.size(), cycles));
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 isolated while it holds %0d lines", region[0].held_lines()));

    note("the host reads back every late line");
    foreach (late[i]) host_do(OP_READ_SHARED, late[i]);
    wait_idle("host reads of the late lines");
    flush_and_compare();
  endtask

  // Memory write traffic, counted for the loaded drain figures
  longint unsigned axi_w_beats;
  longint unsigned axi_aw_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_w_valid && axi_w_ready) axi_w_beats++;
      if (axi_aw_valid && axi_aw_ready) axi_aw_count++;
    end
  end

  // Stress workload of one region: read-own and writeback alternating, on its own lines
  bit workload_wb_next[NUM_REGIONS];

  function automatic void workload_step(int unsigned r, line_list_t lines);
    string why;
    bit issued;
    for (int tries = 0; tries < 2 && region[r].req_q.size() < 2; tries++) begin
      issued = 0;
      foreach (lines[i]) begin
        if (issued || region[r].busy(lines[i])) continue;
        if (workload_wb_next[r] && region[r].state_of(lines[i]) != OWN_I) begin
          void'(region[r].store(lines[i]));
          issued = region[r].issue(OP_WRITEBACK, lines[i], why);
        end else if (!workload_wb_next[r] && region[r].state_of(lines[i]) == OWN_I) begin
          issued = region[r].issue(OP_READ_OWN, lines[i], why);
        end
      end
      workload_wb_next[r] = !workload_wb_next[r];
    end
  endfunction

  // Run the other regions' workload for one cycle
  task automatic drain_workload_tick(bit stress, line_list_t work[NUM_REGIONS]);
    if (stress) for (int r = 1; r < NUM_REGIONS; r++) workload_step(r, work[r]);
    tick();
  endtask

  // Drain region 0 while the other regions run the test plan's workload. Throughput of the
  // other regions is measured with the same workload unloaded and during the drain. The
  // stress workload alternates read-own and writeback, and its drain is reported against the
  // memory write bandwidth bound rather than the drain target. With w_busy_gate set, a dirty
  // drain is judged on W occupancy and kept throughput, and its time is only reported.
  task automatic test_drain_loaded(bit stress, bit dirty = 1, bit w_busy_gate = 0);
    localparam int unsigned LINES = 2048;
    localparam int unsigned WORK_LINES = 128;
    localparam int unsigned UNLOADED_CYCLES = 6000;
    localparam longint unsigned DRAIN_TARGET = 6000;
    localparam real TARGET = 0.60;
    localparam real W_BUSY_TARGET = 0.95;
    line_list_t work[NUM_REGIONS];
    longint unsigned done_before[NUM_REGIONS];
    longint unsigned done_after[NUM_REGIONS];
    string missed[$];
    real unloaded[NUM_REGIONS];
    real loaded[NUM_REGIONS];
    real ratio;
    real w_unloaded;
    real w_loaded;
    real w_bound;
    longint unsigned w_before;
    longint unsigned aw_before;
    longint unsigned started;
    longint unsigned drain_cycles;
    int unsigned waited;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    note($sformatf("region 0 takes 2,048 lines, %s", dirty ? "all dirty" : "all clean"));
    fill_region(0, 'h10000, LINES, dirty);
    for (int r = 1; r < NUM_REGIONS; r++)
      for (int i = 0; i < WORK_LINES; i++) work[r].push_back(line_at('h20000 + 'h1000 * r + i));
    if (!stress) begin
      for (int r = 1; r < NUM_REGIONS; r++) begin
        region[r].pool = work[r];
        region[r].issue_pct = 100;
        region[r].random_on = 1;
      end
    end

    note($sformatf("unloaded: regions 1 to 3 run the %s workload for 6,000 cycles",
                   stress ? "stress" : "mixed"));
    for (int i = 0; i < 500; i++) drain_workload_tick(stress, work);
    for (int r = 1; r < NUM_REGIONS; r++) done_before[r] = region[r].completed;
    w_before  = axi_w_beats;
    aw_before = axi_aw_count;
    for (int i = 0; i < UNLOADED_CYCLES; i++) drain_workload_tick(stress, work);
    for (int r = 1; r < NUM_REGIONS; r++)
      unloaded[r] = 1000.0 * real'(region[r].completed - done_before[r]) / real'(UNLOADED_CYCLES);
    w_unloaded = real'(axi_w_beats - w_before) / real'(UNLOADED_CYCLES);
    note($sformatf("unloaded: %0.3f W beats and %0.3f AW a cycle", w_unloaded,
                   real'(axi_aw_count - aw_before) / real'(UNLOADED_CYCLES)));

    note("loaded: the same workload while region 0 drains");
    u_apb.write(12'h024, 32'h1);
    tick(3);
    for (int r = 1; r < NUM_REGIONS; r++) done_before[r] = region[r].completed;
    @(negedge clk);
    u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
    started   = cycle - 1;
    w_before  = axi_w_beats;
    aw_before = axi_aw_count;
    waited    = 0;
    while (irq !== 1'b1 && waited < 60000 && error_count == 0) begin
      drain_workload_tick(stress, work);
      waited++;
    end
    drain_cycles = cycle - started;
    for (int r = 1; r < NUM_REGIONS; r++) done_after[r] = region[r].completed;
    if (irq !== 1'b1) fail("region 0 not isolated during the loaded drain");
    w_loaded = real'(axi_w_beats - w_before) / real'(drain_cycles);
    note($sformatf("during the drain: %0d W beats and %0d AW, %0.3f W beats a cycle",
                   axi_w_beats - w_before, axi_aw_count - aw_before, w_loaded));
    u_monitor.set_region_active(0, 0);
    u_apb.write(12'h020, 32'h1);
    u_apb.write(12'h024, 32'h0);

    // The drain's 4,096 beats and 60% of the others' own writes share one W beat a cycle
    w_bound = 2.0 * LINES / (1.0 - TARGET * w_unloaded);
    if (dirty)
      measure("drain_w_bandwidth_bound", w_bound, "cycles", "lower bound from one W beat a cycle");
    if (stress) begin
      measure("drain_2048_lines_loaded_stress", real'(drain_cycles), "cycles",
              $sformatf("reported against the W bandwidth bound of %0.0f cycles", w_bound));
    end else begin
      measure(dirty ? "drain_2048_lines_loaded" : "drain_2048_clean_lines_loaded",
              real'(drain_cycles), "cycles",
              w_busy_gate ? "within 6,000 cycles, reported only" : "within 6,000 cycles");
      if (drain_cycles > DRAIN_TARGET && !w_busy_gate)
        missed.push_back($sformatf("the loaded drain took %0d cycles", drain_cycles));
    end

    // W occupancy: cycles with a W beat accepted over the drain's cycles
    if (dirty && !stress) begin
      measure("drain_over_w_bound", real'(drain_cycles) / w_bound, "times the W bound",
              $sformatf("reported, bound %0.0f cycles", w_bound));
      measure("w_busy_during_drain", 100.0 * w_loaded, "% of drain cycles", "at least 95%");
      if (w_loaded < W_BUSY_TARGET)
        missed.push_back($sformatf("W busy in %0.1f%% of the drain's %0d cycles, below 95%%",
                                   100.0 * w_loaded, drain_cycles));
    end
    for (int r = 1; r < NUM_REGIONS; r++) begin
      loaded[r] = 1000.0 * real'(done_after[r] - done_before[r]) / real'(drain_cycles);
      ratio = (unloaded[r] > 0.0) ? loaded[r] / unloaded[r] : 0.0;
      note($sformatf(
           "region %0d: %0.1f requests per 1,000 cycles unloaded, %0.1f during the drain",
           r,
           unloaded[r],
           loaded[r]
           ));
      measure($sformatf("region%0d_throughput_during_drain", r), 100.0 * ratio, "% of unloaded",
              "at least 60%");
      if (ratio < TARGET)
        missed.push_back($sformatf(
                         "region %0d kept %0.1f%% of its throughput during the drain",
                         r,
                         100.0 * ratio
                         ));
    end

    // Check the data before the verdict on the targets, so a miss still checks memory
    flush_and_compare();
    foreach (missed[i]) fail(missed[i]);
  endtask

  // Wait for the interrupt with only the wanted status bit enabled
  task automatic wait_irq(logic [APB_DATA_W-1:0] bit_mask, int unsigned limit, string what,
                          output bit seen);
    int unsigned waited;
    u_apb.write(12'h024, bit_mask);
    tick(3);
    waited = 0;
    while (irq !== 1'b1 && waited < limit && error_count == 0) begin
      tick();
      waited++;
    end
    seen = irq === 1'b1;
    if (!seen) fail($sformatf("%s did not happen within %0d cycles", what, limit));
    u_apb.write(12'h020, bit_mask);
    u_apb.write(12'h024, 32'h0);
  endtask

  // A quiescing region spends a held credit on a set the walk has passed; the line must be
  // recalled before the region is isolated
  task automatic test_quiesce_credit_behind_walk();
    cha_line_t line;
    bit seen;
    logic [APB_DATA_W-1:0] state;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    line = line_at('h50000 + 5);
    if (region[1].credits != REGION_CREDITS) fail("region 1 does not hold all its credits");

    note("quiesce region 1 while it is idle, then read-own a line of set 5 after 40 cycles");
    u_apb.write(u_apb.region_reg(1, 12'h004), 32'h1);
    tick(40);
    region_do(1, OP_READ_OWN, line);
    wait_region_state(1, line, OWN_CLEAN);
    void'(region[1].store(line));
    note($sformatf("region 1 owns line 0x%0h dirty, set %0d", line, line_set(line)));
    wait_irq(32'h1 << 1, 40000, "the quiesce of region 1", seen);
    u_monitor.set_region_active(1, 0);
    u_apb.read(u_apb.region_reg(1, 12'h000), state);
    if (state[1:0] != REGION_ISOLATED)
      fail($sformatf("region 1 STATE 0x%0h after quiesce done, expected isolated", state));
    if (region[1].held_lines() != 0)
      fail($sformatf(
           "region 1 isolated while it still owns line 0x%0h (%s)",
           line,
           region[1].state_of(
               line
           ).name()
           ));

    note("reload region 1, re-enable it and read the line from the host");
    region[1].reset();
    ref_model.forget_region(1);
    enable_region(1);
    host_do(OP_READ_SHARED, line);
    wait_idle("host read after the reload");
    flush_and_compare();
  endtask

  // A completion queued for a region that does not accept it must never reach the
  // accelerator loaded after a quiesce or a failure
  task automatic test_reload_stale_response();
    cha_line_t first;
    cha_line_t second;
    cha_line_t third;
    cha_line_t fourth;
    bit seen;
    logic [APB_DATA_W-1:0] state;
    longint unsigned failed_at;
    start();
    quiet_knobs();
    enable_region(1);
    fourth = fresh_line();
    first  = fresh_line();
    second = fresh_line();
    third  = fresh_line();

    note("quiesce: region 1 holds its response ready low with an evict completion queued");
    region_do(1, OP_READ_OWN, first);
    wait_region_state(1, first, OWN_CLEAN);
    region[1].rsp_ready_pct = 0;
    region_do(1, OP_EVICT, first);
    tick(30);
    u_apb.write(u_apb.region_reg(1, 12'h004), 32'h1);
    tick(1500);
    u_apb.read(u_apb.region_reg(1, 12'h000), state);
    if (state[1:0] != REGION_QUIESCING)
      fail($sformatf(
           "region 1 STATE 0x%0h with a completion still queued, expected quiescing", state));
    region[1].rsp_ready_pct = 100;
    wait_irq(32'h1 << 1, 40000, "the quiesce of region 1", seen);
    u_monitor.set_region_active(1, 0);
    if (!region[1].idle()) fail("region 1 isolated before its evict completion arrived");

    note("the reloaded accelerator reuses the evict's txn_id for a writeback");
    region[1].reset();
    ref_model.forget_region(1);
    enable_region(1);
    region_do(1, OP_READ_OWN, second);
    wait_region_state(1, second, OWN_CLEAN);
    void'(region[1].store(second));
    region_do(1, OP_WRITEBACK, second);
    wait_idle("writeback of the reloaded region");

    note("failure: the same queued completion, then a recall of another line times out");
    u_apb.write(12'h010, 32'd300);
    region[1].restart_ids();
    region_do(1, OP_READ_OWN, first);
    region_do(1, OP_READ_OWN, fourth);
    wait_region_state(1, first, OWN_CLEAN);
    wait_region_state(1, fourth, OWN_CLEAN);
    region[1].rsp_ready_pct = 0;
    region_do(1, OP_EVICT, first);
    tick(30);
    region[1].hang = 1;
    ref_model.set_hung(1, 1);
    u_apb.write(12'h024, 32'h1 << 5);
    host_do(OP_READ_UNIQUE, fourth);
    watch_failure(1, 5000, failed_at);
    region[1].hang = 0;
    ref_model.set_hung(1, 0);
    u_apb.write(12'h020, 32'h1 << 5);
    wait_irq(32'h1 << 9, 40000, "the scrub of region 1", seen);
    region[1].reset();
    region[1].rsp_ready_pct = 100;
    enable_region(1);
    region_do(1, OP_READ_OWN, third);
    wait_region_state(1, third, OWN_CLEAN);
    void'(region[1].store(third));
    region_do(1, OP_WRITEBACK, third);
    wait_idle("writeback after the failure");
    flush_and_compare();
  endtask
