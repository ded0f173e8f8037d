// Region control and walk unit testbench

module cha_region_ctrl_tb;
  import cha_pkg::*;
  import cha_unit_pkg::*;

  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned ROW_LATENCY = 3;
  localparam logic [INSTANCE_W-1:0] INSTANCE = INSTANCE_W'(3);

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Region control ports
  logic              [ NUM_REGIONS-1:0]      reg_rcm_quiesce;
  logic              [ NUM_REGIONS-1:0]      reg_rcm_enable;
  cha_window_t       [ NUM_REGIONS-1:0][1:0] reg_rcm_window;
  logic              [ NUM_REGIONS-1:0]      ing_rcm_idle;
  logic              [ NUM_REGIONS-1:0]      trk_rcm_busy;
  logic              [ NUM_REGIONS-1:0]      snp_rcm_idle;
  logic              [ NUM_REGIONS-1:0]      rsp_rcm_idle;
  logic              [ NUM_REGIONS-1:0]      snp_rcm_expire;
  logic              [ NUM_REGIONS-1:0]      walk_rcm_done;
  cha_region_state_e [ NUM_REGIONS-1:0]      rcm_state;
  cha_epoch_t        [ NUM_REGIONS-1:0]      rcm_epoch;
  cha_window_t       [ NUM_REGIONS-1:0][1:0] rcm_window;
  logic              [ NUM_REGIONS-1:0]      rcm_credit_refill;
  logic              [ NUM_REGIONS-1:0]      rcm_failed;
  logic              [ NUM_REGIONS-1:0]      rcm_fail_pulse;
  logic              [ NUM_REGIONS-1:0]      rcm_walk_join;
  logic              [ NUM_REGIONS-1:0]      rcm_walk_scrub;
  logic              [ NUM_REGIONS-1:0]      rcm_walk_handoff;
  logic              [ NUM_REGIONS-1:0]      rcm_reg_quiesce_done;
  logic              [ NUM_REGIONS-1:0]      rcm_reg_failed;

  // Walk ports
  logic              [WALK_LIMIT_W-1:0]      reg_walk_limit;
  logic                                      walk_sf_rd_valid;
  cha_set_t                                  walk_sf_rd_set;
  logic                                      sf_walk_rd_ready;
  logic                                      sf_walk_row_valid;
  cha_walk_row_t                             sf_walk_row;
  logic                                      sf_walk_own_valid;
  cha_spawn_t                                sf_walk_own;
  logic                                      sf_walk_contend;
  logic                                      walk_trk_spawn_valid;
  cha_spawn_t                                walk_trk_spawn;
  logic                                      trk_walk_spawn_ready;
  logic                                      trk_walk_spawn_done;

  cha_region_ctrl u_region_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_rcm_quiesce_i     (reg_rcm_quiesce),
      .reg_rcm_enable_i      (reg_rcm_enable),
      .reg_rcm_window_i      (reg_rcm_window),
      .ing_rcm_idle_i        (ing_rcm_idle),
      .trk_rcm_busy_i        (trk_rcm_busy),
      .snp_rcm_idle_i        (snp_rcm_idle),
      .rsp_rcm_idle_i        (rsp_rcm_idle),
      .snp_rcm_expire_i      (snp_rcm_expire),
      .walk_rcm_done_i       (walk_rcm_done),
      .rcm_state_o           (rcm_state),
      .rcm_epoch_o           (rcm_epoch),
      .rcm_window_o          (rcm_window),
      .rcm_credit_refill_o   (rcm_credit_refill),
      .rcm_failed_o          (rcm_failed),
      .rcm_fail_pulse_o      (rcm_fail_pulse),
      .rcm_walk_join_o       (rcm_walk_join),
      .rcm_walk_scrub_o      (rcm_walk_scrub),
      .rcm_walk_handoff_o    (rcm_walk_handoff),
      .rcm_reg_quiesce_done_o(rcm_reg_quiesce_done),
      .rcm_reg_failed_o      (rcm_reg_failed)
  );

  cha_sf_walk u_sf_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .instance_id_i         (INSTANCE),
      .rcm_walk_join_i       (rcm_walk_join),
      .rcm_walk_scrub_i      (rcm_walk_scrub),
      .rcm_walk_handoff_i    (rcm_walk_handoff),
      .reg_walk_limit_i      (reg_walk_limit),
      .walk_sf_rd_valid_o    (walk_sf_rd_valid),
      .walk_sf_rd_set_o      (walk_sf_rd_set),
      .sf_walk_rd_ready_i    (sf_walk_rd_ready),
      .sf_walk_row_valid_i   (sf_walk_row_valid),
      .sf_walk_row_i         (sf_walk_row),
      .sf_walk_own_valid_c6_i(sf_walk_own_valid),
      .sf_walk_own_c6_i      (sf_walk_own),
      .sf_walk_contend_c3_i  (sf_walk_contend),
      .walk_trk_spawn_valid_o(walk_trk_spawn_valid),
      .walk_trk_spawn_o      (walk_trk_spawn),
      .trk_walk_spawn_ready_i(trk_walk_spawn_ready),
      .trk_walk_spawn_done_i (trk_walk_spawn_done),
      .walk_rcm_done_o       (walk_rcm_done)
  );

  int cycle = 0;

  task automatic step(int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Filter model: owner per way, or -1
  int       owner_of [SF_SETS] [SF_WAYS];
  cha_tag_t tag_of   [SF_SETS] [SF_WAYS];
  cha_set_t read_pipe[      $];
  int       read_age [      $];

  function automatic int lines_owned(int region);
    int count;
    count = 0;
    for (int set = 0; set < SF_SETS; set++) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        if (owner_of[set][way] == region) count++;
      end
    end
    return count;
  endfunction

  // Fill at most a quarter of the filter
  function automatic void fill_filter(int region, int requested);
    int placed;
    int guard;
    int lines;
    lines  = (requested < SF_SETS * SF_WAYS / 4) ? requested : SF_SETS * SF_WAYS / 4;
    placed = 0;
    guard  = 0;
    while (placed < lines && guard < 100000) begin
      int set;
      int way;
      set = $urandom_range(SF_SETS - 1);
      way = $urandom_range(SF_WAYS - 1);
      if (owner_of[set][way] < 0) begin
        owner_of[set][way] = region;
        tag_of[set][way]   = cha_tag_t'($urandom());
        placed++;
      end
      guard++;
    end
  endfunction

  // Tracker model: a walk transaction clears the line when it ends
  typedef struct {
    cha_spawn_t spawn;
    int         ends_at;
  } walk_txn_t;

  walk_txn_t in_flight          [          $];
  int        in_flight_max;
  int        spawns;
  bit        random_ready;
  int        pending_done;
  int        quiesce_done_pulses[NUM_REGIONS];
  int        failed_pulses      [NUM_REGIONS];
  int        reads_total;
  cha_line_t spawned_lines[$];

  function automatic void finish_walk_txn(cha_spawn_t spawn);
    cha_set_t set;
    set = line_set(spawn.line);
    for (int way = 0; way < SF_WAYS; way++) begin
      if (owner_of[set][way] == int'(spawn.region) && tag_of[set][way] == line_tag(
              spawn.line
          )) begin
        owner_of[set][way] = -1;
      end
    end
  endfunction

  // Sample at the falling edge what the next rising edge transfers
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (walk_trk_spawn_valid && trk_walk_spawn_ready) begin
        walk_txn_t txn;
        check(walk_trk_spawn.line[INSTANCE_W-1:0] == INSTANCE, "spawned line carries the instance");
        txn.spawn   = walk_trk_spawn;
        spawned_lines.push_back(walk_trk_spawn.line);
        txn.ends_at = cycle + 5 + $urandom_range(30);
        in_flight.push_back(txn);
        spawns++;
      end
      if (in_flight.size() > in_flight_max) in_flight_max = in_flight.size();
      for (int region = 0; region < NUM_REGIONS; region++) begin
        if (rcm_reg_quiesce_done[region]) quiesce_done_pulses[region]++;
        if (rcm_reg_failed[region]) failed_pulses[region]++;
      end
    end
  end

  // Drive the filter and tracker responses just after the rising edge
  always @(posedge clk) begin
    bit row_now;
    #1;
    sf_walk_row_valid = 1'b0;
    row_now = (read_age.size() != 0) && (read_age[0] <= cycle);
    if (row_now) begin
      cha_set_t set;
      set = read_pipe.pop_front();
      void'(read_age.pop_front());
      sf_walk_row_valid = 1'b1;
      sf_walk_row.set   = set;
      for (int way = 0; way < SF_WAYS; way++) begin
        sf_walk_row.owned[way] = (owner_of[set][way] >= 0);
        sf_walk_row.owner[way] = REGION_W'((owner_of[set][way] >= 0) ? owner_of[set][way] : 0);
        sf_walk_row.tag[way]   = tag_of[set][way];
      end
    end
    trk_walk_spawn_done = 1'b0;
    for (int index = 0; index < in_flight.size(); index++) begin
      if (in_flight[index].ends_at <= cycle) begin
        finish_walk_txn(in_flight[index].spawn);
        in_flight.delete(index);
        trk_walk_spawn_done = 1'b1;
        break;
      end
    end
    sf_walk_rd_ready = random_ready ? ($urandom_range(1) == 1) : 1'b1;
    trk_walk_spawn_ready = random_ready ? ($urandom_range(2) != 0) : 1'b1;
    sf_walk_contend = random_ready ? ($urandom_range(15) == 0) : 1'b0;
  end

  always @(negedge clk) begin
    if (rst_n && walk_sf_rd_valid && sf_walk_rd_ready) begin
      reads_total++;
      read_pipe.push_back(walk_sf_rd_set);
      read_age.push_back(cycle + ROW_LATENCY);
    end
  end

  // Values of 0 act as 1 and values above WALK_MAX act as WALK_MAX
  function automatic int effective_limit(logic [WALK_LIMIT_W-1:0] value);
    if (value == '0) return 1;
    if (int'(value) > WALK_MAX) return WALK_MAX;
    return int'(value);
  endfunction

  // Walk in flight stays within the limit
  always @(negedge clk) begin
    if (rst_n) begin
      check(in_flight.size() <= effective_limit(reg_walk_limit),
            "walk transactions within the limit");
    end
  end

  task automatic command(ref logic [NUM_REGIONS-1:0] signal, input int region);
    signal[region] = 1'b1;
    step(1);
    signal[region] = 1'b0;
  endtask

  task automatic enable(int region);
    cha_epoch_t epoch_before;
    epoch_before = rcm_epoch[region];
    reg_rcm_window[region][0] = '{
        enable: 1'b1,
        base: cha_line_t'(region * 1000),
        limit: cha_line_t'(region * 1000 + 999)
    };
    reg_rcm_window[region][1] = '{enable: 1'b0, base: cha_line_t'(7), limit: cha_line_t'(9)};
    command(reg_rcm_enable, region);
    check(rcm_state[region] == REGION_ACTIVE, $sformatf("region %0d active after enable", region));
    check(rcm_epoch[region] == epoch_before + 1'b1, "next epoch at enable");
    check(rcm_credit_refill[region], "credits refilled at enable");
    check(rcm_window[region] == reg_rcm_window[region], "windows latched at enable");
    step(1);
    check(!rcm_credit_refill[region], "refill is one pulse");
  endtask

  task automatic wait_state(int region, cha_region_state_e state, int limit, string what);
    int waited;
    waited = 0;
    while (rcm_state[region] != state && waited < limit) begin
      step(1);
      waited++;
    end
    check(rcm_state[region] == state, $sformatf(
          "region %0d reaches %s within %0d cycles (%s)", region, state.name(), limit, what));
  endtask

  // Enable, quiesce with a busy tracker, walk and isolate
  task automatic test_quiesce();
    int done_before;
    int other_lines;
    $display("region: quiesce of one region");
    reg_walk_limit = '1;
    enable(0);
    fill_filter(0, 1500);
    fill_filter(1, 100);
    other_lines = lines_owned(1);
    ing_rcm_idle[0] = 1'b0;
    trk_rcm_busy[0] = 1'b1;
    command(reg_rcm_quiesce, 0);
    check(rcm_state[0] == REGION_QUIESCING, "quiescing after the command");
    step(20);
    check(!walk_sf_rd_valid && (spawns == 0), "no walk while the region has requests in flight");
    ing_rcm_idle[0] = 1'b1;
    step(10);
    check(!walk_sf_rd_valid, "no walk while a tracker holds a request of the region");
    trk_rcm_busy[0] = 1'b0;
    done_before = quiesce_done_pulses[0];
    wait_state(0, REGION_ISOLATED, 20 * SF_SETS, "quiesce");
    step(2);
    check(quiesce_done_pulses[0] == done_before + 1, "one quiesce done pulse");
    check(lines_owned(0) == 0, $sformatf("region 0 owns %0d lines at isolation", lines_owned(0)));
    check(lines_owned(1) == other_lines, "other region keeps its lines");
    check(in_flight.size() == 0, "walk transactions ended before isolation");
    reg_walk_limit = WALK_LIMIT_W'(WALK_MAX);
  endtask

  // Two regions walk at once, the second joining mid-pass
  task automatic test_overlap();
    $display("region: two overlapping walks");
    random_ready   = 1'b1;
    reg_walk_limit = WALK_LIMIT_W'(2);
    in_flight_max  = 0;
    enable(0);
    enable(1);
    fill_filter(0, 200);
    command(reg_rcm_quiesce, 1);
    step(SF_SETS / 3);
    command(reg_rcm_quiesce, 0);
    wait_state(1, REGION_ISOLATED, 40 * SF_SETS, "first walker");
    check(lines_owned(1) == 0, "region 1 owns nothing at isolation");
    wait_state(0, REGION_ISOLATED, 40 * SF_SETS, "second walker");
    check(lines_owned(0) == 0, "region 0 owns nothing at isolation");
    check(in_flight_max == ((WALK_MAX < 2) ? WALK_MAX : 2), $sformatf(
          "walk limit reached and held (%0d in flight at most)", in_flight_max));
    random_ready   = 1'b0;
    reg_walk_limit = WALK_LIMIT_W'(WALK_MAX);
  endtask

  // A read-own decided by a region: the filter takes the line and hands it to the walk
  task automatic read_own(int region, int set, cha_tag_t tag);
    owner_of[set][0] = region;
    tag_of[set][0] = tag;
    sf_walk_own.line = {tag, cha_set_t'(set), INSTANCE};
    sf_walk_own.region = cha_region_t'(region);
    sf_walk_own_valid = 1'b1;
    step(1);
    sf_walk_own_valid = 1'b0;
  endtask

  function automatic int spawn_count(cha_line_t line);
    int count;
    count = 0;
    foreach (spawned_lines[i]) if (spawned_lines[i] == line) count++;
    return count;
  endfunction

  // Read-owns after the walk passed their sets are recalled one by one, in a single pass
  task automatic test_late_read_own();
    int late_set;
    int reads_start;
    cha_line_t early_line;
    cha_line_t late_line;
    cha_line_t after_line;
    cha_line_t active_line;
    $display("region: read-owns behind the walk");
    enable(0);
    enable(1);
    fill_filter(0, 50);
    reads_start = reads_total;

    // A read-own of a region that has not joined is not handed off
    read_own(0, 1, cha_tag_t'(777));
    early_line = {cha_tag_t'(777), cha_set_t'(1), INSTANCE};
    step(5);
    check(spawn_count(early_line) == 0, "no hand-off before the quiesce");
    owner_of[1][0] = -1;

    command(reg_rcm_quiesce, 0);
    step(2);
    check(rcm_walk_handoff[0], "hand-offs taken once the walk joined");
    check(!rcm_walk_handoff[1], "no hand-offs for an active region");
    while (reads_total < reads_start + SF_SETS / 2) step(1);

    // The region's read-own takes a line in a set already walked
    ing_rcm_idle[0] = 1'b0;
    trk_rcm_busy[0] = 1'b1;
    step(3);
    ing_rcm_idle[0] = 1'b1;
    late_set = int'(walk_sf_rd_set) - ((SF_SETS > 8) ? 4 : 2);
    if (late_set < 0) late_set += SF_SETS;
    read_own(0, late_set, cha_tag_t'(12345));
    late_line = {cha_tag_t'(12345), cha_set_t'(late_set), INSTANCE};

    // A read-own of another, active region in the same cycle window is ignored
    read_own(1, (late_set + 1) % SF_SETS, cha_tag_t'(999));
    active_line = {cha_tag_t'(999), cha_set_t'((late_set + 1) % SF_SETS), INSTANCE};
    step(5);
    trk_rcm_busy[0] = 1'b0;

    // The pass ends while the region still has a request, whose read-own comes after it
    while (!walk_rcm_done[0] && reads_total < reads_start + 4 * SF_SETS) step(1);
    trk_rcm_busy[0] = 1'b1;
    step(20);
    read_own(0, 3, cha_tag_t'(4242));
    after_line = {cha_tag_t'(4242), cha_set_t'(3), INSTANCE};
    step(1);
    check(!walk_rcm_done[0], "a hand-off after the pass clears done");
    trk_rcm_busy[0] = 1'b0;

    wait_state(0, REGION_ISOLATED, 40 * SF_SETS, "late read-owns");
    check(lines_owned(0) == 0, "late read-own lines recalled before isolation");
    check(spawn_count(late_line) >= 1, "the line behind the walk is spawned");
    check(spawn_count(after_line) == 1, "the line won after the pass is spawned once");
    check(spawn_count(active_line) == 0, "an active region's read-own is not spawned");
    check(in_flight.size() == 0, "hand-off transactions ended before isolation");
    check(reads_total - reads_start == SF_SETS, $sformatf(
          "one pass of %0d set reads, %0d seen", SF_SETS, reads_total - reads_start));
    check(!rcm_walk_handoff[0], "no hand-offs once isolated");
    owner_of[(late_set+1)%SF_SETS][0] = -1;
    command(reg_rcm_quiesce, 1);
    wait_state(1, REGION_ISOLATED, 20 * SF_SETS, "second region");
  endtask

  // Hand-offs queued when the region fails are spawned, and the scrub waits for them
  task automatic test_handoff_then_fail();
    int done_before;
    $display("region: hand-offs queued at a failure");
    enable(0);
    fill_filter(0, 20);
    trk_walk_spawn_ready = 1'b0;
    command(reg_rcm_quiesce, 0);
    step(2);
    for (int credit = 0; credit < REGION_CREDITS; credit++) begin
      read_own(0, (5 * credit + 2) % SF_SETS, cha_tag_t'(5000 + credit));
    end
    snp_rcm_expire[0] = 1'b1;
    step(1);
    snp_rcm_expire[0] = 1'b0;
    check(rcm_state[0] == REGION_FAILED, "quiescing region fails with hand-offs queued");
    step(10);
    trk_walk_spawn_ready = 1'b1;
    done_before = quiesce_done_pulses[0];
    while (quiesce_done_pulses[0] == done_before && cycle < MAX_CYCLES) step(1);
    for (int credit = 0; credit < REGION_CREDITS; credit++) begin
      check(spawn_count({cha_tag_t'(5000 + credit), cha_set_t'((5 * credit + 2) % SF_SETS), INSTANCE})
            >= 1, "queued hand-off spawned before the scrub ends");
    end
    check(lines_owned(0) == 0, "scrub and hand-offs leave no line of the failed region");
    check(in_flight.size() == 0, "every walk transaction ended at scrub done");
    step(2);
  endtask

  // Timeout in active and while quiescing, scrub, re-enable
  task automatic test_failure();
    int failed_before;
    int done_before;
    $display("region: failure and scrub");
    enable(0);
    fill_filter(0, 80);
    failed_before = failed_pulses[0];
    snp_rcm_expire[0] = 1'b1;
    #1;
    check(rcm_state[0] == REGION_FAILED && rcm_failed[0] && rcm_fail_pulse[0],
          "failed in the expiry cycle");
    step(1);
    snp_rcm_expire[0] = 1'b0;
    check(rcm_state[0] == REGION_FAILED, "stays failed");
    command(reg_rcm_enable, 0);
    check(rcm_state[0] == REGION_FAILED, "enable ignored before the scrub ends");
    done_before = quiesce_done_pulses[0];
    while (quiesce_done_pulses[0] == done_before && cycle < MAX_CYCLES) step(1);
    check(lines_owned(0) == 0, "scrub leaves no line of the failed region");
    check(failed_pulses[0] == failed_before + 1, "one failed pulse");
    step(2);
    enable(0);

    // Timeout in the middle of a quiesce walk
    fill_filter(0, 80);
    command(reg_rcm_quiesce, 0);
    step(SF_SETS / 4);
    fill_filter(0, 5);
    snp_rcm_expire[0] = 1'b1;
    step(1);
    snp_rcm_expire[0] = 1'b0;
    check(rcm_state[0] == REGION_FAILED, "quiescing region fails");
    done_before = quiesce_done_pulses[0];
    while (quiesce_done_pulses[0] == done_before && cycle < MAX_CYCLES) step(1);
    check(rcm_state[0] == REGION_FAILED, "scrub done pulse while failed");
    check(lines_owned(0) == 0, "restarted scrub covers every set");
  endtask

  // Epoch wraps, moved on once by each enable and once by each isolation
  task automatic test_epoch_wrap();
    cha_epoch_t epoch_start;
    cha_epoch_t epoch_enabled;
    $display("region: epoch wrap");
    epoch_start = rcm_epoch[NUM_REGIONS-1];
    for (int reload = 0; reload < 5; reload++) begin
      enable(NUM_REGIONS - 1);
      epoch_enabled = rcm_epoch[NUM_REGIONS-1];
      command(reg_rcm_quiesce, NUM_REGIONS - 1);
      check(rcm_epoch[NUM_REGIONS-1] == epoch_enabled, "epoch kept at the quiesce command");
      wait_state(NUM_REGIONS - 1, REGION_ISOLATED, 20 * SF_SETS, "reload");
      check(rcm_epoch[NUM_REGIONS-1] == epoch_enabled + 1'b1, "next epoch at isolation");
    end
    check(rcm_epoch[NUM_REGIONS-1] == epoch_start + cha_epoch_t'(10), "epoch counts modulo 4");
  endtask

  // Main sequence
  initial begin
    reg_rcm_quiesce = '0;
    reg_rcm_enable = '0;
    reg_rcm_window = '0;
    ing_rcm_idle = '1;
    trk_rcm_busy = '0;
    snp_rcm_idle = '1;
    rsp_rcm_idle = '1;
    snp_rcm_expire = '0;
    reg_walk_limit = WALK_LIMIT_W'(WALK_MAX);
    sf_walk_rd_ready = 1'b1;
    sf_walk_row_valid = 1'b0;
    sf_walk_row = '0;
    sf_walk_own_valid = 1'b0;
    sf_walk_own = '0;
    sf_walk_contend = 1'b0;
    trk_walk_spawn_ready = 1'b1;
    trk_walk_spawn_done = 1'b0;
    random_ready = 1'b0;
    spawns = 0;
    reads_total = 0;
    in_flight_max = 0;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      quiesce_done_pulses[region] = 0;
      failed_pulses[region] = 0;
    end
    for (int set = 0; set < SF_SETS; set++) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        owner_of[set][way] = -1;
        tag_of[set][way]   = '0;
      end
    end
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;

    for (int region = 0; region < NUM_REGIONS; region++) begin
      check(rcm_state[region] == REGION_ISOLATED && rcm_epoch[region] == '0,
            "isolated with epoch 0 after reset");
    end
    test_quiesce();
    test_overlap();
    test_late_read_own();
    test_handoff_then_fail();
    test_failure();
    test_epoch_wrap();

    report_verdict("cha_region_ctrl_tb");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST cha_region_ctrl_tb FAILED: watchdog");
  end

endmodule
