// Tests for coverage holes and deliberate test bugs

  localparam int unsigned R_READY_LOW_LIMIT = 8;

  // Longest run of cycles with axi_r_ready_o low, counted after the filter clear
  int unsigned r_ready_low_run;
  int unsigned r_ready_low_worst;
  bit r_ready_watch;

  always @(posedge clk) begin
    if (!rst_n || !r_ready_watch) begin
      r_ready_low_run <= 0;
    end else if (!axi_r_ready) begin
      r_ready_low_run <= r_ready_low_run + 1;
      if (r_ready_low_run + 1 > r_ready_low_worst) r_ready_low_worst <= r_ready_low_run + 1;
    end else begin
      r_ready_low_run <= 0;
    end
  end

  // Memory read data and requester write data compete for the data buffer banks: every region
  // reads and writes back its own lines at full rate while memory interleaves R beats of
  // different IDs, so both writers want one bank in many cycles
  task automatic test_dbuf_bank_share();
    localparam int unsigned CHUNKS = 20;
    line_list_t pool;
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    quiet_knobs();
    u_memory.interleave = 1;
    u_memory.read_jitter = 40;
    r_ready_low_worst = 0;
    r_ready_watch = 1;

    note("host and regions on lines of their own, stores on every step");
    host.pool = make_pool(64, 'h8000, 4096);
    host.issue_pct = 100;
    host.store_pct = 100;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = make_pool(64, 'h10000 + r * 'h2000, 4096);
      region[r].issue_pct = 100;
      region[r].store_pct = 100;
      region[r].write_partial_pct = 0;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < CHUNKS && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d grants checked, %0d shadow writes, longest R ready low %0d cycles",
           ref_model.grants_checked,
           ref_model.shadow_writes,
           r_ready_low_worst
           ));
    end
    quiet_knobs();
    flush_and_compare();
    r_ready_watch = 0;
    measure("r_ready_low_worst", real'(r_ready_low_worst), "cycles", "at most 8");
    if (r_ready_low_worst > R_READY_LOW_LIMIT)
      fail($sformatf("axi_r_ready_o low for %0d consecutive cycles", r_ready_low_worst));
  endtask

  // Register decode: the last offsets of every region block hold the credit registers, which
  // read without an error and refuse writes
  task automatic test_register_decode();
    localparam logic [APB_ADDR_W-1:0] REGION_LAST_OFFSETS[2] = '{12'h038, 12'h03c};
    logic [APB_DATA_W-1:0] value;
    start();

    note("last offsets in every region block");
    for (int r = 0; r < NUM_REGIONS; r++) begin
      foreach (REGION_LAST_OFFSETS[i]) begin
        u_apb.read(u_apb.region_reg(r, REGION_LAST_OFFSETS[i]), value, 0);
        u_apb.write(u_apb.region_reg(r, REGION_LAST_OFFSETS[i]), '1, 1);
        u_apb.read_expect(u_apb.region_reg(r, REGION_LAST_OFFSETS[i]), '1, '0,
                          "credit register after a refused write");
      end
    end

    note("refused writes change nothing");
    for (int r = 0; r < NUM_REGIONS; r++) begin
      u_apb.read_expect(u_apb.region_reg(r, 12'h000), '1, '0, "STATE after refused writes");
      u_apb.read_expect(u_apb.region_reg(r, 12'h008), '1, '0, "WIN0_BASE_LO after refused writes");
      u_apb.read_expect(u_apb.region_reg(r, 12'h028), '1, '0, "WIN_ENABLE after refused writes");
    end
    u_apb.read_expect(12'h020, '1, '0, "IRQ_STATUS after refused writes");

    note("a region still enables normally");
    enable_region(0);
    host.pool = make_pool(16, 'h9000, 64);
    region[0].pool = host.pool;
    host.random_on = 1;
    region[0].random_on = 1;
    tick(2000);
    flush_and_compare();
  endtask

  // Acknowledges with a tracker number past the last tracker, and for every tracker from a
  // region that waits for nothing, while one host read waits for its acknowledge
  task automatic test_unexpected_tracker_numbers();
    localparam int unsigned GAP = 6;
    cha_line_t line;
    logic [APB_DATA_W-1:0] unexpected_before;
    start();
    quiet_knobs();
    enable_region(0);

    note("acknowledge for tracker 200 from region 0");
    ref_model.unexpected_allowed = 1;
    region[0].push_rsp(RSP_ACK, 8'd200, KIND_ACK);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd1, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, 0, 200, '0, 1, "acknowledge for tracker 200");

    note("host read with its acknowledge held");
    line = fresh_line();
    host.set_hold(KIND_ACK, 1);
    host_do(OP_READ_SHARED, line);
    tick(200);

    note($sformatf("acknowledge from region 0 for each of the %0d trackers", NUM_TRACKERS));
    u_apb.read(12'h044, unexpected_before);
    ref_model.unexpected_allowed = NUM_TRACKERS;
    for (int trk = 0; trk < NUM_TRACKERS; trk++) begin
      region[0].push_rsp(RSP_ACK, 8'(trk), KIND_ACK);
      tick(GAP);
    end
    tick(30);
    u_apb.read_expect(12'h044, '1, unexpected_before + NUM_TRACKERS, "DROP_UNEXPECTED");
    if (ref_model.unexpected_allowed != 0)
      fail("an unexpected acknowledge did not reach the home (testbench)");

    note("the host read completes when its acknowledge is released");
    host.set_hold(KIND_ACK, 0);
    wait_idle("the held acknowledge");
    flush_and_compare();
  endtask

  // Error answers for the opcodes the errors test leaves out, each checked in the log
  task automatic test_error_answers();
    cha_line_t base;
    cha_line_t limit;
    logic [ADDR_W-1:0] wrong;
    start();
    quiet_knobs();
    base  = line_at('h3000);
    limit = line_at('h30ff);
    enable_region_window(0, base, limit);
    wrong = addr_of(line_at('h3020)) ^ (ADDR_W'(1) << OFFSET_W);

    note("host requests for another instance");
    error_case(HOST_PORT, OP_READ_UNIQUE, wrong, ERR_INSTANCE, "host read-unique, wrong instance");
    error_case(HOST_PORT, OP_CLEAN_UNIQUE, wrong, ERR_INSTANCE,
               "host clean-unique, wrong instance");
    error_case(HOST_PORT, OP_EVICT, wrong, ERR_INSTANCE, "host evict, wrong instance");

    note("region requests outside its windows");
    error_case(0, OP_EVICT, addr_of(line_at('h4010)), ERR_WINDOW, "region evict outside windows");
    error_case(0, OP_WRITEBACK, wrong, ERR_INSTANCE, "region writeback, wrong instance");

    note("ordinary traffic afterwards");
    host.pool = make_pool(16, 'h3000, 256);
    region[0].pool = make_pool(16, 'h3000, 256);
    host.random_on = 1;
    region[0].random_on = 1;
    tick(2000);
    flush_and_compare();
  endtask

  // Region 0 recall data and memory R beats of the same tracker and beat in one cycle
  bit merge_watch;
  int unsigned merge_same_cycle_beats;

  always @(posedge clk) begin
    if (rst_n && merge_watch && region_dat_in_valid[0] && region_dat_in_ready[0] && axi_r_valid
        && axi_r_ready && region_dat_in[0].trk_id == TXN_ID_W'(axi_r.id)
        && region_dat_in[0].beat == BEAT_W'(axi_r.last))
      merge_same_cycle_beats++;
  end

  // Check what the host got and what memory holds against the region's line
  task automatic check_merged_line(cha_line_t line, line_data_t want, bit poison_free,
                                   string what);
    for (int w = 0; w < LINE_WORDS; w++) begin
      if (!host.last_grant_poison[line][w]
          && host.last_grant_data[line][64*w+:64] !== want[64*w+:64])
        fail($sformatf("%s: host got word %0d %016h, the region's line holds %016h", what, w,
                       host.last_grant_data[line][64*w+:64], want[64*w+:64]));
    end
    if (poison_free && host.last_grant_poison[line] != '0)
      fail($sformatf("%s: host got poison %b under the region's full line", what,
                     host.last_grant_poison[line]));
    wait_memory_quiet(what);
    if (mem_read_data(line) !== want)
      fail($sformatf("%s: memory does not hold the region's line", what));
    if (mem_read_poison(line) != '0)
      fail($sformatf("%s: memory poison %b, expected none", what, mem_read_poison(line)));
  endtask

  // A host read of a line region 0 owns dirty recalls it while memory is read in parallel.
  // Sweeping the recall answer delay against the memory latency lines the recall data up with
  // the R beat of the same beat in some iterations; memory poison must never show through the
  // region's full line. Then a region writeback with byte enables races a host read.
  task automatic test_dbuf_same_cycle_merge();
    localparam int unsigned DELAY_FIRST = 40;
    localparam int unsigned DELAY_LAST = 80;
    localparam int unsigned LATENCIES[3] = '{56, 60, 64};
    cha_line_t line;
    line_data_t want;
    line_poison_t injected;
    int unsigned hits_before;
    int unsigned iterations;
    int unsigned aligned;
    int unsigned poisoned;
    int unsigned recalled_first;
    string what;
    start();
    quiet_knobs();
    enable_region(0);
    merge_same_cycle_beats = 0;
    merge_watch = 1;
    iterations = 0;
    aligned = 0;
    poisoned = 0;

    foreach (LATENCIES[l]) begin
      u_memory.read_latency = LATENCIES[l];
      note($sformatf("memory latency %0d, recall answer delay %0d to %0d", LATENCIES[l],
                     DELAY_FIRST, DELAY_LAST));
      for (int delay = DELAY_FIRST; delay <= DELAY_LAST && error_count == 0; delay++) begin
        line = fresh_line();
        region[0].delay_min[KIND_SNOOP] = 0;
        region[0].delay_max[KIND_SNOOP] = 0;
        region_do(0, OP_READ_OWN, line);
        wait_region_state(0, line, OWN_CLEAN);
        void'(region[0].store(line));
        want = region[0].get_line(line).data;

        // Poison some words of the parallel memory read in every second iteration
        injected = '0;
        if ((delay + l) % 2 == 0) begin
          injected = line_poison_t'(urange(1, (1 << LINE_WORDS) - 1));
          u_memory.inject_poison[line] = injected;
          poisoned++;
        end
        region[0].delay_min[KIND_SNOOP] = delay;
        region[0].delay_max[KIND_SNOOP] = delay;
        hits_before = merge_same_cycle_beats;
        host_do(delay % 2 ? OP_READ_SHARED : OP_READ_UNIQUE, line);
        wait_host_state(line, delay % 2 ? HOST_S : HOST_E);
        what = $sformatf("latency %0d delay %0d line 0x%0h", LATENCIES[l], delay, line);
        if (merge_same_cycle_beats != hits_before) begin
          aligned++;
          note($sformatf("%s: %0d beats met memory's in one cycle, RPOISON %b", what,
                         merge_same_cycle_beats - hits_before, injected));
        end
        check_merged_line(line, want, 1, what);
        iterations++;
      end
    end
    region[0].delay_min[KIND_SNOOP] = 0;
    region[0].delay_max[KIND_SNOOP] = 0;
    u_memory.read_latency = 60;
    merge_watch = 0;
    measure("same_cycle_iterations", real'(aligned), "iterations",
            $sformatf("at least 1 of %0d, %0d with RPOISON", iterations, poisoned));
    measure("same_cycle_beats", real'(merge_same_cycle_beats), "beats", "reported");
    if (aligned == 0)
      fail($sformatf("no iteration of %0d brought recall data and R beat in one cycle",
                     iterations));

    // Writeback with byte enables racing a host read, both orders
    note("region 0 writes back its dirty bytes while the host reads the line, offsets -6 to 6");
    region[0].partial_wb_pct = 100;
    recalled_first = 0;
    for (int offset = -6; offset <= 6 && error_count == 0; offset++) begin
      line = fresh_line();
      region_do(0, OP_READ_OWN, line);
      wait_region_state(0, line, OWN_CLEAN);
      void'(region[0].store(line));
      want = region[0].get_line(line).data;
      if (offset % 2 == 0) u_memory.inject_poison[line] = line_poison_t'(urange(1, 255));
      @(negedge clk);
      if (offset < 0) begin
        host_do(OP_READ_SHARED, line);
        tick(-offset);
        region_do(0, OP_WRITEBACK, line);
      end else begin
        region_do(0, OP_WRITEBACK, line);
        tick(offset);
        host_do(OP_READ_SHARED, line);
      end
      wait_idle("the writeback racing a host read");
      what = $sformatf("writeback offset %0d line 0x%0h", offset, line);
      if (host.state_of(line) != HOST_S) fail($sformatf("%s: host does not hold the line", what));

      // Injected poison may show only where memory data filled the grant; the reference
      // model checks that rule beat by beat
      check_merged_line(line, want, 0, what);
      u_memory.inject_poison.delete(line);
      if (region[0].snoops_seen.exists(line)) recalled_first++;
    end
    region[0].partial_wb_pct = 50;
    note($sformatf("the host read came first in %0d of 13 races, the writeback in %0d",
                   recalled_first, 13 - recalled_first));
    if (recalled_first == 0 || recalled_first == 13)
      fail("the writeback races did not take both orders");
    flush_and_compare();
  endtask
