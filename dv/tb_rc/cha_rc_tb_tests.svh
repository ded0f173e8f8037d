// Region cache tests

  localparam int unsigned HOME_SETS = RC_SETS / RC_HOMES;

  // Working sets
  function automatic void add_lines(ref cha_line_t lines[$], input int unsigned count,
                                    input longint unsigned base);
    for (int unsigned i = 0; i < count; i++)
      lines.push_back(make_line(i % RC_HOMES, (i / RC_HOMES) * 7 + base, base + i / RC_HOMES + 1));
  endfunction

  // Lines of one set of one home, more than the ways, so fills displace victims
  function automatic void add_set_lines(ref cha_line_t lines[$], input int unsigned home,
                                        input int unsigned set,
                                        int unsigned count, longint unsigned base);
    for (int unsigned i = 0; i < count; i++) lines.push_back(make_line(home, set, base + i));
  endfunction

  function automatic cha_line_t error_line(int unsigned home, int unsigned index);
    cha_line_t line;
    line = make_line(home, index, 40 + index);
    line[ERROR_LINE_BIT] = 1'b1;
    return line;
  endfunction

  function automatic void lively_homes();
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 8;
      homes[h].grant_max = 90;
      homes[h].comp_min = 3;
      homes[h].comp_max = 40;
      homes[h].recall_per_mille = 30;
      homes[h].crossing_per_mille = 300;
      homes[h].rewrite_per_mille = 300;
      homes[h].rewrite_poison_per_mille = 60;
      homes[h].in_ready_per_mille = 750;
      homes[h].out_valid_per_mille = 750;
      homes[h].take_per_mille = 700;
    end
  endfunction

  function automatic void random_traffic(longint unsigned count);
    agent.lines.delete();
    add_lines(agent.lines, 24, 3);
    add_lines(agent.lines, 160, 1000);
    for (int h = 0; h < RC_HOMES; h++) add_set_lines(agent.lines, h, 5, RC_WAYS + 4, 7000);
    for (int h = 0; h < RC_HOMES; h++) agent.lines.push_back(error_line(h, 1));
    agent.store_per_mille = 450;
    agent.partial_per_mille = 350;
    agent.valid_per_mille = 700;
    agent.ready_per_mille = 700;
    agent.send_limit = agent.sent + count;
    agent.sending = 1;
  endfunction

  task automatic wait_sent(longint unsigned limit_cycles);
    for (longint unsigned i = 0; i < limit_cycles && agent.sent < agent.send_limit; i++)
      @(posedge clk);
  endtask

  // Random traffic at one clock ratio, optionally with the fabric clock stopped now and then
  task automatic test_random(real ratio, longint unsigned count, bit stop_clock);
    ref_model.initial_poison_per_mille = 25;
    lively_homes();
    start(ratio);
    random_traffic(count);
    while (agent.sent < agent.send_limit) begin
      wait_cycles(1500);
      if (stop_clock) begin
        note("fabric clock stopped");
        fab_clk_run = 0;
        wait_cycles(600);
        fab_clk_run = 1;
        note("fabric clock running");
      end
    end
    drain(30000, "random traffic");
    recall_everything(20000);
  endtask

  // Whole reset in mid-traffic: the cache and the homes start again, memory keeps its data
  task automatic test_reset_traffic();
    ref_model.initial_poison_per_mille = 10;
    lively_homes();
    start(0.9);
    for (int round = 0; round < 3; round++) begin
      random_traffic(600);
      wait_cycles(700 + 300 * round);
      note("whole reset in mid-traffic");
      reset_all();
      scoreboard.fabric_reset();
      foreach (ref_model.lines[line]) ref_model.reload_from_memory(line);
      enable_homes();
      enable_port();
    end
    random_traffic(800);
    wait_sent(40000);
    drain(30000, "after the resets");
    recall_everything(20000);
  endtask

  // Fabric reset alone in mid-traffic, three times, requests resumed at once with reused tags
  task automatic test_fab_reset_traffic();
    ref_model.initial_poison_per_mille = 10;
    lively_homes();
    start(0.5);
    for (int round = 0; round < 3; round++) begin
      random_traffic(500);
      wait_cycles(900 + 200 * round);
      note("fabric reset in mid-traffic");
      fabric_reset(3 + round);
    end
    random_traffic(600);
    wait_sent(40000);
    drain(30000, "after the fabric resets");
    recall_everything(20000);
  endtask

  // A7: misses outstanding to a slow home, then a fabric reset and the same tags at once
  task automatic test_a7_tag_reuse();
    logic [APB_DATA_W-1:0] status;
    cha_line_t slow[$];
    longint unsigned reset_done;
    start(1.0);
    homes[0].grant_min = 500;
    homes[0].grant_max = 600;
    add_set_lines(slow, 0, 9, 6, 300);
    for (int i = 0; i < 6; i++) send((i % 2) ? ACC_STORE : ACC_LOAD, slow[i], i % 2, '1, i);
    for (int i = 0; i < 6; i++) send(ACC_LOAD, make_line(1, 3, 20 + i), 0, '1, 10 + i);
    wait_cycles(200);
    fabric_reset(2);
    reset_done = cycle;

    // The same tags again, to lines the old requests did not touch
    for (int i = 0; i < 6; i++) send(ACC_LOAD, make_line(2, 4, 50 + i), 1, '1, i);
    for (int i = 0; i < 6; i++) send(ACC_STORE, make_line(3, 4, 60 + i), 0, '1, 10 + i);
    wait_cycles(20);
    read_status(status);
    if (!(status & STATUS_RESET_HOLD))
      fail($sformatf("FAB_STATUS 0x%08h: no reset hold while old misses are in the core", status));

    // The first new request may be taken only once the old misses have been filled
    while (scoreboard.accepted == 12 && cycle - reset_done < 5000) @(posedge clk);
    if (homes[0].acks < 6)
      fail($sformatf("a request of the new fabric was taken with %0d of the 6 old misses unfilled",
                     6 - homes[0].acks));
    drain(5000, "after the fabric reset");
    note($sformatf("hold lasted until about %0d cycles after the reset", cycle - reset_done));
  endtask

  // Accesses in the first cycle after each reset
  task automatic test_reset_first_cycle();
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    fab_ratio = 0.9;
    agent.present_in_reset = 1;
    send(ACC_LOAD, make_line(1, 2, 3), 0, '1, 7);
    @(negedge clk);
    rst_n = 1'b0;
    fab_rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);

    // Home clock: a register read and both homes' enables in the first cycle
    fork
      begin
        @(posedge fab_clk);
        fab_rst_n <= 1'b1;
      end
      begin
        @(posedge clk);
        rst_n <= 1'b1;
        #0.1;
        for (int h = 0; h < RC_HOMES; h++) begin
          homes[h].enable();
          homes[h].step();
        end
        apb.transfer(0, RC_REG_MISS_TIMEOUT, '0, '0, rdata, slverr, 1);
        if (rdata !== 32'(RC_MISS_TIMEOUT_RESET) || slverr)
          fail($sformatf("first-cycle read of MISS_TIMEOUT: 0x%08h, error %0b", rdata, slverr));
      end
    join
    wait_cycles(REGION_CREDITS + 4);
    for (int h = 0; h < RC_HOMES; h++)
      if (homes[h].count != REGION_CREDITS) fail($sformatf("home %0d credits not all counted", h));
    if (scoreboard.accepted != 0) fail("a request was taken before FAB_CTRL.ENABLE");
    enable_port();
    drain(3000, "first request after reset");

    // Fabric reset alone, request presented throughout and in its first cycle
    send(ACC_STORE, make_line(1, 2, 3), 0, '1, 7);
    send(ACC_LOAD, make_line(1, 2, 3), 0, '1, 8);
    fabric_reset(4);
    drain(3000, "first request after the fabric reset");
    agent.present_in_reset = 0;
    if (scoreboard.accepted < 2) fail("requests of the first cycles after the resets were not served");
  endtask

  // Register map, reset values, access errors
  task automatic test_regs();
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    logic [APB_ADDR_W-1:0] unmapped[$] = '{12'h01c, 12'h030, 12'h03c, 12'h054, 12'h07c, 12'h0a4, 12'h100, 12'hffc};
    logic [APB_ADDR_W-1:0] read_only[$] = '{RC_REG_FAB_STATUS, RC_REG_HOME_STATUS, RC_REG_LINES_VALID,
                                            RC_REG_ERRLOG_INFO, RC_REG_ERRLOG_ADDR_LO,
                                            RC_REG_ERRLOG_ADDR_HI, RC_REG_ERRLOG_STATUS, RC_REG_COUNTER};
    logic [APB_ADDR_W-1:0] write_only[$] = '{RC_REG_HOME_CMD, RC_REG_ERRLOG_POP, RC_REG_COUNTER_CLEAR};
    cha_line_t lines[$];
    fab_ratio = 1.2;
    reset_all();

    // Reset values
    apb.expect_read(RC_REG_FAB_CTRL, 0, '1, "reset value");
    apb.expect_read(RC_REG_FAB_STATUS, 0, STATUS_PORT_READY | STATUS_REQS, "reset value");
    apb.expect_read(RC_REG_MISS_TIMEOUT, 32'(RC_MISS_TIMEOUT_RESET), '1, "reset value");
    apb.expect_read(RC_REG_HOME_STATUS, 0, '1, "reset value");
    apb.expect_read(RC_REG_IRQ_STATUS, 0, '1, "reset value");
    apb.expect_read(RC_REG_IRQ_ENABLE, 0, '1, "reset value");
    for (int h = 0; h < RC_HOMES; h++)
      apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * h), 0, '1, "reset value");
    apb.expect_read(RC_REG_ERRLOG_INFO, 0, '1, "reset value");
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "reset value");
    for (int i = 0; i < RC_COUNTERS; i++)
      apb.expect_read(RC_REG_COUNTER + APB_ADDR_W'(4 * i), 0, '1, "reset value");

    // Read-write fields and byte strobes
    apb.write(RC_REG_MISS_TIMEOUT, 32'hffff_ffff);
    apb.expect_read(RC_REG_MISS_TIMEOUT, 32'h00ff_ffff, '1, "MISS_TIMEOUT width");
    apb.transfer(1, RC_REG_MISS_TIMEOUT, 32'h0012_3456, 4'b0010, rdata, slverr);
    apb.expect_read(RC_REG_MISS_TIMEOUT, 32'h00ff_34ff, '1, "MISS_TIMEOUT byte 1 alone");
    apb.write(RC_REG_MISS_TIMEOUT, 32'(RC_MISS_TIMEOUT_RESET));
    apb.write(RC_REG_IRQ_ENABLE, 32'hffff_ffff);
    apb.expect_read(RC_REG_IRQ_ENABLE, 32'h7 | ((32'h1 << RC_HOMES) - 1) << 4, '1, "IRQ_ENABLE fields");
    apb.write(RC_REG_IRQ_ENABLE, 0);
    apb.write(RC_REG_FAB_CTRL, 32'hffff_fffe);
    apb.expect_read(RC_REG_FAB_CTRL, 0, '1, "FAB_CTRL bits above ENABLE");

    // Errors
    foreach (unmapped[i]) begin
      apb.transfer(0, unmapped[i], '0, '0, rdata, slverr);
      if (!slverr) fail($sformatf("no PSLVERR on a read of unmapped offset 0x%03h", unmapped[i]));
      apb.transfer(1, unmapped[i], '1, '1, rdata, slverr);
      if (!slverr) fail($sformatf("no PSLVERR on a write of unmapped offset 0x%03h", unmapped[i]));
    end
    foreach (read_only[i]) begin
      apb.transfer(1, read_only[i], '1, '1, rdata, slverr);
      if (!slverr) fail($sformatf("no PSLVERR on a write of read-only 0x%03h", read_only[i]));
    end
    foreach (write_only[i]) begin
      apb.transfer(0, write_only[i], '0, '0, rdata, slverr);
      if (slverr || rdata != 0)
        fail($sformatf("read of write-only 0x%03h: 0x%08h, error %0b", write_only[i], rdata, slverr));
    end
    apb.expect_read(RC_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after the errors");

    // Live fields: epochs, port status, lines valid and counters
    enable_homes();
    apb.expect_read(RC_REG_HOME_STATUS, 32'h5555 & ((32'h1 << (2 * RC_HOMES)) - 1) << 8, '1,
                    "epochs after one enable");
    enable_port();
    for (int h = 0; h < RC_HOMES; h++) add_set_lines(lines, h, 3, 3, 77);
    warm(lines, 0);
    foreach (lines[i]) send(ACC_LOAD, lines[i], 1);
    drain(4000, "hits");
    for (int h = 0; h < RC_HOMES; h++)
      apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * h), 3, '1, "LINES_VALID after 3 fills");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_MISSES, lines.size(), '1, "MISSES");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_HITS, lines.size(), '1, "HITS");
    apb.expect_read(RC_REG_FAB_STATUS, STATUS_PORT_READY, '1, "FAB_STATUS when idle");
    recall_everything(4000);
    // Wait for the count of the last answer, which a read sees from the second cycle after the
    // home took it
    repeat (2) @(posedge clk);
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_RECALLS, lines.size(), '1, "RECALLS");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_RECALL_DATA, 0, '1, "RECALL_DATA");
    apb.transfer(1, RC_REG_COUNTER_CLEAR, 32'h1, 4'b0010, rdata, slverr);
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_HITS, lines.size(), '1, "HITS after a clear without PSTRB[0]");
    apb.write(RC_REG_COUNTER_CLEAR, 32'h1);
    for (int i = 0; i < RC_COUNTERS; i++)
      apb.expect_read(RC_REG_COUNTER + APB_ADDR_W'(4 * i), 0, '1, "counter after COUNTER_CLEAR");
    for (int h = 0; h < RC_HOMES; h++)
      apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * h), 0, '1, "LINES_VALID after the recalls");
  endtask

  // MISSES counts allocated miss entries and HITS the requests that hit, replays after a fill
  // included. The home holds each grant 60 cycles so that the requests behind the first join it.
  task automatic expect_counts(string what, logic [APB_DATA_W-1:0] misses_before,
                               logic [APB_DATA_W-1:0] hits_before, longint unsigned read_owns_before,
                               int unsigned misses, int unsigned hits);
    logic [APB_DATA_W-1:0] misses_now;
    logic [APB_DATA_W-1:0] hits_now;
    longint unsigned read_owns_now;
    read_counter(COUNTER_MISSES, misses_now);
    read_counter(COUNTER_HITS, hits_now);
    read_owns_now = 0;
    for (int h = 0; h < RC_HOMES; h++) read_owns_now += homes[h].read_owns;
    note($sformatf("%s: MISSES up by %0d, HITS up by %0d, %0d read-owns sent", what,
                   misses_now - misses_before, hits_now - hits_before,
                   read_owns_now - read_owns_before));
    if (misses_now - misses_before != misses)
      fail($sformatf("%s: MISSES up by %0d, expected %0d", what, misses_now - misses_before, misses));
    if (hits_now - hits_before != hits)
      fail($sformatf("%s: HITS up by %0d, expected %0d", what, hits_now - hits_before, hits));
    if (read_owns_now - read_owns_before != misses)
      fail($sformatf("%s: %0d read-owns sent, expected %0d", what, read_owns_now - read_owns_before,
                     misses));
  endtask

  task automatic counter_snapshot(output logic [APB_DATA_W-1:0] misses,
                                  output logic [APB_DATA_W-1:0] hits,
                                  output longint unsigned read_owns);
    read_counter(COUNTER_MISSES, misses);
    read_counter(COUNTER_HITS, hits);
    read_owns = 0;
    for (int h = 0; h < RC_HOMES; h++) read_owns += homes[h].read_owns;
  endtask

  task automatic test_counter_joins();
    cha_line_t single;
    cha_line_t pair;
    cha_line_t mixed;
    logic [APB_DATA_W-1:0] misses;
    logic [APB_DATA_W-1:0] hits;
    longint unsigned read_owns;
    start(1.0);
    single = make_line(0, 40, 600);
    pair = make_line(1 % RC_HOMES, 41, 601);
    mixed = make_line(2 % RC_HOMES, 42, 602);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 60;
      homes[h].grant_max = 60;
    end

    counter_snapshot(misses, hits, read_owns);
    note("one load of a new line");
    send(ACC_LOAD, single, 0);
    drain(3000, "one load of a new line");
    expect_counts("one load of a new line", misses, hits, read_owns, 1, 0);

    // The fill completes both loads, so neither runs again
    counter_snapshot(misses, hits, read_owns);
    note("two loads of a new line back to back");
    send(ACC_LOAD, pair, 0);
    send(ACC_LOAD, pair, 1);
    drain(3000, "two loads of a new line");
    expect_counts("two loads of a new line", misses, hits, read_owns, 1, 0);

    // The fill completes the load, and both stores run again and hit
    counter_snapshot(misses, hits, read_owns);
    note("a load and two stores of a new line back to back");
    send(ACC_LOAD, mixed, 0);
    send(ACC_STORE, mixed, 1);
    send(ACC_STORE, mixed, 0, 32'h0000_ffff);
    drain(3000, "a load and two stores of a new line");
    expect_counts("a load and two stores of a new line", misses, hits, read_owns, 1, 2);
  endtask

  // Error log: error answers, pops, overflow and its count
  task automatic test_errlog();
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    cha_line_t refused[$];
    int unsigned total;
    start(1.0);
    apb.write(RC_REG_IRQ_ENABLE, 32'h3);

    // Three error answers, one a home
    for (int i = 0; i < 3; i++) refused.push_back(error_line(i % RC_HOMES, 10 + i));
    foreach (refused[i]) send(ACC_LOAD, refused[i], 0);
    drain(3000, "error answers");
    wait_cycles(8);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 3, '1, "three records");
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h1, 32'h7, "record interrupt");
    if (!irq) fail("irq_o low with a record logged and its interrupt enabled");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_ERROR_ANSWERS, 3, '1, "ERROR_ANSWERS");
    for (int i = 0; i < 3; i++) begin
      apb.read(RC_REG_ERRLOG_INFO, info);
      apb.read(RC_REG_ERRLOG_ADDR_LO, addr_lo);
      apb.read(RC_REG_ERRLOG_ADDR_HI, addr_hi);
      if (!info[31] || info[27:24] != RC_ERR_ANSWER || info[7] != 1'b0)
        fail($sformatf("record %0d: ERRLOG_INFO 0x%08h, expected a valid error answer of a miss entry", i, info));
      if ({addr_hi[15:0], addr_lo} != addr_of(refused[i]) || int'(info[17:16]) != home_of(refused[i]))
        fail($sformatf("record %0d: home %0d address 0x%04h%08h, expected home %0d line address 0x%012h",
                       i, info[17:16], addr_hi[15:0], addr_lo, home_of(refused[i]), addr_of(refused[i])));
      apb.write(RC_REG_ERRLOG_POP, 0);
    end
    apb.expect_read(RC_REG_ERRLOG_INFO, 0, 32'h8000_0000, "empty log");
    apb.write(RC_REG_IRQ_STATUS, 32'h1);
    apb.expect_read(RC_REG_IRQ_STATUS, 0, 32'h7, "record interrupt cleared");

    // Overflow: twelve more records into a log of eight
    refused.delete();
    for (int i = 0; i < 12; i++) refused.push_back(error_line(i % RC_HOMES, 20 + i));
    foreach (refused[i]) send(ACC_LOAD, refused[i], 1);
    drain(3000, "error answers");
    wait_cycles(8);
    apb.expect_read(RC_REG_ERRLOG_STATUS, (4 << 16) | RC_LOG_DEPTH, '1, "full log with four lost");
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h3, 32'h7, "record and overflow interrupts");
    total = 0;
    for (int i = 0; i < 16; i++) begin
      apb.read(RC_REG_ERRLOG_INFO, info);
      if (!info[31]) break;
      total++;
      apb.write(RC_REG_ERRLOG_POP, 0);
    end
    if (total != RC_LOG_DEPTH) fail($sformatf("%0d records popped from a full log", total));
    apb.expect_read(RC_REG_ERRLOG_STATUS, 4 << 16, '1, "lost count kept after the pops");
    apb.write(RC_REG_IRQ_STATUS, 32'h3);
    wait_cycles(3);
    if (irq) fail("irq_o high after clearing every enabled status bit");
  endtask

  // Miss timeout: reported once between one and two periods, entry kept; 0 turns it off
  task automatic test_timeout();
    logic [APB_DATA_W-1:0] info;
    cha_line_t line;
    start(1.0);
    apb.write(RC_REG_MISS_TIMEOUT, 200);
    apb.write(RC_REG_IRQ_ENABLE, 32'h4);
    homes[1].grant_min = 700;
    homes[1].grant_max = 700;
    line = make_line(1, 6, 99);
    send(ACC_LOAD, line, 0);
    wait_cycles(150);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "no record before the timeout");
    wait_cycles(300);
    apb.expect_read(RC_REG_ERRLOG_STATUS, 1, '1, "one timeout record");
    apb.read(RC_REG_ERRLOG_INFO, info);
    if (info[27:24] != RC_ERR_MISS_TIMEOUT || int'(info[17:16]) != home_of(line))
      fail($sformatf("timeout record 0x%08h, expected a miss timeout of home 1", info));
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h4, 32'h4, "timeout interrupt");
    if (!irq) fail("irq_o low with the timeout interrupt enabled");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_TIMEOUTS, 1, '1, "TIMEOUTS");
    drain(2000, "timed-out miss");
    apb.expect_read(RC_REG_ERRLOG_STATUS, 1, '1, "still one record after the fill");
    if (scoreboard.error_responses != 0) fail("a timed-out miss ended with an error");

    // Timing off
    apb.write(RC_REG_ERRLOG_POP, 0);
    apb.write(RC_REG_MISS_TIMEOUT, 0);
    send(ACC_LOAD, make_line(1, 7, 98), 1);
    drain(2000, "miss without timing");
    apb.expect_read(RC_REG_ERRLOG_STATUS, 0, '1, "no record with timing off");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_TIMEOUTS, 1, '1, "TIMEOUTS unchanged");
  endtask

  // A home fails with misses waiting on it; software aborts it by register or by a new epoch
  task automatic test_abort(bit by_epoch);
    logic [APB_DATA_W-1:0] status;
    cha_line_t lost[$];
    cha_line_t waiting[$];
    int unsigned victim_home;
    longint unsigned errors_before;
    victim_home = (RC_HOMES > 2) ? 2 : 0;
    lively_homes();
    for (int h = 0; h < RC_HOMES; h++) homes[h].recall_per_mille = 0;
    start(0.9);
    apb.write(RC_REG_IRQ_ENABLE, 32'hf0);
    random_traffic(1200);
    wait_sent(30000);
    drain(20000, "traffic before the failure");

    // Lines the failed home will lose, and misses that will wait on it
    add_set_lines(lost, victim_home, 11, 4, 500);
    foreach (lost[i]) send(ACC_STORE, lost[i], i % 2);
    drain(3000, "lines of the home that fails");
    homes[victim_home].fail_now();
    wait_cycles(2);
    add_set_lines(waiting, victim_home, 12, 5, 600);
    foreach (waiting[i]) send(i % 2 ? ACC_STORE : ACC_LOAD, waiting[i], 0);
    foreach (lost[i]) send(ACC_LOAD, lost[i], i % 2);
    wait_cycles(400);
    if (scoreboard.outstanding_of_home(victim_home) != waiting.size())
      fail($sformatf("%0d requests wait on the failed home, expected the %0d misses",
                     scoreboard.outstanding_of_home(victim_home), waiting.size()));

    // Abort
    apb.write(RC_REG_IRQ_STATUS, 32'hf0);
    errors_before = scoreboard.error_responses;
    scoreboard.abort_home(victim_home);
    if (by_epoch) homes[victim_home].enable();
    else apb.write(RC_REG_HOME_CMD, 32'h1 << victim_home);
    apb.read(RC_REG_HOME_STATUS, status);
    note($sformatf("HOME_STATUS 0x%08h right after the abort", status));
    drain(3000, "requests of the aborted home");
    if (scoreboard.error_responses - errors_before != waiting.size())
      fail($sformatf("%0d error responses after the abort, expected %0d",
                     scoreboard.error_responses - errors_before, waiting.size()));
    wait_cycles(10);
    apb.expect_read(RC_REG_HOME_STATUS, 0, 32'hf, "ABORT_BUSY after the waiting requests ended");
    apb.expect_read(RC_REG_IRQ_STATUS, 32'h10 << victim_home, 32'hf0, "abort done interrupt");
    if (!irq) fail("irq_o low with the abort done interrupt enabled");
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * victim_home), 0, '1, "lines of the aborted home");

    // The home comes back: lost lines read as poison, everything else as before
    if (!by_epoch) homes[victim_home].enable();
    wait_cycles(REGION_CREDITS + 4);
    foreach (lost[i]) send(ACC_LOAD, lost[i], 0);
    foreach (waiting[i]) send(ACC_LOAD, waiting[i], 1);
    random_traffic(600);
    wait_sent(30000);
    drain(20000, "traffic after the abort");
    recall_everything(20000);
  endtask

  // Port disable: ready closes, requests in the cache complete, REQS falls to 0
  task automatic test_port_disable();
    logic [APB_DATA_W-1:0] status;
    longint unsigned taken;
    lively_homes();
    start(0.5);
    random_traffic(100000);
    wait_cycles(1500);
    apb.write(RC_REG_FAB_CTRL, 0);
    wait_cycles(30);
    taken = scoreboard.accepted;
    for (int i = 0; i < 400; i++) begin
      read_status(status);
      if ((status & (STATUS_REQS | STATUS_PORT_READY)) == 0) break;
    end
    if ((status & (STATUS_REQS | STATUS_PORT_READY)) != 0)
      fail($sformatf("FAB_STATUS 0x%08h after disabling the port and waiting", status));
    wait_cycles(200);
    if (scoreboard.accepted != taken) fail("requests taken with the port disabled");
    if (scoreboard.outstanding.size() != 0) scoreboard.report_outstanding("port disabled");
    enable_port();
    agent.send_limit = agent.sent + 500;
    wait_sent(20000);
    drain(20000, "after the port was enabled again");
  endtask

  // Reload: close the port, recall everything, reset the fabric with its clock stopped, new epochs
  task automatic test_reload();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] log_status;
    lively_homes();
    start(1.2);
    random_traffic(1500);
    wait_sent(40000);
    apb.write(RC_REG_FAB_CTRL, 0);
    for (int i = 0; i < 400; i++) begin
      read_status(status);
      if ((status & (STATUS_REQS | STATUS_PORT_READY)) == 0) break;
    end
    if ((status & (STATUS_REQS | STATUS_PORT_READY)) != 0)
      fail($sformatf("port ready and REQS do not fall to 0: FAB_STATUS 0x%08h", status));
    drain(100, "reload");
    for (int h = 0; h < RC_HOMES; h++) homes[h].recall_per_mille = 0;
    recall_everything(20000);
    apb.read(RC_REG_ERRLOG_STATUS, log_status);

    // Fabric reset with its clock stopped, as while a new accelerator loads
    fab_clk_run = 0;
    fab_rst_n = 1'b0;
    agent.fabric_reset();
    wait_cycles(50);
    read_status(status);
    if (!(status & STATUS_FAB_IN_RESET)) fail($sformatf("FAB_STATUS 0x%08h: fabric reset not seen", status));
    fab_clk_run = 1;
    wait_fab_cycles(3);
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    for (int h = 0; h < RC_HOMES; h++) begin
      scoreboard.abort_home(h);
      homes[h].enable();
    end
    wait_cycles(REGION_CREDITS + 8);
    for (int h = 0; h < RC_HOMES; h++)
      apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * h), 0, '1, "lines after the reload");
    apb.expect_read(RC_REG_ERRLOG_STATUS, log_status, '1, "no record from the reload");
    enable_port();
    random_traffic(1500);
    wait_sent(40000);
    drain(20000, "after the reload");
    if (scoreboard.lenient_errors != 0) fail("error responses in the reload, where nothing was outstanding");
    recall_everything(20000);
  endtask

  // A1: burst of misses to one home at its request limit with no credits, every fill displacing a
  // dirty victim; no home timeout may fire, and the acknowledge latency is measured
  task automatic test_a1_ack_at_limit();
    cha_line_t victims[$];
    cha_line_t burst[$];
    start(1.0);
    for (int s = 0; s < 4; s++) add_set_lines(victims, 0, 20 + s, RC_WAYS, 100);
    warm(victims, 1);
    homes[0].tracker_limit = 6;
    homes[0].grant_min = 20;
    homes[0].grant_max = 40;
    homes[0].answer_timeout = 1000;
    for (int s = 0; s < 4; s++) add_set_lines(burst, 0, 20 + s, RC_WAYS, 200);
    foreach (burst[i]) send(ACC_LOAD, burst[i], i % 2);
    drain(20000, "burst at the request limit");
    settle_homes(5000);
    if (homes[0].writebacks + homes[0].stale_completions < burst.size())
      fail($sformatf("%0d writebacks for %0d dirty victims", homes[0].writebacks, burst.size()));
    figure_at_most("RSP_ACK after the second grant beat, home at its request limit",
                   homes[0].ack_latency_max, 4, "cycles");
  endtask

  // A3: recalls of victims whose writeback or evict waits for a credit
  task automatic test_a3_recall_held_victim();
    cha_line_t old_lines[$];
    cha_line_t new_lines[$];
    longint unsigned writebacks_before;
    longint unsigned evicts_before;
    start(1.0);
    for (int dirty = 1; dirty >= 0; dirty--) begin
      old_lines.delete();
      new_lines.delete();
      add_set_lines(old_lines, 0, 30 + dirty, RC_WAYS, 100);
      add_set_lines(new_lines, 0, 30 + dirty, RC_WAYS, 200);
      warm(old_lines, dirty);
      homes[0].credit_hold = 1;
      writebacks_before = homes[0].writebacks + homes[0].stale_completions;
      evicts_before = homes[0].evicts;
      foreach (new_lines[i]) send(ACC_LOAD, new_lines[i], 0);
      drain(5000, "fills with victims held for credits");
      wait_cycles(20);
      foreach (old_lines[i]) void'(homes[0].recall(old_lines[i]));
      settle_homes(3000);
      homes[0].credit_hold = 0;
      wait_cycles(300);
      settle_homes(3000);
      foreach (old_lines[i]) begin
        foreach (homes[0].writeback_lines[j])
          if (homes[0].writeback_lines[j] == old_lines[i])
            fail($sformatf("writeback of line 0x%0h sent after its recall took it", old_lines[i]));
        foreach (homes[0].evict_lines[j])
          if (homes[0].evict_lines[j] == old_lines[i])
            fail($sformatf("evict of line 0x%0h sent after its recall took it", old_lines[i]));
      end
      if (homes[0].stale_completions != 0)
        fail($sformatf("%0d stale writebacks or evicts: a held victim was sent after its recall",
                       homes[0].stale_completions));
      note($sformatf("%s victims: %0d recalls with data, %0d writebacks and %0d evicts sent",
                     dirty ? "dirty" : "clean", homes[0].recall_data_answers,
                     homes[0].writebacks + homes[0].stale_completions - writebacks_before,
                     homes[0].evicts - evicts_before));
    end
    if (homes[0].recall_data_answers != RC_WAYS)
      fail($sformatf("%0d recalls answered with data, expected the %0d dirty lines",
                     homes[0].recall_data_answers, RC_WAYS));
  endtask

  // A4: three loads of a line, its recall right after the acknowledge, at several delays
  task automatic test_a4_recall_before_replay();
    cha_line_t line;
    start(1.0);
    for (int delay = 0; delay < 10; delay++) begin
      line = make_line(delay % RC_HOMES, 40, 300 + delay);
      homes[delay % RC_HOMES].recall_after_ack = delay;
      send(ACC_LOAD, line, 0);
      send(ACC_STORE, line, 1, 32'h0f0f_00ff);
      send(ACC_LOAD, line, 1);
      send(ACC_LOAD, line, 0);
      drain(3000, $sformatf("loads with a recall %0d cycles after the acknowledge", delay));
      homes[delay % RC_HOMES].recall_after_ack = -1;
      settle_homes(2000);
    end
  endtask

  // A6: grants with poison and no error are filled, acknowledged and returned with their poison
  task automatic test_a6_poisoned_grant();
    cha_line_t lines[$];
    line_value_t value;
    start(1.0);
    add_lines(lines, 16, 4000);
    foreach (lines[i]) begin
      value = ref_model.memory_value(lines[i]);
      value.poison = (i % 2) ? '1 : line_poison_t'(i * 37 + 1);
      void'(ref_model.rewrite_memory(lines[i], value));
    end
    foreach (lines[i]) begin
      send(ACC_LOAD, lines[i], 0);
      send(ACC_LOAD, lines[i], 1);
    end
    drain(5000, "poisoned grants");
    settle_homes(2000);
    for (int h = 0; h < RC_HOMES; h++)
      if (homes[h].acks != homes[h].grants) fail($sformatf("home %0d: %0d grants, %0d acknowledges", h,
                                                           homes[h].grants, homes[h].acks));
    if (scoreboard.error_responses != 0) fail("a poisoned grant was taken for an error answer");
    if (scoreboard.poisoned_loads == 0) fail("no load returned poison");
    for (int h = 0; h < RC_HOMES; h++)
      apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * h), 16 / RC_HOMES, '1, "poisoned lines installed");
  endtask

  // A8: poison word by word through fills, partial and whole-word stores, writeback and recall
  task automatic test_a8_poison_words();
    cha_line_t line;
    cha_line_t evicted;
    cha_line_t fillers[$];
    line_value_t value;
    start(1.0);
    line = make_line(0, 50, 11);
    evicted = make_line(1, 51, 12);
    value = ref_model.memory_value(line);
    value.poison = 8'b0011_0011;
    void'(ref_model.rewrite_memory(line, value));
    value = ref_model.memory_value(evicted);
    value.poison = 8'b1100_0110;
    void'(ref_model.rewrite_memory(evicted, value));

    // Loads, a partial store into a poisoned word, a whole-word store, loads again
    send(ACC_LOAD, line, 0);
    send(ACC_LOAD, line, 1);
    send(ACC_STORE, line, 0, 32'h0000_000f);
    send(ACC_STORE, line, 0, 32'h0000_ff00);
    send(ACC_STORE, line, 1, 32'h00ff_00f0);
    send(ACC_LOAD, line, 0);
    send(ACC_LOAD, line, 1);
    send(ACC_STORE, evicted, 1, 32'hff00_0000);
    send(ACC_STORE, evicted, 0, 32'h0000_0f00);
    drain(3000, "poison stores");

    // Recall data of one line, writeback data of the other
    void'(homes[0].recall(line));
    add_set_lines(fillers, 1, 51, RC_WAYS + 1, 700);
    foreach (fillers[i]) send(ACC_LOAD, fillers[i], 0);
    drain(5000, "fills that displace the poisoned line");
    settle_homes(3000);
    if (homes[0].recall_data_answers != 1) fail("the poisoned dirty line was not recalled with data");
    if (homes[1].writebacks == 0) fail("the poisoned dirty line was not written back");
    send(ACC_LOAD, line, 0);
    send(ACC_LOAD, evicted, 1);
    drain(3000, "poisoned lines fetched again");
  endtask

  // A9: 32 misses in flight, hits running beside them
  task automatic test_a9_misses_with_hits();
    cha_line_t hot[$];
    cha_line_t cold[$];
    int unsigned in_flight;
    int unsigned in_flight_max;
    longint unsigned hits_before;
    longint unsigned window_start;
    longint unsigned hits_in_window;
    start(1.0);
    add_lines(hot, 16, 60);
    warm(hot, 0);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 700;
      homes[h].grant_max = 760;
    end
    for (int i = 0; i < RC_MISS; i++) send(ACC_LOAD, make_line(i % RC_HOMES, 30 + i / RC_HOMES, 900), 0);
    agent.lines = hot;
    agent.store_per_mille = 300;
    agent.partial_per_mille = 0;
    agent.valid_per_mille = 1000;
    agent.ready_per_mille = 1000;
    agent.max_outstanding = RC_TAGS;
    agent.send_limit = 0;
    agent.sending = 1;
    in_flight_max = 0;
    hits_before = 0;
    window_start = 0;
    for (int i = 0; i < 600; i++) begin
      @(posedge clk);
      in_flight = 0;
      for (int h = 0; h < RC_HOMES; h++) in_flight += homes[h].misses_in_flight;
      if (in_flight > in_flight_max) in_flight_max = in_flight;
      if (in_flight == RC_MISS && window_start == 0) begin
        window_start = cycle;
        hits_before = scoreboard.responded;
      end
    end
    hits_in_window = scoreboard.responded - hits_before;
    agent.sending = 0;
    figure_at_least("misses in flight", in_flight_max, RC_MISS, "misses");
    note($sformatf("%0d hits answered in %0d cycles with %0d misses in flight", hits_in_window,
                   cycle - window_start, in_flight_max));
    if (window_start == 0 || hits_in_window < 100) fail("hits did not run beside the misses in flight");
    drain(5000, "misses in flight");
  endtask

  // A10: recall latency while fills of all homes arrive together
  task automatic test_a10_recall_during_fills();
    cha_line_t owned[$];
    cha_line_t burst[$];
    int unsigned latencies_before;
    start(1.0);
    add_lines(owned, 64, 70);
    warm(owned, 1);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 150;
      homes[h].grant_max = 150;
    end
    add_lines(burst, RC_MISS, 2000);
    foreach (burst[i]) send(ACC_LOAD, burst[i], 0);
    wait_cycles(140);

    // One recall at a time through the fill burst
    latencies_before = 0;
    foreach (owned[i]) begin
      int unsigned home;
      home = home_of(owned[i]);
      void'(homes[home].recall(owned[i]));
      while (homes[home].lines[owned[i]].recall_queued) @(posedge clk);
      if (i == 24) break;
    end
    drain(5000, "fill burst");
    figure_at_most("recall answered after it is taken, during fills from every home",
                   homes_recall_latency_max(), 12, "cycles");
  endtask

  function automatic int unsigned homes_recall_latency_max();
    int unsigned worst = 0;
    for (int h = 0; h < RC_HOMES; h++)
      if (homes[h].recall_latency_max > worst) worst = homes[h].recall_latency_max;
    return worst;
  endfunction

  // Recall latency, one recall at a time, with the fabric busy and with its clock stopped
  task automatic test_recall_latency();
    cha_line_t owned[$];
    int unsigned running_max;
    start(1.0);
    add_lines(owned, 48, 80);
    warm(owned, 0);
    foreach (owned[i]) if (i % 2) send(ACC_STORE, owned[i], 1);
    drain(3000, "dirty half");
    random_traffic(100000);
    agent.lines.delete();
    add_lines(agent.lines, 32, 8000);
    for (int i = 0; i < 24; i++) begin
      int unsigned home;
      home = home_of(owned[i]);
      void'(homes[home].recall(owned[i]));
      while (homes[home].lines[owned[i]].recall_queued) @(posedge clk);
      wait_cycles(5);
    end
    running_max = homes_recall_latency_max();
    figure_at_most("recall answered after it is taken, fabric running", running_max, 12, "cycles");
    agent.sending = 0;
    wait_cycles(100);
    fab_clk_run = 0;
    for (int h = 0; h < RC_HOMES; h++) homes[h].recall_latency_max = 0;
    for (int i = 24; i < 48; i++) begin
      int unsigned home;
      home = home_of(owned[i]);
      void'(homes[home].recall(owned[i]));
      while (homes[home].lines[owned[i]].recall_queued) @(posedge clk);
      wait_cycles(5);
    end
    figure_at_most("recall answered after it is taken, fabric clock stopped",
                   homes_recall_latency_max(), 12, "cycles");
    fab_clk_run = 1;
  endtask

  // Five recalls of homes 2, 3 and 1, then one of home 0 taken while their answers are still
  // going out, so home 0's recall is not alone. Fills of homes 1 to 3 that displace dirty victims
  // run between the recalls and slow the pipeline.
  task automatic test_recall_bound_other_homes();
    localparam int unsigned FILL_SETS = 4;
    localparam int unsigned FILL_LEAD = 4;
    int unsigned order[3] = '{2, 3, 1};
    cha_line_t owned[RC_HOMES][$];
    cha_line_t all[$];
    cha_line_t full[$];
    int unsigned sent_before[RC_HOMES];
    int unsigned answers_before[RC_HOMES];
    int unsigned done_before[RC_HOMES];
    longint unsigned data_before[RC_HOMES];
    longint unsigned others_first;
    longint unsigned others_last;
    longint unsigned others_answered;
    longint unsigned home_zero_taken;
    bit queued;
    if (RC_HOMES != 4) $fatal(1, "test %s is written for the product size", test_name);
    start(1.0);

    // Own dirty lines in every home and full sets of dirty lines in homes 1 to 3
    owned[0].push_back(make_line(0, 60, 900));
    owned[1].push_back(make_line(1, 60, 900));
    for (int h = 2; h < RC_HOMES; h++) begin
      owned[h].push_back(make_line(h, 60, 900));
      owned[h].push_back(make_line(h, 61, 900));
    end
    for (int h = 0; h < RC_HOMES; h++) foreach (owned[h][i]) all.push_back(owned[h][i]);
    for (int h = 1; h < RC_HOMES; h++)
      for (int k = 0; k < FILL_SETS; k++) add_set_lines(full, h, 80 + k, RC_WAYS, 1000);
    warm(all, 1);
    warm(full, 1);
    settle_homes(3000);
    for (int h = 0; h < RC_HOMES; h++) begin
      sent_before[h] = homes[h].recall_sent_cycles.size();
      answers_before[h] = homes[h].recall_latencies.size();
      done_before[h] = homes[h].recall_done_cycles.size();
      data_before[h] = homes[h].recall_data_answers;
    end

    // Queue one grant per full set in homes 1 to 3
    for (int h = 1; h < RC_HOMES; h++) homes[h].dat_hold = 1;
    for (int h = 1; h < RC_HOMES; h++)
      for (int k = 0; k < FILL_SETS; k++) send(ACC_LOAD, make_line(h, 80 + k, 990), 0);
    queued = 0;
    for (int i = 0; i < 3000 && !queued; i++) begin
      @(negedge clk);
      queued = 1;
      for (int h = 1; h < RC_HOMES; h++) if (homes[h].dat_q.size() < BEATS * FILL_SETS) queued = 0;
    end
    if (!queued) begin
      fail("the grants of homes 1 to 3 were not queued");
      return;
    end

    // Release the grants, recall the five lines, and home 0's line two cycles later
    for (int h = 1; h < RC_HOMES; h++) homes[h].dat_hold = 0;
    repeat (FILL_LEAD) @(negedge clk);
    foreach (order[i])
      foreach (owned[order[i]][j])
        if (!homes[order[i]].recall(owned[order[i]][j]))
          fail($sformatf("home %0d could not start a recall", order[i]));
    repeat (2) @(negedge clk);
    if (!homes[0].recall(owned[0][0])) fail("home 0 could not start a recall");
    drain(3000, "fills of homes 1 to 3");
    settle_homes(3000);

    // Check that home 0's recall was taken after the five and before their last answer
    for (int h = 0; h < RC_HOMES; h++)
      if (homes[h].recall_sent_cycles.size() - sent_before[h] != owned[h].size()
          || homes[h].recall_latencies.size() - answers_before[h] != owned[h].size()) begin
        fail($sformatf(
             "home %0d: %0d recalls taken and %0d answered, expected %0d",
             h,
             homes[h].recall_sent_cycles.size() - sent_before[h],
             homes[h].recall_latencies.size() - answers_before[h],
             owned[h].size()
             ));
        return;
      end
    home_zero_taken = homes[0].recall_sent_cycles[sent_before[0]];
    others_first = '1;
    others_last = 0;
    others_answered = 0;
    for (int h = 1; h < RC_HOMES; h++) begin
      for (int i = sent_before[h]; i < homes[h].recall_sent_cycles.size(); i++) begin
        if (homes[h].recall_sent_cycles[i] < others_first)
          others_first = homes[h].recall_sent_cycles[i];
        if (homes[h].recall_sent_cycles[i] > others_last)
          others_last = homes[h].recall_sent_cycles[i];
      end
      for (int i = answers_before[h]; i < homes[h].recall_answer_cycles.size(); i++) begin
        if (homes[h].recall_answer_cycles[i] > others_answered)
          others_answered = homes[h].recall_answer_cycles[i];
      end
    end
    note($sformatf(
         "recalls of homes 2, 3 and 1 taken in cycles %0d to %0d, last answer taken in %0d",
         others_first,
         others_last,
         others_answered
         ));
    note($sformatf(
         "recall of home 0 taken in cycle %0d, answer taken %0d cycles later",
         home_zero_taken,
         homes[0].recall_latencies[answers_before[0]]
         ));
    if (home_zero_taken <= others_last || home_zero_taken >= others_answered)
      fail("home 0's recall was not taken while the other homes' recalls were being answered");

    // Check every recall answered once, with its data
    for (int h = 0; h < RC_HOMES; h++) begin
      if (homes[h].recall_done_cycles.size() - done_before[h] != owned[h].size()
          || homes[h].recall_data_answers - data_before[h] != owned[h].size())
        fail($sformatf(
             "home %0d: %0d recalls finished, %0d with data, expected %0d with data",
             h,
             homes[h].recall_done_cycles.size() - done_before[h],
             homes[h].recall_data_answers - data_before[h],
             owned[h].size()
             ));
      foreach (owned[h][i]) begin
        if (homes[h].owns(owned[h][i]))
          fail($sformatf("home %0d still sees line 0x%0h owned after its recall", h, owned[h][i]));
      end
    end

    // Load the recalled lines back
    foreach (all[i]) send(ACC_LOAD, all[i], i % 2);
    drain(3000, "lines after their recalls");
  endtask

  // A recall of home 0 taken around the second grant beat of one of its read-owns, with the
  // home holding its response ready low for eight cycles once the grant is in. The lead from the
  // grant's release to the recall is swept, so that in some runs the answer waits behind the
  // held RSP_ACK.
  task automatic test_recall_bound_held_response();
    localparam int unsigned HOLD_CYCLES = 8;
    localparam int unsigned WATCH_CYCLES = 200;
    cha_line_t owned[$];
    cha_line_t fresh;
    longint unsigned acks_before;
    longint unsigned data_before;
    int unsigned answers_before;
    int recall_at;
    int release_at;
    int taken;
    int second_beat;
    int ack_shown;
    int ack_taken;
    int answer_shown;
    int answer_taken;
    int unsigned held;
    int unsigned stalls;
    int unsigned reached;
    start(1.0);

    // Own one dirty line of home 0 for each run
    for (int run = 0; run < 9; run++) owned.push_back(make_line(0, 70 + run, 950));
    warm(owned, 1);
    settle_homes(2000);
    reached = 0;

    for (int lead = -4; lead <= 4; lead++) begin
      cha_line_t line;
      line = owned[lead+4];

      fresh = make_line(0, 100 + lead + 4, 960);
      acks_before = homes[0].acks;
      data_before = homes[0].recall_data_answers;
      answers_before = homes[0].recall_latencies.size();

      // Hold the grant in the home until both beats are queued
      homes[0].dat_hold = 1;
      send(ACC_LOAD, fresh, 0);
      for (int i = 0; i < 2000 && homes[0].dat_q.size() < BEATS; i++) @(negedge clk);
      if (homes[0].dat_q.size() < BEATS) begin
        fail($sformatf("lead %0d: grant not queued", lead));
        return;
      end

      // Release the grant and recall the line lead cycles apart, and watch home port 0
      recall_at = (lead < 0) ? 0 : lead;
      release_at = (lead < 0) ? -lead : 0;
      taken = -1;
      second_beat = -1;
      ack_shown = -1;
      ack_taken = -1;
      answer_shown = -1;
      answer_taken = -1;
      held = 0;
      stalls = 0;
      for (int i = 0; i < WATCH_CYCLES && (ack_taken < 0 || answer_taken < 0); i++) begin
        @(negedge clk);
        if (i == release_at) homes[0].dat_hold = 0;
        if (i == recall_at && !homes[0].recall(line))
          fail($sformatf("lead %0d: home 0 could not start a recall", lead));
        if (home_snp_valid[0] && home_snp_ready[0] && home_snp[0].addr == addr_of(line)) taken = i;
        if (home_dat_in_valid[0] && home_dat_in_ready[0] && home_dat_in[0].beat == 1'b1) begin
          second_beat = i;
          homes[0].rsp_out_hold = 1;
        end
        if (home_rsp_out_valid[0]) begin
          if (home_rsp_out[0].opcode == RSP_ACK) begin
            if (ack_shown < 0) ack_shown = i;
            if (home_rsp_out_ready[0]) ack_taken = i;
          end else begin
            if (answer_shown < 0) answer_shown = i;
            if (home_rsp_out_ready[0]) answer_taken = i;
          end
          if (!home_rsp_out_ready[0]) begin
            if (taken >= 0 && answer_shown < 0) stalls++;
            held++;
            if (held >= HOLD_CYCLES) homes[0].rsp_out_hold = 0;
          end
        end
      end
      homes[0].rsp_out_hold = 0;
      if (taken < 0 || second_beat < 0 || ack_taken < 0 || answer_taken < 0) begin
        fail($sformatf(
             "lead %0d: recall taken %0d, second beat %0d, RSP_ACK taken %0d, answer taken %0d",
             lead,
             taken,
             second_beat,
             ack_taken,
             answer_taken
             ));
        return;
      end
      note($sformatf(
           {
             "lead %0d: recall taken in cycle %0d, second grant beat %0d later, RSP_ACK ",
             "presented %0d and taken %0d later, answer presented %0d later with %0d ",
             "cycles of a held response"
           },
           lead,
           homes[0].recall_sent_cycles[$],
           second_beat - taken,
           ack_shown - taken,
           ack_taken - taken,
           answer_shown - taken,
           stalls
           ));
      if (taken < ack_shown && answer_shown > ack_taken) reached++;
      drain(3000, "load of the granted line");
      settle_homes(2000);

      // Check one acknowledge, one answer with its data, and the lines' owners
      if (homes[0].acks - acks_before != 1)
        fail($sformatf("lead %0d: %0d RSP_ACKs, expected 1", lead, homes[0].acks - acks_before));
      if (homes[0].recall_latencies.size() - answers_before != 1
          || homes[0].recall_data_answers - data_before != 1)
        fail($sformatf(
             "lead %0d: %0d recall answers, %0d with data, expected 1 with data",
             lead,
             homes[0].recall_latencies.size() - answers_before,
             homes[0].recall_data_answers - data_before
             ));
      if (homes[0].owns(line)) fail($sformatf("lead %0d: the recalled line is still owned", lead));
      if (!homes[0].owns(fresh)) fail($sformatf("lead %0d: the granted line is not owned", lead));
    end

    note($sformatf("%0d of 9 runs had the answer wait behind the held RSP_ACK", reached));
    if (reached == 0) fail("no run had the recall's answer wait behind the held RSP_ACK");
    recall_everything(5000);
  endtask

  // Dirty recalls of one home back to back, from the first recall taken to the last data beat
  task automatic test_recall_rate();
    cha_line_t owned[$];
    longint unsigned first;
    longint unsigned last;
    int unsigned count;
    start(1.0);
    for (int s = 0; s < 16; s++) add_set_lines(owned, 0, s, RC_WAYS, 100);
    warm(owned, 1);
    count = owned.size();
    foreach (owned[i]) while (!homes[0].recall(owned[i])) @(posedge clk);
    settle_homes(20000);
    if (homes[0].recall_data_answers != count)
      fail($sformatf("%0d recalls answered with data, expected %0d", homes[0].recall_data_answers, count));
    first = homes[0].recall_sent_cycles[0];
    last = homes[0].recall_done_cycles[homes[0].recall_done_cycles.size() - 1];
    figure_at_least("dirty recalls of one home back to back", ratio_of(count, last - first + 1), 0.45,
                    "lines per cycle");
  endtask

  // Hits at equal clocks: loads and full-beat stores, then partial stores
  task automatic test_hit_rate(bit partial);
    cha_line_t hot[$];
    longint unsigned accepted_start;
    longint unsigned cycle_start;
    longint unsigned count;
    int unsigned conflicts;
    acc_txn_t txn;
    start(1.0);
    add_lines(hot, 64, 90);
    warm(hot, 0);
    count = 3000;
    conflicts = 0;
    for (longint unsigned i = 0; i < count + 200; i++) begin
      txn = request((i % 3 == 0) ? ACC_STORE : ACC_LOAD, hot[(i * 7) % hot.size()], i[0]);
      if (partial) begin
        txn.opcode = ACC_STORE;
        txn.byte_en = (agent.rng.next() | 32'h0000_00f0) & 32'hfffe_fffe;
        // Every 16th store is followed by a load of the same line and beat
        if (i % 16 == 15 && i >= 200 && i < count + 200) begin
          agent.directed.push_back(txn);
          txn.opcode = ACC_LOAD;
          txn.byte_en = '0;
          conflicts++;
          i++;
        end
      end
      agent.directed.push_back(txn);
    end
    agent.ready_per_mille = 1000;
    while (agent.sent < 200) @(posedge fab_clk);
    accepted_start = scoreboard.accepted;
    cycle_start = fab_cycle;
    while (scoreboard.accepted < accepted_start + count && agent.directed.size() != 0) @(posedge fab_clk);
    if (partial)
      figure_at_least("partial store hits, fabric clock equal to home clock",
                      ratio_of(scoreboard.accepted - accepted_start, fab_cycle - cycle_start),
                      real'(count) / real'(count + conflicts), "requests per cycle");
    else
      figure_at_least("hits of loads and full-beat stores, fabric clock equal to home clock",
                      ratio_of(scoreboard.accepted - accepted_start, fab_cycle - cycle_start), 1.0,
                      "requests per cycle");
    drain(5000, "hit stream");
  endtask

  // Streaming load misses with a full cache against homes that answer in 80 cycles
  task automatic test_stream(int unsigned beats);
    longint unsigned warm_lines;
    longint unsigned measured;
    longint unsigned acks_at_start;
    longint unsigned cycle_start;
    longint unsigned acks;
    start(1.0);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 80;
      homes[h].grant_max = 80;
      homes[h].comp_min = 80;
      homes[h].comp_max = 80;
    end
    warm_lines = RC_SETS * RC_WAYS;
    measured = RC_SETS * RC_WAYS;
    for (longint unsigned i = 0; i < warm_lines + measured + 64; i++) begin
      cha_line_t line;
      line = make_line(i % RC_HOMES, (i / RC_HOMES) % HOME_SETS, 5000 + i / RC_SETS);
      for (int b = 0; b < beats; b++) agent.directed.push_back(request(ACC_LOAD, line, b[0]));
    end
    agent.ready_per_mille = 1000;
    acks_at_start = 0;
    cycle_start = 0;
    forever begin
      @(posedge clk);
      acks = 0;
      for (int h = 0; h < RC_HOMES; h++) acks += homes[h].acks;
      if (cycle_start == 0 && acks >= warm_lines) begin
        cycle_start = cycle;
        acks_at_start = acks;
      end
      if (cycle_start != 0 && acks >= acks_at_start + measured) break;
      if (cycle > watchdog_limit - 1000) break;
    end
    figure_at_least($sformatf("streaming load misses, %0d beat%s a line, full cache", beats,
                              beats > 1 ? "s" : ""), ratio_of(acks - acks_at_start, cycle - cycle_start),
                    beats > 1 ? 0.25 : 0.33, "lines per cycle");
    agent.directed.delete();
    drain(10000, "streaming misses");
  endtask

  // Load hit and unconflicted miss latencies inside the cache, one request at a time
  task automatic test_pipe_latency();
    cha_line_t hot[$];
    cha_line_t cold[$];
    start(1.0);
    add_lines(hot, 16, 110);
    add_lines(cold, 16, 120);
    warm(hot, 0);
    u_dut.u_cha_rc_tb_probe.clear();
    foreach (hot[i]) begin
      send(ACC_LOAD, hot[i], i % 2);
      drain(200, "load hit");
    end
    if (u_dut.u_cha_rc_tb_probe.responses != hot.size())
      fail($sformatf("probe saw %0d of %0d responses", u_dut.u_cha_rc_tb_probe.responses, hot.size()));
    figure_at_most("load hit, request entering the pipeline to response entering the crossing",
                   u_dut.u_cha_rc_tb_probe.response_latency_max, 5, "cycles");
    u_dut.u_cha_rc_tb_probe.clear();
    foreach (cold[i]) begin
      send(ACC_LOAD, cold[i], 0);
      drain(500, "unconflicted miss");
    end
    if (u_dut.u_cha_rc_tb_probe.read_owns != cold.size())
      fail($sformatf("probe saw %0d of %0d read-owns", u_dut.u_cha_rc_tb_probe.read_owns, cold.size()));
    figure_at_most("unconflicted miss, request entering the pipeline to OP_READ_OWN, credit held",
                   u_dut.u_cha_rc_tb_probe.read_own_latency_max, 4, "cycles");
  endtask

  // Error answer with waiters and no abort
  task automatic test_error_answer_no_abort();
    cha_line_t a;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] busy_seen;
    start(1.0);
    agent.ready_per_mille = 1000;
    a = error_line(0, 3);
    apb.read(RC_REG_IRQ_STATUS, value);
    note($sformatf("IRQ_STATUS before 0x%08h", value));
    for (int i = 0; i < 6; i++) send(ACC_LOAD, a, i % 2);
    busy_seen = 0;
    for (int i = 0; i < 40; i++) begin
      apb.read(RC_REG_HOME_STATUS, value);
      busy_seen |= value;
    end
    drain(2000, "error loads");
    wait_cycles(10);
    apb.read(RC_REG_IRQ_STATUS, value);
    note($sformatf("HOME_STATUS bits seen 0x%08h, IRQ_STATUS after 0x%08h", busy_seen, value));
    if (busy_seen[0]) fail("HOME_STATUS.ABORT_BUSY[0] read 1 with no abort");
    if (value[4]) fail("IRQ_STATUS abort done of home 0 set with no abort");
    finish_test();
  endtask

  // Request picked as an error answer ends its line entry
  task automatic test_error_answer_order();
    cha_line_t a;
    cha_line_t b;
    int unsigned count;
    start(1.0);
    for (int h = 0; h < RC_HOMES; h++) begin
      homes[h].grant_min = 10;
      homes[h].grant_max = 10;
    end
    agent.ready_per_mille = 1000;
    agent.valid_per_mille = 1000;
    count = $urandom_range(40, 55);
    a = error_line(0, 3);
    b = make_line(0, 9, 64'h5151);
    send(ACC_LOAD, b, 0);
    for (int i = 0; i < 2000 && !(homes[0].read_owns >= 1 && homes[0].fifo.size() == 0); i++)
      @(posedge clk);
    homes[0].fifo_hold = 1;
    note("B taken by the home, requests held, streaming loads of A");
    for (int i = 0; i < count; i++) send(ACC_LOAD, a, i % 2);
    for (int i = 0; i < 2000 && !(scoreboard.responded >= 1 && scoreboard.accepted >= 22); i++)
      @(posedge clk);
    note($sformatf("releasing the home with %0d requests accepted", scoreboard.accepted));
    homes[0].fifo_hold = 0;
    fork
      for (int i = 0; i < 120; i++) begin
        @(negedge clk);
        if (u_dut.u_pipe.u_miss.beat_error_done || u_dut.u_pipe.u_miss.update.act != cha_rc_core_pkg::MISS_ACT_NONE)
          $display("[trace %0t] beat_error_done=%0b entry=%0d | S1 act=%s tag=%0d entry=%0d line=%0h kinds=%p valid=%b cursor_valid=%b",
                   $time, u_dut.u_pipe.u_miss.beat_error_done, u_dut.u_pipe.u_miss.beat_entry,
                   u_dut.u_pipe.u_miss.update.act.name(), u_dut.u_pipe.u_miss.update.tag,
                   u_dut.u_pipe.u_miss.update.entry, u_dut.u_pipe.u_miss.update.line,
                   u_dut.u_pipe.u_miss.kind_q, u_dut.u_pipe.u_miss.valid_q[3:0],
                   u_dut.u_pipe.u_miss.cursor_valid_q[3:0]);
      end
    join_none
    finish_test();
  endtask

  // Joins onto a miss entry count nothing in MISSES
  task automatic test_miss_joins();
    cha_line_t first;
    cha_line_t second;
    logic [BE_W-1:0] partial;
    logic [APB_DATA_W-1:0] misses;
    longint unsigned read_owns_before;
    start(1.0);
    agent.valid_per_mille = 1000;
    agent.ready_per_mille = 1000;
    first = make_line(0, 6, 64'h3a1);
    second = make_line(0, 6, 64'h3a2);
    partial = {(BE_W / 4) {4'b0110}};
    read_owns_before = homes[0].read_owns;

    // Hold both read-owns at the home while four requests join the first line and two the second
    homes[0].fifo_hold = 1;
    send(ACC_LOAD, first, 0, '1, 0);
    send(ACC_LOAD, first, 0, '1, 1);
    send(ACC_STORE, first, 1, partial, 2);
    send(ACC_LOAD, second, 1, '1, 3);
    send(ACC_STORE, first, 0, '1, 4);
    send(ACC_STORE, second, 0, partial, 5);
    send(ACC_LOAD, first, 1, '1, 6);
    send(ACC_LOAD, second, 0, '1, 7);
    for (int i = 0; i < 2000 && scoreboard.accepted < 8; i++) @(posedge clk);
    wait_cycles(60);
    note($sformatf("%0d requests accepted, %0d read-owns held at home 0", scoreboard.accepted,
                   homes[0].read_owns - read_owns_before));
    if (homes[0].read_owns - read_owns_before != 2)
      fail($sformatf("%0d read-owns for two missing lines, expected 2",
                     homes[0].read_owns - read_owns_before));
    if (scoreboard.responded != 0)
      fail($sformatf("%0d responses before any grant", scoreboard.responded));
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_MISSES, 2, '1, "MISSES with six joins waiting");

    // Release the grants and check again once every join has run
    homes[0].fifo_hold = 0;
    drain(3000, "joined requests");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_MISSES, 2, '1, "MISSES after the fills");

    // Load both lines again, which hits
    send(ACC_LOAD, first, 0);
    send(ACC_LOAD, second, 1);
    drain(1000, "hits on the filled lines");
    apb.expect_read(RC_REG_COUNTER + 4 * COUNTER_MISSES, 2, '1, "MISSES after the hits");
  endtask

  // Recall answers and victim requests that left on each home port, and the victim requests
  // that each port took from the writeback table
  longint unsigned port_answers[RC_HOMES];
  longint unsigned port_data_answers[RC_HOMES];
  longint unsigned port_writebacks[RC_HOMES];
  longint unsigned port_evicts[RC_HOMES];
  longint unsigned port_victims_taken[RC_HOMES];

  always @(posedge clk) begin
    for (int h = 0; h < RC_HOMES; h++) begin
      if (home_rsp_out_valid[h] && home_rsp_out_ready[h]) begin
        if (home_rsp_out[h].opcode inside {RSP_SNP_ACK, RSP_SNP_ACK_DATA}) port_answers[h]++;
        if (home_rsp_out[h].opcode == RSP_SNP_ACK_DATA) port_data_answers[h]++;
      end
      if (home_req_valid[h] && (home_req[h].opcode == OP_WRITEBACK)) port_writebacks[h]++;
      if (home_req_valid[h] && (home_req[h].opcode == OP_EVICT)) port_evicts[h]++;
      if (u_dut.wb_home_req_valid[h] && u_dut.home_wb_req_ready[h]) port_victims_taken[h]++;
    end
  end

  function automatic longint unsigned port_total(longint unsigned counts[RC_HOMES]);
    longint unsigned total = 0;
    for (int h = 0; h < RC_HOMES; h++) total += counts[h];
    return total;
  endfunction

  task automatic read_counters(output logic [APB_DATA_W-1:0] values[RC_COUNTERS]);
    for (int i = 0; i < RC_COUNTERS; i++) read_counter(i, values[i]);
  endtask

  // Compare the rise of one counter with the messages that left on the ports
  function automatic void expect_rise(string counter, logic [APB_DATA_W-1:0] old_value,
                                      logic [APB_DATA_W-1:0] new_value, longint unsigned sent,
                                      string what);
    note($sformatf("%s up by %0d, %0d %s", counter, new_value - old_value, sent, what));
    if (longint'(new_value - old_value) != sent)
      fail($sformatf("%s up by %0d, but %0d %s", counter, new_value - old_value, sent, what));
  endfunction

  // RECALLS and RECALL_DATA count recalls answered. One recall is answered as usual, and the
  // answer to a second waits at the port behind a home that takes no responses until a new
  // epoch withdraws it.
  task automatic test_recall_abort_counts();
    cha_line_t lines[$];
    logic [APB_DATA_W-1:0] counts_before[RC_COUNTERS];
    logic [APB_DATA_W-1:0] counts_after[RC_COUNTERS];
    longint unsigned answers_before;
    longint unsigned data_answers_before;
    int unsigned home;
    int unsigned waited;
    home = 2 % RC_HOMES;
    start(1.0);
    add_set_lines(lines, home, 20, 2, 610);
    warm(lines, 1);
    settle_homes(2000);
    read_counters(counts_before);
    answers_before = port_total(port_answers);
    data_answers_before = port_total(port_data_answers);

    note("recall of a dirty line, answered");
    void'(homes[home].recall(lines[0]));
    settle_homes(2000);
    if (port_answers[home] - answers_before != 1)
      fail($sformatf("%0d recall answers left home port %0d, expected 1", port_answers[home]
                     - answers_before, home));

    note("recall of a dirty line, answer withdrawn by a new epoch");
    homes[home].in_ready_per_mille = 0;
    wait_cycles(4);
    void'(homes[home].recall(lines[1]));
    waited = 0;
    while (!(home_rsp_out_valid[home] && (home_rsp_out[home].opcode == RSP_SNP_ACK_DATA))
           && (waited < 500)) begin
      @(posedge clk);
      waited++;
    end
    if (!(home_rsp_out_valid[home] && (home_rsp_out[home].opcode == RSP_SNP_ACK_DATA)))
      fail("the second recall's answer never reached the home port");
    wait_cycles(10);
    scoreboard.abort_home(home);
    @(negedge clk);
    homes[home].enable();
    wait_cycles(4);
    homes[home].in_ready_per_mille = 1000;
    wait_cycles(REGION_CREDITS + 8);
    if (port_answers[home] - answers_before != 1)
      fail($sformatf("%0d recall answers left home port %0d, so none was withdrawn",
                     port_answers[home] - answers_before, home));

    read_counters(counts_after);
    expect_rise("RECALLS", counts_before[COUNTER_RECALLS], counts_after[COUNTER_RECALLS],
                port_total(port_answers) - answers_before, "recall answers left the ports");
    expect_rise("RECALL_DATA", counts_before[COUNTER_RECALL_DATA],
                counts_after[COUNTER_RECALL_DATA],
                port_total(port_data_answers) - data_answers_before,
                "recall answers with data left the ports");

    // Both lines come back from memory
    foreach (lines[i]) send(ACC_LOAD, lines[i], i % 2);
    drain(3000, "lines after the abort");
  endtask

  // Fill one set of a home, one line past its ways, then hold the credit pulses and let a
  // newcomer's read-own take the last credit, so its victim request waits at the port. One
  // pulse lets the port take the request, and the new epoch lands in the next cycle.
  task automatic withdraw_victim_request(int unsigned home, bit dirty);
    cha_line_t lines[$];
    cha_line_t newcomer;
    longint unsigned taken_before;
    int unsigned spare_set;
    int unsigned waited;
    note($sformatf("home %0d: %s victim request taken by the port in the cycle before an abort",
                   home, dirty ? "writeback" : "evict"));
    add_set_lines(lines, home, 30, RC_WAYS + 1, 1200);
    warm(lines, dirty);
    settle_homes(2000);
    wait_cycles(REGION_CREDITS + 8);
    homes[home].credit_hold = 1;

    // Take every credit but one with misses in other sets
    spare_set = 31;
    while ((u_dut.home_regs_credit_count[home] > 1) && (spare_set < 31 + 2 * REGION_CREDITS)) begin
      send(ACC_LOAD, make_line(home, spare_set, 1300 + spare_set), 0);
      drain(3000, "misses that take the credits");
      wait_cycles(4);
      spare_set++;
    end
    if (u_dut.home_regs_credit_count[home] != 1)
      fail($sformatf("home %0d: %0d credits left, expected 1", home,
                     u_dut.home_regs_credit_count[home]));

    // The newcomer's fill displaces a victim, whose request waits for a credit
    newcomer = make_line(home, 30, 1250);
    taken_before = port_victims_taken[home];
    send(ACC_LOAD, newcomer, 0);
    drain(3000, "the fill that displaces a victim");
    waited = 0;
    while (!u_dut.wb_home_req_valid[home] && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    if (!u_dut.wb_home_req_valid[home])
      fail($sformatf("home %0d: no victim request waits at the port", home));
    if (u_dut.home_regs_credit_count[home] != 0)
      fail($sformatf("home %0d: %0d credits with the victim request waiting, expected 0", home,
                     u_dut.home_regs_credit_count[home]));

    // One credit pulse, the request taken in the cycle after it, and the epoch in the next
    scoreboard.abort_home(home);
    @(negedge clk);
    homes[home].credit_hold = 0;
    @(negedge clk);
    homes[home].credit_hold = 1;
    @(negedge clk);
    homes[home].enable();
    wait_cycles(REGION_CREDITS + 8);
    homes[home].credit_hold = 0;
    if (port_victims_taken[home] - taken_before != 1)
      fail($sformatf("home %0d: the port took %0d victim requests after the pulse, expected 1",
                     home, port_victims_taken[home] - taken_before));
  endtask

  // WRITEBACKS and EVICTS count requests sent. Each home sends one victim request as usual and
  // has a second withdrawn by a new epoch.
  task automatic test_victim_abort_counts();
    logic [APB_DATA_W-1:0] counts_before[RC_COUNTERS];
    logic [APB_DATA_W-1:0] counts_after[RC_COUNTERS];
    longint unsigned writebacks_before;
    longint unsigned evicts_before;
    start(1.0);
    read_counters(counts_before);
    writebacks_before = port_total(port_writebacks);
    evicts_before = port_total(port_evicts);
    withdraw_victim_request(0, 1);
    withdraw_victim_request(1 % RC_HOMES, 0);
    if (port_writebacks[0] != 1)
      fail($sformatf("%0d writebacks left home port 0, expected the one before the abort",
                     port_writebacks[0]));
    if (port_evicts[1 % RC_HOMES] != 1)
      fail($sformatf("%0d evicts left home port %0d, expected the one before the abort",
                     port_evicts[1 % RC_HOMES], 1 % RC_HOMES));
    read_counters(counts_after);
    expect_rise("WRITEBACKS", counts_before[COUNTER_WRITEBACKS], counts_after[COUNTER_WRITEBACKS],
                port_total(port_writebacks) - writebacks_before, "writebacks left the ports");
    expect_rise("EVICTS", counts_before[COUNTER_EVICTS], counts_after[COUNTER_EVICTS],
                port_total(port_evicts) - evicts_before, "evicts left the ports");
  endtask

  // Wait at falling edges until a home port presents a data beat, or with taken set until the
  // home takes one
  task automatic wait_dat_out(int unsigned home, bit beat, bit taken, int unsigned limit,
                              output bit seen);
    seen = 0;
    for (int unsigned i = 0; i < limit && !seen; i++) begin
      @(negedge clk);
      seen = home_dat_out_valid[home] && (home_dat_out[home].beat == beat)
          && (home_dat_out_ready[home] || !taken);
    end
  endtask

  // Store to a line of the home, wait for its fill, then recall it and expect its data
  task automatic recall_dirty_line(int unsigned home, cha_line_t line, string when);
    longint unsigned data_answers_before;
    send(ACC_STORE, line, 1);
    drain(3000, $sformatf("store to line 0x%0h %s", line, when));
    settle_homes(2000);
    data_answers_before = homes[home].recall_data_answers;
    if (!homes[home].recall(line))
      fail($sformatf("home %0d: recall of line 0x%0h not queued %s", home, line, when));
    settle_homes(2000);
    if (homes[home].recall_data_answers - data_answers_before != 1)
      fail($sformatf("home %0d: %0d recalls answered with data %s, expected 1", home,
                     homes[home].recall_data_answers - data_answers_before, when));
  endtask

  // A home takes beat 0 of a recall's data and then holds its data ready low, with beat 1
  // presented, until software aborts the home by HOME_CMD. The home is enabled again with a new
  // epoch and recalls a second dirty line, whose beats must leave as a new pair with the stored
  // data. The first line's store is lost with the abort.
  task automatic test_beat_order_abort();
    cha_line_t lines[$];
    int unsigned home;
    bit seen;
    home = 1 % RC_HOMES;
    start(1.0);
    add_set_lines(lines, home, 24, 2, 1500);
    send(ACC_STORE, lines[0], 0);
    drain(3000, "store to the first line");
    settle_homes(2000);

    // Recall the first line and hold data ready low from the cycle after beat 0 is taken
    void'(homes[home].recall(lines[0]));
    wait_dat_out(home, 0, 1, 200, seen);
    if (!seen) fail($sformatf("home %0d: beat 0 of the recall data is never taken", home));
    homes[home].dat_out_hold = 1;
    note($sformatf("home %0d takes beat 0 of line 0x%0h and holds its data ready low", home,
                   lines[0]));
    wait_cycles(300);
    @(negedge clk);
    if (!(home_dat_out_valid[home] && (home_dat_out[home].beat == 1)))
      fail($sformatf("home %0d: beat 1 is not presented while the home holds its ready low", home));

    // Abort by register, which withdraws beat 1
    scoreboard.abort_home(home);
    apb.write(RC_REG_HOME_CMD, 32'h1 << home);
    wait_cycles(4);
    if (home_dat_out_valid[home])
      fail($sformatf("home %0d: data still presented 4 cycles after HOME_CMD", home));
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * home), 0, '1,
                    "lines of the aborted home");
    homes[home].dat_out_hold = 0;

    // Enable the home with a new epoch, then recall a second dirty line
    homes[home].enable();
    wait_cycles(REGION_CREDITS + 4);
    recall_dirty_line(home, lines[1], "after the abort");

    // The first line reads as memory holds it, the second as stored
    send(ACC_LOAD, lines[0], 0);
    send(ACC_LOAD, lines[1], 1);
    drain(3000, "lines read after the abort");
  endtask

  // The port's abort falls in exactly the cycle in which the home takes beat 0 of a recall's
  // data. The home holds beat 0 with its ready low and raises the ready in the cycle after the
  // HOME_CMD access, in which the port aborts, so beat 1 is withdrawn before it is presented.
  task automatic test_beat_pair_abort();
    cha_line_t lines[$];
    int unsigned home;
    bit seen;
    bit taken_at_abort;
    bit withdrawn;
    home = 1 % RC_HOMES;
    start(1.0);
    add_set_lines(lines, home, 26, 2, 1600);
    send(ACC_STORE, lines[0], 1);
    drain(3000, "store to the first line");
    settle_homes(2000);

    // Recall the line with the data ready held low, so beat 0 waits at the port
    homes[home].dat_out_hold = 1;
    wait_cycles(2);
    void'(homes[home].recall(lines[0]));
    wait_dat_out(home, 0, 0, 200, seen);
    if (!seen) fail($sformatf("home %0d: beat 0 of the recall data is never presented", home));
    wait_cycles(8);
    @(negedge clk);
    if (!(home_dat_out_valid[home] && (home_dat_out[home].beat == 0) && !home_dat_out_ready[home]))
      fail($sformatf("home %0d: beat 0 does not wait at the port", home));

    // Abort by register, with the ready raised for the cycle after the access
    scoreboard.abort_home(home);
    taken_at_abort = 0;
    withdrawn = 0;
    fork
      apb.write(RC_REG_HOME_CMD, 32'h1 << home);
      begin
        do @(negedge clk); while (!(u_apb_if.psel && u_apb_if.penable));
        homes[home].dat_out_hold = 0;
        @(negedge clk);
        taken_at_abort = home_dat_out_valid[home] && home_dat_out_ready[home]
            && (home_dat_out[home].beat == 0) && u_dut.home_abort[home];
        @(negedge clk);
        withdrawn = !home_dat_out_valid[home];
      end
    join
    if (!taken_at_abort)
      fail($sformatf("home %0d: beat 0 not taken in the cycle of the port's abort", home));
    if (!withdrawn) fail($sformatf("home %0d: data presented in the cycle after the abort", home));
    note($sformatf("home %0d took beat 0 of line 0x%0h in the cycle of the abort", home, lines[0]));
    wait_cycles(20);
    if (homes[home].recall_data_answers != 0)
      fail($sformatf("home %0d: the aborted recall was answered with both beats", home));

    // Enable the home with a new epoch, then recall a second dirty line
    homes[home].enable();
    wait_cycles(REGION_CREDITS + 4);
    recall_dirty_line(home, lines[1], "after the abort");
    send(ACC_LOAD, lines[0], 0);
    send(ACC_LOAD, lines[1], 1);
    drain(3000, "lines read after the abort");
  endtask

  // A HOME_CMD abort falls in a cycle in which a grant beat of the aborted home waits for the
  // miss table behind another home's beat. The abort empties the port's data FIFO, and the other
  // home's misses complete. The abort lands 0 to 5 cycles into the beats, and at least one
  // offset must meet a waiting beat.
  task automatic test_abort_waiting_grant_beat();
    cha_line_t lines[$];
    cha_line_t aborted[$];
    int unsigned home;
    int unsigned other;
    int unsigned reached;
    bit waiting;
    longint unsigned errors_before;
    home = 1 % RC_HOMES;
    other = 0;
    start(1.0);
    if (RC_HOMES < 2) begin
      fail("a grant beat waits for the miss table only with two homes or more");
      return;
    end
    reached = 0;
    for (int unsigned offset = 0; offset < 6; offset++) begin
      // Queue three grants at each home, held
      lines.delete();
      add_set_lines(lines, other, 40 + offset, 3, 2000 + 10 * offset);
      add_set_lines(lines, home, 40 + offset, 3, 2000 + 10 * offset);
      foreach (lines[i]) if (home_of(lines[i]) == home) aborted.push_back(lines[i]);
      homes[other].dat_hold = 1;
      homes[home].dat_hold = 1;
      foreach (lines[i]) send(ACC_LOAD, lines[i], i % 2);
      for (int i = 0; i < 1000; i++) begin
        if (homes[other].dat_q.size() >= 6 && homes[home].dat_q.size() >= 6) break;
        @(posedge clk);
      end
      if (homes[other].dat_q.size() < 6 || homes[home].dat_q.size() < 6)
        fail($sformatf("offset %0d: %0d and %0d grant beats queued, expected 6 at each home",
                       offset, homes[other].dat_q.size(), homes[home].dat_q.size()));

      // Release both homes' beats together and abort the home offset cycles later
      errors_before = scoreboard.error_responses;
      scoreboard.abort_home(home);
      @(negedge clk);
      homes[other].dat_hold = 0;
      homes[home].dat_hold = 0;
      repeat (offset) @(negedge clk);
      waiting = 0;
      fork
        apb.write(RC_REG_HOME_CMD, 32'h1 << home);
        for (int i = 0; i < 10; i++) begin
          @(negedge clk);
          if (u_dut.home_abort[home]) begin
            waiting = u_dut.home_miss_dat_valid[home] && !u_dut.miss_home_dat_ready[home];
            break;
          end
        end
      join
      if (waiting) begin
        reached++;
        note($sformatf("offset %0d: a beat of the home waits for the miss table in the abort cycle",
                       offset));
      end else begin
        note($sformatf("offset %0d: no beat of the home waits in the abort cycle", offset));
      end
      drain(5000, $sformatf("misses around the abort at offset %0d", offset));
      if (scoreboard.error_responses == errors_before)
        fail($sformatf("offset %0d: no error response for the misses of the aborted home", offset));

      // The home sends its remaining beats, which the cache drops, and is enabled again
      for (int i = 0; i < 200 && homes[home].dat_q.size() != 0; i++) @(posedge clk);
      if (homes[home].dat_q.size() != 0)
        fail($sformatf("offset %0d: home %0d still holds %0d grant beats after the abort", offset,
                       home, homes[home].dat_q.size()));
      homes[home].enable();
      wait_cycles(REGION_CREDITS + 4);
    end
    if (reached == 0) fail("no abort met a grant beat waiting for the miss table");

    // The aborted home's lines come back from memory
    foreach (aborted[i]) send(ACC_LOAD, aborted[i], i % 2);
    drain(5000, "lines of the aborted home read again");
  endtask

  // A recall's answer and, for a dirty line, its beat 0 presented at a home port
  function automatic bit answer_presented(int unsigned home, bit dirty);
    return home_rsp_out_valid[home]
        && (home_rsp_out[home].opcode == (dirty ? RSP_SNP_ACK_DATA : RSP_SNP_ACK))
        && (!dirty || (home_dat_out_valid[home] && (home_dat_out[home].beat == 1'b0)));
  endfunction

  // Recall a line at a home port that takes nothing, and wait at a falling edge until its answer
  // has been held there for a few cycles
  task automatic hold_recall_answer(int unsigned home, cha_line_t line, bit dirty);
    if (!homes[home].recall(line))
      fail($sformatf("home %0d: recall of line 0x%0h not queued", home, line));
    for (int i = 0; i < 300 && !answer_presented(home, dirty); i++) @(negedge clk);
    wait_cycles(4);
    @(negedge clk);
    if (!answer_presented(home, dirty))
      fail($sformatf("home %0d: the answer to the recall of line 0x%0h is not held at the port",
                     home, line));
  endtask

  // Drive a home's next epoch on its port a cycle ahead of the model's own enable, with both of
  // the home's readies high, so the home takes what the cache presents in the cycle the epoch
  // changes. The model still counts that cycle in its old epoch and takes the message.
  task automatic new_epoch_taking(int unsigned home);
    homes[home].vif.epoch = EPOCH_W'(homes[home].epoch + 1'b1);
    homes[home].vif.rsp_out_ready = 1'b1;
    homes[home].vif.dat_out_ready = 1'b1;
    homes[home].enable();
    #0.1;
  endtask

  // Check that a home port presents nothing for a number of cycles
  task automatic expect_port_quiet(int unsigned home, int unsigned cycles, string when);
    repeat (cycles) begin
      @(negedge clk);
      if (home_rsp_out_valid[home] || home_dat_out_valid[home]) begin
        fail($sformatf("home %0d: %s presented %s", home,
                       home_dat_out_valid[home] ? "data beat" : "response", when));
        return;
      end
    end
  endtask

  // A register abort reaches the port while a recall's answer and beat 0 wait there. The home
  // takes both in that cycle, the cache withdraws beat 1 in the next one, and a later pair on the
  // port leaves as usual.
  task automatic test_abort_cmd_beat_taken();
    cha_line_t lines[$];
    logic [APB_DATA_W-1:0] status;
    int unsigned home;
    home = 1 % RC_HOMES;
    start(1.0);
    add_set_lines(lines, home, 33, 2, 1400);
    warm(lines, 1);
    settle_homes(2000);

    note("dirty recall held at the port, then the register abort");
    homes[home].in_ready_per_mille = 0;
    wait_cycles(4);
    hold_recall_answer(home, lines[0], 1);
    scoreboard.abort_home(home);
    fork
      apb.write(RC_REG_HOME_CMD, 32'h1 << home);
      begin
        // Open the home's readies for the one cycle after the access phase
        do @(negedge clk); while (!(u_apb_if.psel && u_apb_if.penable));
        homes[home].in_ready_per_mille = 1000;
        @(negedge clk);
        homes[home].in_ready_per_mille = 0;
        if (!(u_dut.home_abort[home] && home_dat_out_valid[home] && home_dat_out_ready[home]
              && (home_dat_out[home].beat == 1'b0) && home_rsp_out_valid[home]
              && home_rsp_out_ready[home]))
          fail($sformatf("home %0d: answer and beat 0 not taken in the cycle of the abort", home));
        @(negedge clk);
        if (home_dat_out_valid[home])
          fail($sformatf("home %0d: beat 1 still presented in the cycle after the abort", home));
      end
    join
    expect_port_quiet(home, 20, "after the abort withdrew beat 1");
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * home), 0, '1, "lines after the abort");
    apb.expect_read(RC_REG_HOME_STATUS, 0, 32'h1 << home, "ABORT_BUSY after the abort");
    apb.read(RC_REG_IRQ_STATUS, status);
    if (!(status & (32'h10 << home)))
      fail($sformatf("IRQ_STATUS 0x%08h: no abort done bit for home %0d", status, home));

    note("home enabled again, a dirty recall answered as usual");
    homes[home].in_ready_per_mille = 1000;
    homes[home].enable();
    wait_cycles(REGION_CREDITS + 8);
    recall_dirty_line(home, lines[1], "after the abort");
    foreach (lines[i]) send(ACC_LOAD, lines[i], i % 2);
    drain(3000, "lines after the abort");
  endtask

  // A new epoch lands while the cache presents a recall answer, and the home takes it in that
  // cycle: first a clean line's answer, then beat 1 of a dirty line's data
  task automatic test_abort_epoch_taken();
    cha_line_t clean;
    cha_line_t dirty;
    logic [EPOCH_W-1:0] old_epoch;
    logic [TXN_ID_W-1:0] tracker;
    int unsigned home;
    longint unsigned answers_before;
    home = 1 % RC_HOMES;
    start(1.0);
    clean = make_line(home, 34, 1500);
    dirty = make_line(home, 35, 1510);
    send(ACC_LOAD, clean, 0);
    drain(3000, "clean fill");
    settle_homes(2000);

    note("clean recall answered in the cycle the epoch changes");
    homes[home].in_ready_per_mille = 0;
    wait_cycles(4);
    hold_recall_answer(home, clean, 0);
    answers_before = port_answers[home];
    old_epoch = home_epoch[home];
    new_epoch_taking(home);
    if (!(u_dut.home_abort[home] && home_rsp_out_valid[home]
          && (home_rsp_out[home].opcode == RSP_SNP_ACK) && (home_rsp_out[home].epoch == old_epoch)))
      fail($sformatf("home %0d: answer with epoch %0d not presented as the epoch changes", home,
                     old_epoch));
    @(negedge clk);
    if (home_rsp_out_valid[home])
      fail($sformatf("home %0d: response presented in the cycle after the epoch changed", home));
    if (port_answers[home] - answers_before != 1)
      fail($sformatf("home %0d: %0d answers taken as the epoch changed, expected 1", home,
                     port_answers[home] - answers_before));
    scoreboard.abort_home(home);
    homes[home].in_ready_per_mille = 1000;
    wait_cycles(REGION_CREDITS + 8);

    note("dirty recall whose beat 1 is taken in the cycle the epoch changes");
    send(ACC_STORE, dirty, 0);
    drain(3000, "dirty fill");
    settle_homes(2000);
    homes[home].in_ready_per_mille = 0;
    wait_cycles(4);
    hold_recall_answer(home, dirty, 1);
    tracker = home_dat_out[home].trk_id;
    old_epoch = home_epoch[home];

    // Let the home take the answer and beat 0 in the cycle before the new epoch
    homes[home].vif.rsp_out_ready = 1'b1;
    homes[home].vif.dat_out_ready = 1'b1;
    @(negedge clk);
    new_epoch_taking(home);
    if (!(u_dut.home_abort[home] && home_dat_out_valid[home] && (home_dat_out[home].beat == 1'b1)
          && (home_dat_out[home].trk_id == tracker) && (home_dat_out[home].epoch == old_epoch)))
      fail($sformatf("home %0d: beat 1 with epoch %0d not presented as the epoch changes", home,
                     old_epoch));
    @(negedge clk);
    if (home_rsp_out_valid[home] || home_dat_out_valid[home])
      fail($sformatf("home %0d: message presented in the cycle after the epoch changed", home));

    // The model took beat 1 and wrote the line to memory, where the cache reads it again
    scoreboard.abort_home(home);
    homes[home].in_ready_per_mille = 1000;
    wait_cycles(REGION_CREDITS + 8);
    apb.expect_read(RC_REG_LINES_VALID + APB_ADDR_W'(4 * home), 0, '1, "lines after the aborts");
    send(ACC_LOAD, clean, 1);
    send(ACC_LOAD, dirty, 0);
    drain(3000, "lines after the aborts");
  endtask

  // Leave a response waiting at the accelerator port and present a request to the disabled port
  task automatic busy_port_for_core_reset(cha_line_t waiting, cha_line_t presented);
    int unsigned waited;
    agent.ready_per_mille = 0;
    send(ACC_LOAD, waiting, 0, '1, 1);
    waited = 0;
    while (!u_acc_if.rsp_valid && (waited < 3000)) begin
      @(posedge clk);
      waited++;
    end
    if (!u_acc_if.rsp_valid) fail("no response waits at the accelerator port");
    apb.write(RC_REG_FAB_CTRL, 0);
    wait_fab_cycles(6);
    if (u_acc_if.req_ready) fail("accelerator port open after FAB_CTRL.ENABLE was cleared");
    send(ACC_LOAD, presented, 1, '1, 2);
    wait_fab_cycles(8);
    if (!(u_acc_if.req_valid && !u_acc_if.req_ready && u_acc_if.rsp_valid))
      fail("no request presented to the disabled port beside the waiting response");
  endtask

  // Check the port after a core reset: FAB_CTRL and REQS at 0, closed for closed_edges fabric
  // edges with the homes enabled and a request waiting, then exactly one response
  task automatic check_port_after_core_reset(cha_line_t line, int unsigned closed_edges);
    logic [APB_DATA_W-1:0] status;
    longint unsigned accepted_before;
    longint unsigned responded_before;
    scoreboard.fabric_reset();
    foreach (ref_model.lines[reloaded]) ref_model.reload_from_memory(reloaded);
    agent.ready_per_mille = 800;
    @(posedge clk);
    apb.expect_read(RC_REG_FAB_CTRL, 0, 32'h1, "FAB_CTRL after the core reset");
    read_status(status);
    if (status & STATUS_REQS)
      fail($sformatf("FAB_STATUS 0x%08h: requests counted after the core reset", status));

    enable_homes();
    accepted_before = scoreboard.accepted;
    responded_before = scoreboard.responded;
    send(ACC_LOAD, line, 1, '1, 3);
    repeat (closed_edges) begin
      @(posedge fab_clk);
      if (u_acc_if.req_ready) begin
        fail("accelerator port open after the core reset without FAB_CTRL.ENABLE");
        break;
      end
    end
    if (scoreboard.accepted != accepted_before) fail("a request was taken before FAB_CTRL.ENABLE");
    enable_port();
    drain(3000, "request after the core reset");
    if (scoreboard.responded - responded_before != 1)
      fail($sformatf("%0d responses after the core reset, expected 1",
                     scoreboard.responded - responded_before));
  endtask

  // Core resets alone of 1 to 8 home edges at fabric clocks of 0.25, 0.5 and 1 of the home clock,
  // each while a response waits at the accelerator port and a request is presented to the
  // disabled port. The homes and the accelerator are reset with the core.
  task automatic test_core_reset_widths();
    real ratios[3] = '{0.25, 0.5, 1.0};
    cha_rc_rng rng = new(seed, 3);
    longint unsigned fab_edges;
    int unsigned round;

    start(ratios[0]);
    round = 0;
    foreach (ratios[r]) begin
      fab_ratio = ratios[r];
      note($sformatf("fabric clock at %0.2f of the home clock", ratios[r]));
      for (int unsigned width = 1; width <= 8; width++) begin
        // Leave a response waiting and present a request to the disabled port
        busy_port_for_core_reset(make_line(round % RC_HOMES, 5, 900 + round),
                                 make_line((round + 1) % RC_HOMES, 5, 950 + round));

        // Reset the core for width home edges from a seeded point of the fabric clock
        wait_cycles(rng.range(0, 3));
        @(negedge clk);
        rst_n = 1'b0;
        agent.fabric_reset();
        fab_edges = fab_cycle;
        repeat (width) @(posedge clk);
        rst_n <= 1'b1;
        #0.1;
        note($sformatf("core reset of %0d home edges, %0d fabric edges", width,
                       fab_cycle - fab_edges));
        if (home_epoch != '0) fail("a home kept its epoch through the core reset");

        // Check the port from the first cycle after the reset
        check_port_after_core_reset(make_line(round % RC_HOMES, 5, 900 + round), 20);
        round++;
      end
    end
  endtask

  // Core reset alone, with fab_rst_n high, while a response waits at the accelerator port and a
  // request is presented to the disabled port. The accelerator is reset with the core and drops
  // both, nothing crosses during the reset, and the port stays closed until FAB_CTRL.ENABLE. A
  // pulse lasts one home cycle and can fall between two fabric edges.
  task automatic test_core_reset_alone(bit pulse);
    longint unsigned fab_edges;
    start(pulse ? 0.25 : 0.5);
    busy_port_for_core_reset(make_line(1 % RC_HOMES, 6, 700), make_line(2 % RC_HOMES, 6, 710));

    note(pulse ? "core reset alone, one home cycle long" : "core reset alone");
    @(negedge clk);
    rst_n = 1'b0;
    agent.fabric_reset();
    fab_edges = fab_cycle;
    if (pulse) begin
      @(posedge clk);
      rst_n <= 1'b1;
      #0.1;
      note($sformatf("%0d fabric edges in the core reset", fab_cycle - fab_edges));
    end
    repeat (4) begin
      @(posedge fab_clk);
      if (u_acc_if.req_ready || u_acc_if.rsp_valid)
        fail("accelerator port open in the core reset or right after it");
    end
    if (!pulse) begin
      wait_cycles(RESET_CYCLES);
      @(posedge clk);
      rst_n <= 1'b1;
    end
    check_port_after_core_reset(make_line(1 % RC_HOMES, 6, 700), 100);
  endtask

  task automatic run_test(string name);
    bit found;
    case (name)
      "rc_error_answer_order": test_error_answer_order();
      "rc_error_answer_no_abort": test_error_answer_no_abort();
      "rc_miss_joins": test_miss_joins();
      "rc_recall_abort_counts": test_recall_abort_counts();
      "rc_victim_abort_counts": test_victim_abort_counts();
      "rc_random_r025": test_random(0.25, 1500, 0);
      "rc_random_r050": test_random(0.5, 2500, 0);
      "rc_random_r090": test_random(0.9, 3000, 0);
      "rc_random_r100": test_random(1.0, 3000, 0);
      "rc_random_r120": test_random(1.2, 3000, 0);
      "rc_random_stopped": test_random(0.9, 2500, 1);
      "rc_random_start": test_random(1.0, 1500, 0);
      "rc_reset_traffic": test_reset_traffic();
      "rc_fab_reset_traffic": test_fab_reset_traffic();
      "rc_reset_first_cycle": test_reset_first_cycle();
      "rc_regs": test_regs();
      "rc_counter_joins": test_counter_joins();
      "rc_errlog": test_errlog();
      "rc_timeout": test_timeout();
      "rc_abort_cmd": test_abort(0);
      "rc_abort_epoch": test_abort(1);
      "rc_port_disable": test_port_disable();
      "rc_reload": test_reload();
      "rc_a1_ack_at_limit": test_a1_ack_at_limit();
      "rc_a3_recall_held_victim": test_a3_recall_held_victim();
      "rc_a4_recall_before_replay": test_a4_recall_before_replay();
      "rc_a6_poisoned_grant": test_a6_poisoned_grant();
      "rc_a7_tag_reuse": test_a7_tag_reuse();
      "rc_a8_poison_words": test_a8_poison_words();
      "rc_a9_misses_with_hits": test_a9_misses_with_hits();
      "rc_a10_recall_during_fills": test_a10_recall_during_fills();
      "rc_hit_rate": test_hit_rate(0);
      "rc_partial_hit_rate": test_hit_rate(1);
      "rc_stream_one_beat": test_stream(1);
      "rc_stream_two_beats": test_stream(2);
      "rc_recall_latency": test_recall_latency();
      "rc_recall_bound_other_homes": test_recall_bound_other_homes();
      "rc_recall_bound_held_response": test_recall_bound_held_response();
      "rc_recall_rate": test_recall_rate();
      "rc_pipe_latency": test_pipe_latency();
      "rc_errlog_lost_count": test_errlog_lost_count();
      "rc_abort_cmd_acks_held": test_abort_acks_held(0);
      "rc_abort_epoch_acks_held": test_abort_acks_held(1);
      "rc_abort_during_errors": test_abort_during_errors();
      "rc_beat_order_abort": test_beat_order_abort();
      "rc_beat_pair_abort": test_beat_pair_abort();
      "rc_abort_waiting_grant_beat": test_abort_waiting_grant_beat();
      "rc_reset_errlog": test_reset_errlog();
      "rc_cov_unexpected": test_cov_unexpected();
      "rc_cov_unexpected_wb_rsp": test_cov_unexpected_wb_rsp();
      "rc_cov_victim_errors": test_cov_victim_errors();
      "rc_cov_recall_ready_fill": test_cov_recall_ready_fill();
      "rc_cov_ack_after_fill": test_cov_ack_after_fill();
      "rc_cov_abort_acks_waiting": test_cov_abort_acks_waiting();
      "rc_cov_abort_miss_record": test_cov_abort_miss_record();
      "rc_cov_join_replay": test_cov_join_replay();
      "rc_cov_wb_reserve_later": test_cov_wb_reserve_later();
      "rc_recall_withdrawn_by_abort": test_recall_withdrawn_by_abort();
      "rc_recall_after_refused_writeback": test_recall_after_refused_writeback();
      "rc_abort_cmd_beat_taken": test_abort_cmd_beat_taken();
      "rc_abort_epoch_taken": test_abort_epoch_taken();
      "rc_core_reset_widths": test_core_reset_widths();
      "rc_core_reset_alone": test_core_reset_alone(0);
      "rc_core_reset_pulse": test_core_reset_alone(1);
      default: begin
        run_model_test(name, found);
        if (!found) $fatal(1, "unknown test %s", name);
      end
    endcase
  endtask
