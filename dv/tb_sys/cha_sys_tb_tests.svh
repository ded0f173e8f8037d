// System tests

  // Home registers
  localparam logic [APB_ADDR_W-1:0] HOME_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] HOME_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] HOME_ERRLOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] HOME_DROP_UNEXPECTED = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REGION0_DROP_STALE = 12'h130;
  localparam logic [APB_ADDR_W-1:0] REGION0_DROP_ISOLATED = 12'h134;
  localparam logic [APB_ADDR_W-1:0] REGION0_DROP_CREDIT = 12'h138;
  localparam logic [APB_ADDR_W-1:0] REGION0_STATE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REGION0_CMD = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REGION0_WIN0_BASE_LO = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REGION0_WIN_ENABLE = 12'h128;
  localparam logic [APB_DATA_W-1:0] CMD_QUIESCE = 32'h1;
  localparam logic [APB_DATA_W-1:0] CMD_ENABLE = 32'h2;
  localparam logic [APB_DATA_W-1:0] IRQ_QUIESCE_DONE0 = 32'h1;
  localparam logic [APB_DATA_W-1:0] IRQ_REGION_FAILED = 32'hf0;
  localparam logic [APB_DATA_W-1:0] IRQ_MEMORY_ERROR = 32'h1 << 18;

  // Cache registers and counters
  localparam logic [APB_DATA_W-1:0] FAB_STATUS_PORT_READY = 32'h1;
  localparam logic [APB_DATA_W-1:0] FAB_STATUS_REQS = 32'h7f00;
  localparam int unsigned COUNTER_RECALL_DATA = 3;
  localparam int unsigned COUNTER_WRITEBACKS = 4;
  localparam int unsigned COUNTER_EVICTS = 5;
  localparam int unsigned COUNTER_ERROR_ANSWERS = 6;

  // Windows of region 0: one MiB at 1 MiB, and after the reload a second MiB above it
  localparam logic [ADDR_W-1:0] WINDOW0_BASE = 48'h10_0000;
  localparam logic [ADDR_W-1:0] WINDOW0_LIMIT = 48'h1f_ffc0;
  localparam logic [ADDR_W-1:0] WINDOW1_BASE = 48'h20_0000;
  localparam logic [ADDR_W-1:0] WINDOW1_LIMIT = 48'h2f_ffc0;
  localparam longint unsigned WINDOW0_CTAG = 48'h10_0000 >> 14;
  localparam longint unsigned WINDOW1_CTAG = 48'h20_0000 >> 14;

  localparam int unsigned MEMORY_QUIET = 200;
  localparam real HOME_DRAIN_FIGURE = 6000;
  localparam int unsigned HOME_DRAIN_LINES = 2048;

  typedef cha_line_t line_list_t[$];

  task automatic tick(int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  function automatic int unsigned all_errors();
    return error_count + cha_tb_pkg::error_count + cha_rc_tb_pkg::error_count
        + u_cache.u_cha_rc_top_checker.failures;
  endfunction

  task automatic report_verdict();
    $display("TEST %s: %0d accelerator requests, %0d loads checked (%0d poisoned), %0d host reads checked (%0d with accelerator stores open)",
             test_name, acc_accepted, acc_loads_checked, acc_poisoned_loads, host_reads_checked,
             host_reads_with_stores);
    $display("TEST %s: region port 0 saw %0d recalls, %0d answered with data", test_name,
             recalls_seen, recall_data_seen);
    $display("TEST %s: homes 1 to 3: %0d loads and %0d recall or writeback data checked by their model",
             test_name, rc_ref_model.loads_checked, rc_ref_model.owner_data_checked);
    if (cha_tb_pkg::error_count != 0)
      fail($sformatf("home testbench models: %0d errors, first: %s", cha_tb_pkg::error_count,
                     cha_tb_pkg::first_error));
    if (cha_rc_tb_pkg::error_count != 0)
      fail($sformatf("cache testbench models: %0d errors, first: %s", cha_rc_tb_pkg::error_count,
                     cha_rc_tb_pkg::first_error));
    if (u_cache.u_cha_rc_top_checker.failures != 0)
      fail($sformatf("cache port checker: %0d failures", u_cache.u_cha_rc_top_checker.failures));
    if (error_count == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED: %s", test_name, first_error);
      $error("TEST %s FAILED", test_name);
    end
    $finish;
  endtask

  // Both resets together, each released on its own clock, then the home's filter clear
  task automatic reset_all(real ratio);
    fab_ratio = ratio;
    note($sformatf("fabric clock at %0.2f of the home clock", ratio));
    @(negedge clk);
    rst_n = 1'b0;
    fab_rst_n = 1'b0;
    tick(RESET_CYCLES);
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        @(posedge fab_clk);
        fab_rst_n <= 1'b1;
      end
    join
    tick(SF_SETS + 4);
  endtask

  task automatic set_home_window(int unsigned window, logic [ADDR_W-1:0] base,
                                 logic [ADDR_W-1:0] limit);
    logic [APB_ADDR_W-1:0] offset;
    offset = REGION0_WIN0_BASE_LO + APB_ADDR_W'(16 * window);
    u_home_apb.write(offset, base[31:0]);
    u_home_apb.write(offset + 12'h4, 32'(base[47:32]));
    u_home_apb.write(offset + 12'h8, limit[31:0]);
    u_home_apb.write(offset + 12'hc, 32'(limit[47:32]));
  endtask

  // Enable region 0 at the home and wait for its full credit count
  task automatic enable_region(int unsigned epoch);
    longint unsigned pulses;
    int unsigned waited;
    pulses = credit_pulses;
    u_home_apb.write(REGION0_CMD, CMD_ENABLE);
    waited = 0;
    while (credit_pulses - pulses < REGION_CREDITS && waited < 1000) begin
      tick();
      waited++;
    end
    if (credit_pulses - pulses != REGION_CREDITS)
      fail($sformatf("region 0 got %0d credit pulses after its enable, expected %0d",
                     credit_pulses - pulses, REGION_CREDITS));
    u_home_apb.read_expect(REGION0_STATE, 32'h33, {26'h0, 2'(epoch), 2'h0, REGION_ACTIVE},
                           "region 0 state after enable");
    note($sformatf("region 0 enabled at the home with epoch %0d", epoch));
  endtask

  task automatic enable_model_homes();
    for (int h = 1; h < RC_HOMES; h++) homes[h].enable();
    tick(REGION_CREDITS + 4);
  endtask

  task automatic enable_port();
    logic [APB_DATA_W-1:0] status;
    cache_apb.write(RC_REG_FAB_CTRL, 32'h1);
    for (int i = 0; i < 200; i++) begin
      cache_apb.read(RC_REG_FAB_STATUS, status);
      if (status & FAB_STATUS_PORT_READY) return;
    end
    fail($sformatf("FAB_STATUS 0x%08h: the accelerator port does not open", status));
  endtask

  task automatic start(real ratio);
    reset_all(ratio);
    set_home_window(0, WINDOW0_BASE, WINDOW0_LIMIT);
    u_home_apb.write(REGION0_WIN_ENABLE, 32'h1);
    enable_region(1);
    enable_model_homes();
    enable_port();
  endtask

  function automatic logic [APB_ADDR_W-1:0] lines_valid_reg(int unsigned home);
    return RC_REG_LINES_VALID + APB_ADDR_W'(4 * home);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_reg(int unsigned index);
    return RC_REG_COUNTER + APB_ADDR_W'(4 * index);
  endfunction

  // Wait until every accelerator request has had its response
  task automatic acc_drain(string when, int unsigned limit = IDLE_LIMIT);
    int unsigned waited;
    waited = 0;
    while (acc_in_flight() != 0 && waited < limit) begin
      tick();
      waited++;
    end
    if (acc_in_flight() != 0)
      fail($sformatf("%s: %0d accelerator requests without a response after %0d cycles", when,
                     acc_in_flight(), limit));
  endtask

  task automatic host_drain(string when, int unsigned limit = IDLE_LIMIT);
    int unsigned waited;
    waited = 0;
    while (!cha_tb_pkg::host.idle() && waited < limit) begin
      tick();
      waited++;
    end
    if (!cha_tb_pkg::host.idle())
      fail($sformatf("%s: host has %0d requests open after %0d cycles", when,
                     cha_tb_pkg::host.outstanding, limit));
  endtask

  // Writes are posted at the home, so memory is settled only after a quiet spell with no write
  task automatic memory_drain(string when);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet = 0;
    while (quiet < MEMORY_QUIET && waited < 5000) begin
      tick();
      waited++;
      quiet = (u_memory.idle() && !axi_aw_valid && !axi_w_valid) ? quiet + 1 : 0;
    end
    if (quiet < MEMORY_QUIET) fail($sformatf("%s: memory writes still open", when));
  endtask

  task automatic model_homes_settle(string when);
    int unsigned waited;
    for (int h = 1; h < RC_HOMES; h++) begin
      waited = 0;
      while (homes[h].busy() && waited < IDLE_LIMIT) begin
        tick();
        waited++;
      end
      if (homes[h].busy()) fail($sformatf("%s: behavioural home %0d still busy", when, h));
    end
  endtask

  function automatic logic [BE_W-1:0] random_byte_en();
    logic [BE_W-1:0] byte_en;
    case (urange(0, 9))
      0: return '0;
      1, 2, 3: begin
        byte_en = urand();
        byte_en[8*urange(0, BEAT_WORDS-1)+:8] = 8'hff;
        return byte_en;
      end
      default: return '1;
    endcase
  endfunction

  function automatic void acc_random(cha_line_t line);
    if (chance(50)) acc_send(ACC_LOAD, line, urand() & 1, '0, '0);
    else acc_send(ACC_STORE, line, urand() & 1, random_byte_en(), random_beat());
  endfunction

  // A host store enters the shadow at once, since the host then holds the line alone
  function automatic void host_store(cha_line_t line);
    line_value_t value;
    if (!cha_tb_pkg::host.store(line)) return;
    value.data = cha_tb_pkg::host.lines[line].data;
    value.poison = cha_tb_pkg::host.lines[line].poison;
    set_value(line, value);
  endfunction

  function automatic void host_issue(cha_opcode_e opcode, cha_line_t line);
    string why;
    void'(shadow_get(line));
    if (!cha_tb_pkg::host.issue(opcode, line, why))
      fail($sformatf("host %s line 0x%0h refused by the host model: %s", opcode.name(), line, why));
  endfunction

  // One random host step on a line that no accelerator request holds
  function automatic void host_random(cha_line_t line);
    case (cha_tb_pkg::host.state_of(line))
      cha_tb_pkg::HOST_I: host_issue(chance(50) ? OP_READ_SHARED : OP_READ_UNIQUE, line);
      cha_tb_pkg::HOST_S: begin
        case (urange(0, 2))
          0: host_issue(OP_READ_UNIQUE, line);
          1: host_issue(OP_CLEAN_UNIQUE, line);
          default: host_issue(OP_EVICT, line);
        endcase
      end
      cha_tb_pkg::HOST_E: begin
        if (chance(60)) host_store(line);
        else host_issue(OP_EVICT, line);
      end
      default: begin
        if (chance(40)) host_store(line);
        else host_issue(OP_WRITEBACK, line);
      end
    endcase
  endfunction

  // Shared traffic: the accelerator on every pool line, the host on home 0's lines. The host
  // writes a line only while no accelerator request is open on it, so every load has one expected
  // value. Host reads may meet open accelerator stores on their line.
  task automatic shared_traffic(line_list_t home0_lines, line_list_t other_lines,
                                int unsigned acc_requests, int unsigned host_pct);
    longint unsigned sent;
    cha_line_t line;
    sent = 0;
    note($sformatf(
         "shared traffic: %0d accelerator requests on %0d lines of home 0 and %0d of homes 1 to 3",
         acc_requests, home0_lines.size(), other_lines.size()));
    while (sent < acc_requests) begin
      if (acc_in_flight() < 48 && chance(70)) begin
        if (other_lines.size() != 0 && chance(15))
          line = other_lines[urange(0, other_lines.size() - 1)];
        else line = home0_lines[urange(0, home0_lines.size() - 1)];
        void'(shadow_get(line));
        acc_random(line);
        sent++;
        if (sent % 1000 == 0) note($sformatf("%0d accelerator requests sent", sent));
      end
      if (cha_tb_pkg::host.outstanding < 12 && cha_tb_pkg::host.req_q.size() < 2
          && chance(host_pct)) begin
        line = home0_lines[urange(0, home0_lines.size() - 1)];
        if (!cha_tb_pkg::host.busy(line)) begin
          if (!acc_busy(line)) host_random(line);
          else if (cha_tb_pkg::host.state_of(line) inside {cha_tb_pkg::HOST_I, cha_tb_pkg::HOST_S})
            host_issue(chance(50) ? OP_READ_SHARED : OP_READ_UNIQUE, line);
        end
      end
      tick();
    end
    acc_drain("end of shared traffic");
    host_drain("end of shared traffic");
  endtask

  // Every grant to the cache acknowledged, and nothing of the cache dropped at the home
  task automatic check_port0(string when);
    if (acks_seen != grants_seen)
      fail($sformatf("%s: %0d read-own grants on region port 0 but %0d acknowledges", when,
                     grants_seen, acks_seen));
    u_home_apb.read_expect(REGION0_DROP_STALE, '1, '0, "DROP_STALE of region 0");
    u_home_apb.read_expect(REGION0_DROP_ISOLATED, '1, '0, "DROP_ISOLATED of region 0");
    u_home_apb.read_expect(REGION0_DROP_CREDIT, '1, '0, "DROP_CREDIT of region 0");
    u_home_apb.read_expect(HOME_DROP_UNEXPECTED, '1, '0, "DROP_UNEXPECTED");
  endtask

  // Print the cache's counters; returns its writebacks and evicts
  task automatic report_cache_counters(output logic [APB_DATA_W-1:0] victims);
    logic [APB_DATA_W-1:0] counts[COUNTER_EVICTS+1];
    for (int i = 0; i <= COUNTER_EVICTS; i++) cache_apb.read(counter_reg(i), counts[i]);
    note($sformatf("cache counters: %0d hits, %0d misses, %0d recalls (%0d with data), %0d writebacks, %0d evicts",
                   counts[0], counts[1], counts[2], counts[3], counts[COUNTER_WRITEBACKS],
                   counts[COUNTER_EVICTS]));
    victims = counts[COUNTER_WRITEBACKS] + counts[COUNTER_EVICTS];
  endtask

  // Pull every line back from the cache and the host, then memory must equal the shadow
  task automatic flush_and_compare(line_list_t home0_lines, line_list_t other_lines);
    logic [APB_DATA_W-1:0] value;
    line_value_t seen;
    int unsigned compared;
    note("flush: the host reads every line of home 0, then gives every line back");
    foreach (home0_lines[i]) begin
      while (cha_tb_pkg::host.outstanding >= 16 || cha_tb_pkg::host.busy(home0_lines[i])) tick();
      if (cha_tb_pkg::host.state_of(home0_lines[i]) inside {cha_tb_pkg::HOST_I, cha_tb_pkg::HOST_S})
        host_issue(OP_READ_UNIQUE, home0_lines[i]);
    end
    host_drain("flush reads");
    void'(cha_tb_pkg::host.flush());
    host_drain("flush writebacks");
    memory_drain("flush");
    compared = 0;
    foreach (home0_lines[i]) begin
      seen.data = cha_tb_pkg::mem_read_data(home0_lines[i]);
      seen.poison = cha_tb_pkg::mem_read_poison(home0_lines[i]);
      compared++;
      if (!line_matches(seen, shadow_get(home0_lines[i])))
        fail($sformatf("memory line 0x%0h after the flush: %s", home0_lines[i],
                       first_difference(seen, shadow_get(home0_lines[i]))));
    end

    // Behavioural homes recall what the cache still owns and check its data
    for (int h = 1; h < RC_HOMES; h++)
      foreach (homes[h].owner[line]) void'(homes[h].recall(line));
    model_homes_settle("flush recalls");
    foreach (other_lines[i]) begin
      cha_rc_tb_pkg::line_value_t model_value;
      model_value = rc_ref_model.memory_value(other_lines[i]);
      seen.data = model_value.data;
      seen.poison = model_value.poison;
      compared++;
      if (!line_matches(seen, shadow_get(other_lines[i])))
        fail($sformatf("behavioural home memory line 0x%0h after the flush: %s", other_lines[i],
                       first_difference(seen, shadow_get(other_lines[i]))));
    end
    for (int h = 0; h < RC_HOMES; h++) begin
      cache_apb.read(lines_valid_reg(h), value);
      if (value != 0) fail($sformatf("LINES_VALID%0d reads %0d after the flush, expected 0", h, value));
    end
    check_port0("flush");
    note($sformatf("flush: %0d lines compared with memory, %0d grants to the cache acknowledged",
                   compared, acks_seen));
  endtask

  function automatic line_list_t share_pool_home0(longint unsigned first_ctag);
    line_list_t pool;
    int unsigned quarter_sets[4] = '{0, 5, 17, 40};
    foreach (quarter_sets[s])
      for (int t = 0; t < 12; t++) pool.push_back(quarter_line(0, quarter_sets[s], first_ctag + t));
    return pool;
  endfunction

  function automatic line_list_t share_pool_other();
    line_list_t pool;
    for (int h = 1; h < RC_HOMES; h++)
      for (int t = 0; t < 4; t++) pool.push_back(quarter_line(h, 3, 48'h80 + t));
    return pool;
  endfunction

  // Backpressure and answer delays at the host and memory
  function automatic void busy_neighbours();
    cha_tb_pkg::host.snp_ready_pct = 80;
    cha_tb_pkg::host.rsp_ready_pct = 85;
    cha_tb_pkg::host.dat_ready_pct = 85;
    cha_tb_pkg::host.ready_low_max = 8;
    cha_tb_pkg::host.delay_max[cha_tb_pkg::KIND_SNOOP] = 12;
    cha_tb_pkg::host.delay_max[cha_tb_pkg::KIND_DATA] = 6;
    cha_tb_pkg::host.delay_max[cha_tb_pkg::KIND_ACK] = 6;
    u_memory.read_jitter = 30;
    u_memory.ar_ready_pct = 90;
    u_memory.w_ready_pct = 90;
    u_memory.stall_max = 8;
  endfunction

  // ---------------------------------------------------------------------------

  task automatic test_sys_share();
    line_list_t home0_lines;
    line_list_t other_lines;
    logic [APB_DATA_W-1:0] victims;
    watchdog_limit = 200000;
    start(0.9);
    busy_neighbours();
    home0_lines = share_pool_home0(WINDOW0_CTAG);
    other_lines = share_pool_other();
    shared_traffic(home0_lines, other_lines, 4000, 30);
    report_cache_counters(victims);
    if (victims == 0) fail("the traffic made no victim in the cache");
    flush_and_compare(home0_lines, other_lines);
  endtask

  task automatic test_sys_quiesce_full();
    line_list_t quarter;
    line_list_t later;
    logic [APB_DATA_W-1:0] value;
    longint unsigned recalls_before;
    longint unsigned data_before;
    longint unsigned quiesce_cycle;
    longint unsigned done_cycle;
    longint unsigned drained;
    int unsigned waited;
    watchdog_limit = 200000;
    start(1.2);

    // Make every line of the home-0 quarter dirty
    for (int s = 0; s < RC_SETS / RC_HOMES; s++)
      for (int t = 0; t < RC_WAYS; t++) quarter.push_back(quarter_line(0, s, WINDOW0_CTAG + t));
    note($sformatf("filling the home-0 quarter: %0d lines, each stored to", quarter.size()));
    foreach (quarter[i]) begin
      while (acc_in_flight() >= 48) tick();
      acc_send(ACC_STORE, quarter[i], 0, '1, random_beat());
      acc_send(ACC_STORE, quarter[i], 1, random_byte_en(), random_beat());
    end
    acc_drain("quarter fill");
    cache_apb.read(lines_valid_reg(0), value);
    if (value != quarter.size())
      fail($sformatf("LINES_VALID0 reads %0d with the quarter full, expected %0d", value,
                     quarter.size()));

    // Reload sequence: stop the port, quiesce at the home, reset the fabric, re-enable
    note("reload: port disabled");
    cache_apb.write(RC_REG_FAB_CTRL, 32'h0);
    waited = 0;
    do begin
      cache_apb.read(RC_REG_FAB_STATUS, value);
      waited++;
    end while ((value & (FAB_STATUS_REQS | FAB_STATUS_PORT_READY)) != 0 && waited < 100);
    if ((value & (FAB_STATUS_REQS | FAB_STATUS_PORT_READY)) != 0)
      fail($sformatf("FAB_STATUS 0x%08h: port still ready or requests left after the disable", value));

    u_home_apb.write(HOME_IRQ_STATUS, '1);
    u_home_apb.write(HOME_IRQ_ENABLE, IRQ_QUIESCE_DONE0);

    // Stop the fabric clock for the drain, since the cache must answer recalls from the core
    @(negedge fab_clk);
    fab_clk_run = 0;
    note("reload: fabric clock stopped");
    recalls_before = recalls_seen;
    data_before = recall_data_seen;
    u_home_apb.write(REGION0_CMD, CMD_QUIESCE);
    quiesce_cycle = cycle;
    note("reload: region 0 quiesced at the home");
    while (!home_irq && cycle - quiesce_cycle < 50000) tick();
    done_cycle = cycle;
    if (!home_irq) fail("quiesce-done interrupt not raised 50000 cycles after the quiesce");
    drained = recall_data_seen - data_before;
    $display("MEASURE sys_quiesce_full drain_cycles %0d cycles (home's figure %0d for %0d lines)",
             done_cycle - quiesce_cycle, int'(HOME_DRAIN_FIGURE), HOME_DRAIN_LINES);
    $display("MEASURE sys_quiesce_full drained_lines %0d lines (%0d recalls)", drained,
             recalls_seen - recalls_before);
    if (drained != quarter.size())
      fail($sformatf("%0d recalls answered with data in the drain, expected %0d", drained,
                     quarter.size()));
    u_home_apb.read_expect(REGION0_STATE, 32'h33, {26'h0, 2'd2, 2'h0, REGION_ISOLATED},
                           "region 0 state after the quiesce");
    u_home_apb.read_expect(HOME_IRQ_STATUS, IRQ_REGION_FAILED, '0, "region failed bits");
    u_home_apb.write(HOME_IRQ_STATUS, IRQ_QUIESCE_DONE0);
    cache_apb.expect_read(lines_valid_reg(0), 0, '1, "LINES_VALID0 after the drain");
    cache_apb.expect_read(counter_reg(COUNTER_RECALL_DATA), quarter.size(), '1,
                          "RECALL_DATA after the drain");
    memory_drain("drain");
    foreach (quarter[i]) begin
      line_value_t seen;
      seen.data = cha_tb_pkg::mem_read_data(quarter[i]);
      seen.poison = cha_tb_pkg::mem_read_poison(quarter[i]);
      if (!line_matches(seen, shadow_get(quarter[i])))
        fail($sformatf("memory line 0x%0h after the drain: %s", quarter[i],
                       first_difference(seen, shadow_get(quarter[i]))));
    end

    // Reset the fabric while its clock is stopped, then release it on the restarted clock
    fab_rst_n = 1'b0;
    tick(4);
    fab_clk_run = 1;
    repeat (8) @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    note("reload: fabric reset done, clock running");

    set_home_window(1, WINDOW1_BASE, WINDOW1_LIMIT);
    u_home_apb.write(REGION0_WIN_ENABLE, 32'h3);
    enable_region(3);
    enable_model_homes();
    cache_apb.expect_read(RC_REG_HOME_STATUS, 32'h300, 32'h300, "home 0 epoch at the cache");
    enable_port();
    note("reload: port enabled with epoch 3");

    // Checked traffic on old lines and on the new window
    for (int i = 0; i < 64; i++) later.push_back(quarter[8*i+urange(0, 7)]);
    for (int t = 0; t < 4; t++)
      for (int s = 0; s < 8; s++) later.push_back(quarter_line(0, s * 7, WINDOW1_CTAG + t));
    shared_traffic(later, share_pool_other(), 1500, 25);
    flush_and_compare(later, share_pool_other());
  endtask

  task automatic test_sys_poison();
    cha_line_t rpoison_line;
    cha_line_t rresp_line;
    cha_line_t clean_line;
    cha_tb_pkg::line_poison_t words;
    line_value_t value;
    line_list_t lines;
    line_list_t no_lines;
    logic [APB_DATA_W-1:0] status;
    watchdog_limit = 100000;
    start(0.5);
    rpoison_line = quarter_line(0, 9, WINDOW0_CTAG + 16);
    rresp_line = quarter_line(0, 10, WINDOW0_CTAG + 16);
    clean_line = quarter_line(0, 11, WINDOW0_CTAG + 16);
    lines = '{rpoison_line, rresp_line, clean_line};

    // Poison on three words of one read, RRESP on the other, both on the accelerator's fetch
    words = 8'b0010_0101;
    u_memory.inject_poison[rpoison_line] = words;
    u_memory.inject_rresp[rresp_line] = 1;
    value = shadow_get(rpoison_line);
    value.poison |= words;
    set_value(rpoison_line, value);
    value = shadow_get(rresp_line);
    value.poison = '1;
    set_value(rresp_line, value);
    void'(shadow_get(clean_line));
    note("poison: loads of a line read with RPOISON and of one read with an RRESP error");
    foreach (lines[i])
      for (int b = 0; b < BEATS; b++) acc_send(ACC_LOAD, lines[i], b, '0, '0);
    acc_drain("poisoned fills");
    if (acc_poisoned_loads != 4)
      fail($sformatf("%0d loads returned poison, expected 4", acc_poisoned_loads));

    // Whole words written lose their poison, partly written words keep it
    note("poison: stores over the poisoned words, then loads again");
    acc_send(ACC_STORE, rpoison_line, 0, 32'h000f_00ff, random_beat());
    acc_send(ACC_STORE, rpoison_line, 1, 32'h0000_ff00, random_beat());
    acc_send(ACC_STORE, rresp_line, 1, '1, random_beat());
    acc_send(ACC_STORE, rresp_line, 0, 32'h0f00_0000, random_beat());
    foreach (lines[i])
      for (int b = 0; b < BEATS; b++) acc_send(ACC_LOAD, lines[i], b, '0, '0);
    acc_drain("stores over poison");
    check_port0("poisoned fills");

    // The home must log the memory errors and keep the region active
    u_home_apb.read(HOME_IRQ_STATUS, status);
    if ((status & IRQ_MEMORY_ERROR) == 0)
      fail($sformatf("home IRQ_STATUS 0x%08h: no memory error after RRESP", status));
    if ((status & IRQ_REGION_FAILED) != 0)
      fail($sformatf("home IRQ_STATUS 0x%08h: a region failed on a memory error", status));
    u_home_apb.read_expect(REGION0_STATE, 32'h33, {26'h0, 2'd1, 2'h0, REGION_ACTIVE},
                           "region 0 state after the memory errors");
    u_home_apb.read(HOME_ERRLOG_STATUS, status);
    if (status[7:0] == 0) fail("home error log empty after the memory errors");
    cache_apb.expect_read(counter_reg(COUNTER_ERROR_ANSWERS), 0, '1, "ERROR_ANSWERS");

    // The host reads the lines back from the cache with their poison
    note("poison: host reads of the lines, recalled from the cache");
    foreach (lines[i]) host_issue(OP_READ_SHARED, lines[i]);
    host_drain("host reads of poisoned lines");
    if (host_reads_checked != lines.size())
      fail($sformatf("%0d host reads checked, expected %0d", host_reads_checked, lines.size()));

    // Accelerator traffic goes on around the poisoned lines
    shared_traffic(share_pool_home0(WINDOW0_CTAG + 32), no_lines, 500, 20);
    lines = {lines, share_pool_home0(WINDOW0_CTAG + 32)};
    flush_and_compare(lines, no_lines);
  endtask

  task automatic run_test(string name);
    case (name)
      "sys_share": test_sys_share();
      "sys_quiesce_full": test_sys_quiesce_full();
      "sys_poison": test_sys_poison();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
