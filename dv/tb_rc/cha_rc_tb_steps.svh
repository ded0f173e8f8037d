// Common test steps

  localparam logic [APB_DATA_W-1:0] STATUS_PORT_READY = 32'h1;
  localparam logic [APB_DATA_W-1:0] STATUS_RESET_HOLD = 32'h2;
  localparam logic [APB_DATA_W-1:0] STATUS_FAB_IN_RESET = 32'h4;
  localparam logic [APB_DATA_W-1:0] STATUS_REQS = 32'h7f00;
  localparam int unsigned IRQ_LOGGED = 0;
  localparam int unsigned IRQ_LOST = 1;
  localparam int unsigned IRQ_TIMEOUT = 2;
  localparam int unsigned IRQ_ABORT_DONE = 4;
  localparam int unsigned COUNTER_HITS = 0;
  localparam int unsigned COUNTER_MISSES = 1;
  localparam int unsigned COUNTER_RECALLS = 2;
  localparam int unsigned COUNTER_RECALL_DATA = 3;
  localparam int unsigned COUNTER_WRITEBACKS = 4;
  localparam int unsigned COUNTER_EVICTS = 5;
  localparam int unsigned COUNTER_ERROR_ANSWERS = 6;
  localparam int unsigned COUNTER_TIMEOUTS = 7;

  // Figures measured by the test, printed beside their targets at the end
  string figures[$];
  bit figures_missed;

  function automatic void figure_at_least(string what, real value, real target, string unit);
    figures.push_back($sformatf("FIGURE %s: %0.3f %s, target at least %0.3f%s", what, value, unit,
                                target, (value >= target) ? "" : " MISSED"));
    if (value < target) begin
      figures_missed = 1;
      fail($sformatf("target missed: %s is %0.3f %s, target at least %0.3f", what, value, unit, target));
    end
  endfunction

  function automatic void figure_at_most(string what, real value, real target, string unit);
    figures.push_back($sformatf("FIGURE %s: %0.3f %s, target at most %0.3f%s", what, value, unit,
                                target, (value <= target) ? "" : " MISSED"));
    if (value > target) begin
      figures_missed = 1;
      fail($sformatf("target missed: %s is %0.3f %s, target at most %0.3f", what, value, unit, target));
    end
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_fab_cycles(int unsigned count);
    repeat (count) @(posedge fab_clk);
  endtask

  // Assert both resets, then release each synchronously to its own clock
  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    fab_rst_n = 1'b0;
    agent.fabric_reset();
    wait_cycles(RESET_CYCLES);
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        if (fab_clk_run) begin
          @(posedge fab_clk);
          fab_rst_n <= 1'b1;
        end
      end
    join
  endtask

  // Reset of the fabric side alone, asserted between fabric edges
  task automatic fabric_reset(int unsigned fab_cycles);
    @(negedge fab_clk);
    fab_rst_n = 1'b0;
    agent.fabric_reset();
    wait_fab_cycles(fab_cycles);
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
  endtask

  task automatic enable_homes();
    for (int h = 0; h < RC_HOMES; h++) homes[h].enable();
    wait_cycles(REGION_CREDITS + 4);
  endtask

  task automatic read_status(output logic [APB_DATA_W-1:0] status);
    apb.read(RC_REG_FAB_STATUS, status);
  endtask

  // Open the accelerator port and wait until its ready is open at the crossing
  task automatic enable_port();
    logic [APB_DATA_W-1:0] status;
    apb.write(RC_REG_FAB_CTRL, 32'h1);
    for (int i = 0; i < 200; i++) begin
      read_status(status);
      if (status & STATUS_PORT_READY) return;
    end
    fail($sformatf("FAB_STATUS 0x%08h: the port does not open after FAB_CTRL.ENABLE", status));
  endtask

  // Reset, enable the homes and open the port
  task automatic start(real ratio);
    fab_ratio = ratio;
    note($sformatf("fabric clock at %0.2f of the home clock", ratio));
    reset_all();
    enable_homes();
    apb.write(RC_REG_IRQ_STATUS, 32'hf0);
    enable_port();
  endtask

  function automatic int unsigned outstanding();
    return scoreboard.outstanding.size() + agent.presenting + agent.directed.size();
  endfunction

  // Stop new requests and wait until every request has had its response
  task automatic drain(int unsigned limit, string when);
    agent.sending = 0;
    for (int unsigned i = 0; i < limit && outstanding() != 0; i++) @(posedge clk);
    if (outstanding() != 0) scoreboard.report_outstanding(when);
  endtask

  // Wait until the homes have no transaction or message left
  task automatic settle_homes(int unsigned limit);
    bit busy;
    for (int unsigned i = 0; i < limit; i++) begin
      busy = 0;
      for (int h = 0; h < RC_HOMES; h++)
        if (!homes[h].failed && homes[h].busy()) busy = 1;
      if (!busy) return;
      @(posedge clk);
    end
  endtask

  // Recall every line the homes see as owned and check what comes back; a fill acknowledged
  // meanwhile is caught by the next round
  task automatic recall_everything(int unsigned limit);
    cha_line_t owned[$];
    for (int round = 0; round < 4; round++) begin
      settle_homes(limit);
      for (int h = 0; h < RC_HOMES; h++) begin
        if (homes[h].failed) continue;
        owned.delete();
        foreach (homes[h].owner[line]) owned.push_back(line);
        foreach (owned[i]) while (!homes[h].recall(owned[i])) @(posedge clk);
      end
    end
    settle_homes(limit);
    for (int h = 0; h < RC_HOMES; h++)
      if (!homes[h].failed && homes[h].owned_count() != 0)
        fail($sformatf("home %0d still sees %0d lines owned after recalling all", h,
                       homes[h].owned_count()));
  endtask

  function automatic acc_txn_t request(cha_rc_acc_op_e opcode, cha_line_t line, bit beat,
                                       logic [BE_W-1:0] byte_en = '1, int unsigned tag = RC_TAGS);
    acc_txn_t txn;
    txn.tag = tag;
    txn.opcode = opcode;
    txn.line = line;
    txn.beat = beat;
    txn.byte_en = (opcode == ACC_STORE) ? byte_en : '0;
    txn.data = agent.rng.beat();
    txn.lenient = 0;
    return txn;
  endfunction

  task automatic send(cha_rc_acc_op_e opcode, cha_line_t line, bit beat,
                      logic [BE_W-1:0] byte_en = '1, int unsigned tag = RC_TAGS);
    agent.directed.push_back(request(opcode, line, beat, byte_en, tag));
  endtask

  // Load every line once and wait for the fills
  task automatic warm(cha_line_t lines[$], bit dirty);
    foreach (lines[i]) send(dirty ? ACC_STORE : ACC_LOAD, lines[i], 0);
    drain(20000 + 40 * lines.size(), "warming the cache");
  endtask

  function automatic real ratio_of(longint unsigned count, longint unsigned cycles);
    return (cycles == 0) ? 0.0 : real'(count) / real'(cycles);
  endfunction

  task automatic read_counter(int unsigned index, output logic [APB_DATA_W-1:0] value);
    apb.read(RC_REG_COUNTER + APB_ADDR_W'(4 * index), value);
  endtask

  // Final checks of every test: nothing outstanding, every figure within target
  task automatic finish_test();
    drain(20000, "end of test");
    settle_homes(20000);
    wait_cycles(20);
    $display("TEST %s: %0d requests, %0d responses, %0d error responses, %0d loads and %0d owner data checked",
             test_name, scoreboard.accepted, scoreboard.responded, scoreboard.error_responses,
             ref_model.loads_checked, ref_model.owner_data_checked);
    for (int h = 0; h < RC_HOMES; h++)
      $display("TEST %s: home %0d: %0d read-owns, %0d acks, %0d writebacks, %0d stale, %0d evicts, %0d recalls (%0d with data), %0d error answers, %0d rewrites",
               test_name, h, homes[h].read_owns, homes[h].acks, homes[h].writebacks,
               homes[h].stale_completions, homes[h].evicts, homes[h].recalls,
               homes[h].recall_data_answers, homes[h].error_answers, homes[h].rewrites);
    foreach (figures[i]) $display("%s", figures[i]);
    if (scoreboard.accepted == 0) fail("no request was accepted");
    if (u_dut.u_cha_rc_top_checker.failures != 0)
      fail($sformatf("%0d port checker failures", u_dut.u_cha_rc_top_checker.failures));
    if (error_count == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED: %0d errors, first: %s", test_name, error_count, first_error);
    $finish;
  endtask
