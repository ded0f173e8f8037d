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

  // MISSES from the ports. MISSES equals the read-owns sent since the last reset or
  // COUNTER_CLEAR, less the second read-own of an entry whose line a recall took before its
  // waiting requests ran again. A read-own is taken as such a repeat when it comes from the entry
  // of its line's last read-own, no other line has used that entry since, and a request of the
  // line accepted before the line's last fill is still unanswered when the new grant or error
  // answer arrives, because a waiting request cannot be answered earlier. An abort may end one
  // unsent entry for each line of its home with a request in the core, a clear may fall between
  // an allocation and its read-own, and a fabric reset hides the requests it leaves in the core,
  // so each of them widens the expected range.
  typedef struct {
    int unsigned tag;
    longint unsigned accepted;
  } misses_request_t;

  longint unsigned misses_read_owns;
  longint unsigned misses_repeats;
  longint unsigned misses_abort_slack;
  longint unsigned misses_clear_slack;
  longint unsigned misses_hidden_slack;
  logic [RC_HOMES-1:0][EPOCH_W-1:0] misses_epoch_seen;
  cha_line_t misses_entry_line[RC_HOMES][int unsigned];
  logic [BEATS-1:0] misses_entry_beats[RC_HOMES][int unsigned];
  bit misses_entry_repeat[RC_HOMES][int unsigned];
  cha_line_t misses_entry_last_line[RC_HOMES][int unsigned];
  int unsigned misses_line_entry[cha_line_t];
  misses_request_t misses_before_fill[cha_line_t][$];

  // Count the lines that may hold a miss entry of one home, or of every home with RC_HOMES
  function automatic int unsigned lines_in_core(int unsigned home);
    bit seen[cha_line_t];
    foreach (scoreboard.outstanding[tag])
      if (home == RC_HOMES || home_of(scoreboard.outstanding[tag].line) == home)
        seen[scoreboard.outstanding[tag].line] = 1;
    foreach (scoreboard.orphaned[line])
      if (home == RC_HOMES || home_of(line) == home) seen[line] = 1;
    return seen.size();
  endfunction

  // Record the requests of a line that its fill finds unanswered
  function automatic void misses_fill(cha_line_t line);
    misses_request_t request;
    misses_before_fill[line].delete();
    foreach (scoreboard.outstanding[tag]) begin
      if (scoreboard.outstanding[tag].line != line) continue;
      request.tag = tag;
      request.accepted = scoreboard.outstanding[tag].accepted;
      misses_before_fill[line].push_back(request);
    end
  endfunction

  function automatic bit misses_waiting(cha_line_t line);
    if (!misses_before_fill.exists(line)) return 0;
    foreach (misses_before_fill[line][i]) begin
      int unsigned tag = misses_before_fill[line][i].tag;
      if (scoreboard.outstanding.exists(tag) && scoreboard.outstanding[tag].line == line
          && scoreboard.outstanding[tag].accepted == misses_before_fill[line][i].accepted)
        return 1;
    end
    return 0;
  endfunction

  // Decide whether the read-own of an entry was a repeat, then forget the entry
  function automatic void misses_close(int unsigned home, int unsigned entry);
    cha_line_t line = misses_entry_line[home][entry];
    if (misses_entry_repeat[home].exists(entry)) begin
      if (misses_waiting(line)) misses_repeats++;
      else if (scoreboard.orphaned.exists(line)) misses_hidden_slack++;
    end
    misses_entry_line[home].delete(entry);
    misses_entry_beats[home].delete(entry);
    misses_entry_repeat[home].delete(entry);
  endfunction

  // Close the miss entries of a home that an abort ends
  function automatic void misses_abort(int unsigned home);
    int unsigned entries[$];
    cha_line_t lines[$];
    foreach (misses_entry_line[home][entry]) entries.push_back(entry);
    foreach (entries[i]) misses_close(home, entries[i]);
    foreach (misses_line_entry[line]) if (home_of(line) == home) lines.push_back(line);
    foreach (lines[i]) begin
      misses_line_entry.delete(lines[i]);
      misses_before_fill.delete(lines[i]);
    end
    misses_abort_slack += lines_in_core(home);
  endfunction

  function automatic void misses_read_own(int unsigned home, cha_req_t req);
    cha_line_t line = req.addr[ADDR_W-1:OFFSET_W];
    int unsigned entry = int'(req.txn_id);
    misses_read_owns++;

    // Drop the line that last used this entry, which has freed since
    if (misses_entry_last_line[home].exists(entry)) begin
      cha_line_t last = misses_entry_last_line[home][entry];
      if (last != line && misses_line_entry.exists(last) && misses_line_entry[last] == entry)
        misses_line_entry.delete(last);
    end

    // Mark a possible repeat, decided at its answer
    if (misses_line_entry.exists(line) && misses_line_entry[line] == entry
        && (misses_waiting(line) || scoreboard.orphaned.exists(line)))
      misses_entry_repeat[home][entry] = 1;
    misses_line_entry[line] = entry;
    misses_entry_last_line[home][entry] = line;
    misses_entry_line[home][entry] = line;
    misses_entry_beats[home][entry] = '0;
  endfunction

  // Take a grant beat; an error answer or the second beat ends the read-own
  function automatic void misses_grant_beat(int unsigned home, cha_dat_t beat);
    int unsigned entry = int'(beat.txn_id);
    cha_line_t line;
    if (!misses_entry_line[home].exists(entry)) return;
    line = misses_entry_line[home][entry];
    if (beat.error || beat.grant != GRANT_OWNED) begin
      misses_close(home, entry);
      return;
    end
    misses_entry_beats[home][entry][beat.beat] = 1'b1;
    if (&misses_entry_beats[home][entry]) begin
      misses_close(home, entry);
      misses_fill(line);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      misses_read_owns = 0;
      misses_repeats = 0;
      misses_abort_slack = 0;
      misses_clear_slack = 0;
      misses_hidden_slack = 0;
      for (int h = 0; h < RC_HOMES; h++) begin
        misses_entry_line[h].delete();
        misses_entry_beats[h].delete();
        misses_entry_repeat[h].delete();
        misses_entry_last_line[h].delete();
      end
      misses_line_entry.delete();
      misses_before_fill.delete();
      if (scoreboard != null) scoreboard.orphaned.delete();
    end else if (scoreboard != null) begin
      // Count read-owns, answers and aborts by epoch
      for (int h = 0; h < RC_HOMES; h++) begin
        if (home_epoch[h] != misses_epoch_seen[h]) misses_abort(h);
        if (home_dat_in_valid[h] && home_dat_in_ready[h]
            && !home_dat_in[h].txn_id[RC_TXN_TABLE_BIT])
          misses_grant_beat(h, home_dat_in[h]);
        if (home_req_valid[h] && home_req[h].opcode == OP_READ_OWN)
          misses_read_own(h, home_req[h]);
      end

      // Count aborts and clears by register
      if (u_apb_if.psel && u_apb_if.penable && u_apb_if.pwrite && u_apb_if.pstrb[0]) begin
        if (u_apb_if.paddr == RC_REG_HOME_CMD)
          for (int h = 0; h < RC_HOMES; h++) if (u_apb_if.pwdata[h]) misses_abort(h);
        if (u_apb_if.paddr == RC_REG_COUNTER_CLEAR && u_apb_if.pwdata[0]) begin
          misses_read_owns = 0;
          misses_repeats = 0;
          misses_abort_slack = 0;
          misses_hidden_slack = 0;
          misses_clear_slack += lines_in_core(RC_HOMES);

          // Drop open repeats, whose read-owns went out before the clear
          for (int h = 0; h < RC_HOMES; h++) misses_entry_repeat[h].delete();
        end
      end
    end
    misses_epoch_seen = home_epoch;
  end

  function automatic longint unsigned saturated(longint unsigned value);
    return (value > 64'hffff_ffff) ? 64'hffff_ffff : value;
  endfunction

  // Compare MISSES with the read-owns less the repeats, exactly where nothing widened the range
  task automatic check_misses();
    logic [APB_DATA_W-1:0] misses;
    longint unsigned expected;
    longint unsigned slack;
    longint unsigned low;
    longint unsigned high;
    int unsigned entries[$];

    // Close read-owns that got no answer
    for (int h = 0; h < RC_HOMES; h++) begin
      entries.delete();
      foreach (misses_entry_line[h][entry]) entries.push_back(entry);
      foreach (entries[i]) misses_close(h, entries[i]);
    end

    read_counter(COUNTER_MISSES, misses);
    expected = misses_read_owns - misses_repeats;
    slack = misses_clear_slack + misses_hidden_slack;
    low = saturated((expected > slack) ? expected - slack : 0);
    high = saturated(expected + misses_abort_slack);
    if (low == high)
      $display("TEST %s: MISSES %0d, %0d read-owns sent, %0d of them repeats, expected exactly %0d",
               test_name, misses, misses_read_owns, misses_repeats, low);
    else
      $display("TEST %s: MISSES %0d, %0d read-owns sent, %0d of them repeats, expected %0d to %0d %s",
               test_name, misses, misses_read_owns, misses_repeats, low, high,
               "after aborts, clears or fabric resets");
    if (misses < low || misses > high)
      fail($sformatf("MISSES reads %0d, expected %0d to %0d from %0d read-owns, %0d of them repeats",
                     misses, low, high, misses_read_owns, misses_repeats));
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
    check_misses();
    if (scoreboard.accepted == 0) fail("no request was accepted");
    if (u_dut.u_cha_rc_top_checker.failures != 0)
      fail($sformatf("%0d port checker failures", u_dut.u_cha_rc_top_checker.failures));
    if (error_count == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED: %0d errors, first: %s", test_name, error_count, first_error);
    $finish;
  endtask
