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

  // Register decode: offsets that no register uses in the region blocks
  task automatic test_register_decode();
    localparam logic [APB_ADDR_W-1:0] REGION_FREE_OFFSETS[2] = '{12'h038, 12'h03c};
    logic [APB_DATA_W-1:0] value;
    start();

    note("free offsets in every region block");
    for (int r = 0; r < NUM_REGIONS; r++) begin
      foreach (REGION_FREE_OFFSETS[i]) begin
        u_apb.read(u_apb.region_reg(r, REGION_FREE_OFFSETS[i]), value, 1);
        u_apb.write(u_apb.region_reg(r, REGION_FREE_OFFSETS[i]), '1, 1);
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
