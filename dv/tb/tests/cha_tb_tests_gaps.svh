// Credit, failure and victim corner tests

  // Close AR and present host read misses until the host port stays closed, so that requests
  // hold REQUEST_LIMIT trackers, the arbiter takes no request and region requests stay in
  // their FIFOs
  task automatic fill_request_limit(string what);
    localparam int unsigned CLOSED_CYCLES = 50;
    longint unsigned accepted_before;
    int unsigned closed;
    int unsigned waited;
    u_memory.ar_ready_pct = 0;
    accepted_before = host_accepts;
    for (int i = 0; i < REQUEST_LIMIT + 4; i++) host_do(OP_READ_SHARED, fresh_line());
    closed = 0;
    waited = 0;
    while (closed < CLOSED_CYCLES && waited < 2000 && error_count == 0) begin
      tick();
      waited++;
      closed = (host_req_valid && !host_req_ready) ? closed + 1 : 0;
    end
    if (closed < CLOSED_CYCLES)
      fail($sformatf("%s: the host port did not close with reads held on AR", what));
    note($sformatf("%s: %0d host reads taken, the host port closed for %0d cycles", what,
                   host_accepts - accepted_before, closed));
  endtask

  // Switch the checks that assume region 0 keeps to its own credits, for a test that breaks
  // the rule on purpose
  function automatic void region_rule_checks(bit on);
    if (on) begin
      $asserton(0, u_dut.u_cha_top_checker.g_region[0].a_env_credit);
      $asserton(0, u_dut.u_cha_top_checker.g_region[0].a_credit_limit);
      $asserton(0, u_dut.u_ingress.u_cha_ingress_checker.g_region[0].a_credit_bound);
    end else begin
      $assertoff(0, u_dut.u_cha_top_checker.g_region[0].a_env_credit);
      $assertoff(0, u_dut.u_cha_top_checker.g_region[0].a_credit_limit);
      $assertoff(0, u_dut.u_ingress.u_cha_ingress_checker.g_region[0].a_credit_bound);
    end
    note($sformatf("checks of region 0's own credit count %s", on ? "on" : "off"));
  endfunction

  // Drops while pulses of an enable are still owed. Software quiesces region 0 right after
  // enabling it, so most of the enable's pulses are never sent, and the region spends the
  // count that the home loaded at the enable without waiting for them. Only REGION_CREDITS
  // of its requests may enter the FIFO, and the count stays at 0 once it is isolated. The
  // region breaks its credit rule here, so the checks of its own count are off until the
  // next enable zeroes it.
  task automatic test_credit_drop_refill_owed();
    localparam int unsigned SENT = REGION_CREDITS + OVERRUN;
    logic [EPOCH_W-1:0] old_epoch;
    longint unsigned epoch_at;
    longint unsigned quiesced_at;
    longint unsigned drops_before;
    longint unsigned pulses_before;
    longint unsigned drop_cycles[$];
    longint unsigned drops_seen;
    int unsigned pulses_sent;
    int unsigned first_event;
    logic [APB_DATA_W-1:0] state;
    bit seen;
    start();
    quiet_knobs();
    first_event = ref_model.error_events.size();

    note($sformatf("region 0 is enabled and quiesced at once, and sends %0d read-owns from the first cycle of its epoch",
                   SENT));
    for (int i = 0; i < SENT; i++) region_do(0, OP_READ_OWN, fresh_line());
    region_rule_checks(0);
    drops_before  = ref_model.drop_credit[0];
    pulses_before = region[0].credit_pulses;
    old_epoch = region_epoch[0];
    epoch_at = 0;
    quiesced_at = 0;
    fork
      begin
        enable_region_during_clear(0);
        u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
        quiesced_at = cycle;
      end
      begin
        while (region_epoch[0] == old_epoch && error_count == 0) @(negedge clk);
        epoch_at = cycle;
        region[0].credit_fault = SENT;
        drops_seen = drops_before;
        for (int i = 0; i < SENT + 20 && error_count == 0; i++) begin
          @(negedge clk);
          if (ref_model.drop_credit[0] != drops_seen) begin
            drop_cycles.push_back(cycle);
            drops_seen = ref_model.drop_credit[0];
          end
        end
      end
    join
    region[0].credit_fault = 0;
    pulses_sent = int'(region[0].credit_pulses - pulses_before);
    note($sformatf(
         "%0d of %0d enable pulses sent before the quiesce in cycle %0d of the epoch; drops in cycles %0d to %0d",
         pulses_sent,
         REGION_CREDITS,
         quiesced_at - epoch_at,
         drop_cycles.size() ? drop_cycles[0] - epoch_at : 0,
         drop_cycles.size() ? drop_cycles[$] - epoch_at : 0
         ));
    measure("drops_with_pulses_owed", real'(ref_model.drop_credit[0] - drops_before), "requests",
            $sformatf("exactly %0d", OVERRUN));
    measure("enable_pulses_owed_at_drops", real'(REGION_CREDITS - pulses_sent), "pulses",
            "above 0, cover point");
    if (ref_model.drop_credit[0] - drops_before != OVERRUN)
      fail($sformatf(
           "the credit model dropped %0d of %0d requests sent at the enable, expected %0d (testbench)",
           ref_model.drop_credit[0] - drops_before, SENT, OVERRUN));
    if (pulses_sent >= REGION_CREDITS)
      fail("case not reached: every enable pulse was sent before the quiesce");
    u_apb.read(u_apb.region_reg(0, RG_STATE), state);
    if (state[1:0] != REGION_QUIESCING && state[1:0] != REGION_ISOLATED)
      fail($sformatf("r0.STATE 0x%0h after the quiesce command", state));

    note("the quiesce completes; the owed pulses are never sent and the count stays 0");
    wait_irq(32'h1, 20000, "the quiesce of region 0", seen);
    u_monitor.set_region_active(0, 0);
    wait_idle("region 0's requests");
    tick(30);
    if (region[0].credit_pulses - pulses_before != pulses_sent)
      fail($sformatf("%0d pulses reached region 0 after its quiesce command",
                     region[0].credit_pulses - pulses_before - pulses_sent));
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 isolated while it holds %0d lines", region[0].held_lines()));
    expect_credit_registers(0, 0, "isolated after the drops");
    check_log("drops with enable pulses owed", first_event, 0, 1);

    note("region 0 is enabled again and runs within its credits");
    enable_region(0);
    region_rule_checks(1);
    tick(20);
    expect_credit_registers(0, REGION_CREDITS, "after the enable");
    for (int i = 0; i < 2 * REGION_CREDITS; i++) region_do(0, OP_READ_OWN, fresh_line());
    wait_idle("region 0 within its credits");
    tick(30);
    expect_credit_registers(0, REGION_CREDITS, "after traffic");
    flush_and_compare();
  endtask

  // The home's count of a failed region is 0 in every cycle it is failed, also with requests
  // in its FIFO, and it is loaded full again at the enable after the scrub
  task automatic test_credit_count_failed();
    localparam logic [APB_DATA_W-1:0] IRQ_FAILED = 32'h1 << 4;
    localparam logic [APB_DATA_W-1:0] IRQ_SCRUBBED = 32'h1 << 8;
    localparam int unsigned QUEUED = 3;
    cha_line_t owned;
    cha_line_t queued[$];
    longint unsigned failed_at;
    longint unsigned pulses_before;
    logic [APB_DATA_W-1:0] count;
    int unsigned reads;
    start();
    quiet_knobs();
    enable_region(0);
    u_apb.write(12'h010, 32'd400);
    owned = fresh_line();

    note("region 0 owns a line and stops answering; the host reads it");
    region_do(0, OP_READ_OWN, owned);
    wait_region_state(0, owned, OWN_CLEAN);
    void'(region[0].store(owned));
    region[0].hang = 1;
    ref_model.set_hung(0, 1);
    host_do(OP_READ_UNIQUE, owned);
    while (!region_snp_valid[0] && error_count == 0) tick();

    note($sformatf("the trackers fill, and region 0 puts %0d requests into its FIFO", QUEUED));
    fill_request_limit("before the failure");
    for (int i = 0; i < QUEUED; i++) begin
      queued.push_back(fresh_line());
      region_do(0, OP_READ_OWN, queued[i]);
    end
    tick(20);
    u_apb.read_expect(u_apb.region_reg(0, RG_CREDIT_COUNT), '1, 32'(REGION_CREDITS - QUEUED),
                      "r0.CREDIT_COUNT with requests in the FIFO");
    u_apb.write(12'h024, IRQ_FAILED);
    watch_failure(0, 2000, failed_at);
    region[0].fail_region();

    note("region 0 failed with requests in its FIFO: its count reads 0");
    u_apb.read_expect(u_apb.region_reg(0, RG_CREDIT_COUNT), '1, 32'(0),
                      "r0.CREDIT_COUNT at the failure");
    pulses_before = region[0].credit_pulses;
    u_memory.ar_ready_pct = 100;
    reads = 1;
    for (int i = 0; i < 40 && error_count == 0; i++) begin
      tick(25);
      u_apb.read(u_apb.region_reg(0, RG_CREDIT_COUNT), count);
      reads++;
      if (count != 0) fail($sformatf("r0.CREDIT_COUNT reads %0d while region 0 is failed", count));
    end
    wait_idle("the held reads after the failure");
    u_apb.write(12'h024, IRQ_SCRUBBED);
    tick(3);
    while (irq !== 1'b1 && error_count == 0 && cycle - failed_at < 40000) tick();
    if (irq !== 1'b1) fail("the scrub of region 0 never finished");
    u_apb.read_expect(u_apb.region_reg(0, RG_CREDIT_COUNT), '1, 32'(0),
                      "r0.CREDIT_COUNT after the scrub");
    reads++;
    if (region[0].credit_pulses != pulses_before)
      fail($sformatf("%0d credit pulses reached region 0 while it was failed",
                     region[0].credit_pulses - pulses_before));
    note($sformatf("r0.CREDIT_COUNT read %0d times while failed, no pulse sent", reads));
    u_apb.write(12'h020, IRQ_FAILED | IRQ_SCRUBBED);
    u_apb.write(12'h024, 32'h0);

    note("region 0 is enabled again after its scrub and gets exactly its credits");
    region[0].hang = 0;
    region[0].reset();
    ref_model.set_hung(0, 0);
    enable_region(0);
    tick(20);
    expect_credit_registers(0, REGION_CREDITS, "after the enable");
    foreach (queued[i]) region_do(0, OP_READ_OWN, queued[i]);
    wait_idle("region 0 after the enable");
    tick(30);
    expect_credit_registers(0, REGION_CREDITS, "quiet after the enable");
    flush_and_compare();
  endtask

  // Host lines in every way of the given sets, held by the host so that every allocation into
  // them makes a victim that the host must answer
  task automatic host_fill_sets(longint unsigned base, int unsigned sets);
    for (int w = 0; w < SF_WAYS; w++)
    for (int set = 0; set < sets; set++) begin
      host_do(OP_READ_SHARED, line_at(base + w * SF_SETS + set));
      while (host.outstanding >= 32 && error_count == 0) tick();
    end
    wait_idle("the fill of the sets", 60000);
  endtask

  // A line of one of the filled sets that nobody holds yet
  function automatic cha_line_t allocating_line(longint unsigned base, int unsigned sets,
                                                int unsigned index);
    return line_at(base + (SF_WAYS + index / sets) * SF_SETS + index % sets);
  endfunction

  // Allocation FIFO depth, read inside the filter to show the case was reached
  function automatic int unsigned alloc_fifo_count();
    return int'(u_dut.u_snoop_filter.u_victims.queue_count_q);
  endfunction

  // A region fails while its requests queue in the allocation FIFO behind a live host request
  // that cannot get a slot. Its entries are cancelled in place, the host's new requests take
  // the freed trackers, and the FIFO fills, so later allocations are sent back and look up
  // again until the victims' snoops are answered.
  task automatic test_fail_behind_full_alloc_fifo();
    localparam longint unsigned BASE = 'h600000;
    localparam int unsigned SETS = (SF_SETS > 128) ? 128 : SF_SETS - 1;
    localparam int unsigned TIMEOUT = 3000;
    localparam int unsigned REGION_SENT = REQUEST_LIMIT;
    localparam int unsigned FLOOD = REQUEST_LIMIT + 16;
    localparam logic [APB_DATA_W-1:0] IRQ_FAILED = 32'h1 << 4;
    cha_line_t owned;
    int unsigned next_index;
    int unsigned most_at_once;
    int unsigned at_failure;
    int unsigned full_cycles;
    int unsigned send_backs_before;
    int unsigned send_backs;
    int unsigned waited;
    longint unsigned failed_at;
    longint unsigned released;
    start();
    quiet_knobs();
    enable_region(0);
    u_apb.write(12'h010, TIMEOUT);
    owned = line_at(BASE + SETS);

    note($sformatf("region 0 owns a line outside the sets; the host fills %0d sets with %0d lines each", SETS,
                   SF_WAYS));
    region_do(0, OP_READ_OWN, owned);
    wait_region_state(0, owned, OWN_CLEAN);
    host_fill_sets(BASE, SETS);

    note($sformatf("host snoop answers held: %0d allocations take every victim slot, one more waits",
                   NUM_VICTIMS));
    host.set_hold(KIND_SNOOP, 1);
    next_index = 0;
    for (int i = 0; i < NUM_VICTIMS + 1; i++) begin
      host_do(OP_READ_SHARED, allocating_line(BASE, SETS, next_index));
      next_index++;
    end
    waited = 0;
    while (alloc_fifo_count() == 0 && waited < 2000 && error_count == 0) begin
      tick();
      waited++;
    end
    if (alloc_fifo_count() == 0) fail("no host allocation waits for a victim slot");
    tick(50);

    note("region 0 stops answering; the host reads its line and the recall waits");
    region[0].hang = 1;
    ref_model.set_hung(0, 1);
    host_do(OP_READ_UNIQUE, owned);
    while (!region_snp_valid[0] && error_count == 0) tick();

    note($sformatf("region 0 sends %0d read-owns into the full sets", REGION_SENT));
    for (int i = 0; i < REGION_SENT; i++) begin
      region_do(0, OP_READ_OWN, allocating_line(BASE, SETS, next_index));
      next_index++;
    end
    most_at_once = 0;
    u_apb.write(12'h024, IRQ_FAILED);
    while (irq !== 1'b1 && error_count == 0 && waited < 2 * TIMEOUT) begin
      tick();
      waited++;
      if (alloc_fifo_count() > most_at_once) most_at_once = alloc_fifo_count();
    end
    at_failure = alloc_fifo_count();
    note($sformatf("%0d allocations queued when region 0 fails, at most %0d before", at_failure,
                   most_at_once));
    watch_failure(0, 10, failed_at);
    region[0].fail_region();

    note($sformatf("the host sends %0d more allocations into the freed trackers", FLOOD));
    send_backs_before = u_dut.u_tracker.u_cha_victim_wait_checker.send_backs;
    for (int i = 0; i < FLOOD; i++) begin
      host_do(OP_READ_SHARED, allocating_line(BASE, SETS, next_index));
      next_index++;
    end
    full_cycles = 0;
    for (int i = 0; i < 1000 && error_count == 0; i++) begin
      tick();
      if (alloc_fifo_count() > most_at_once) most_at_once = alloc_fifo_count();
      if (alloc_fifo_count() == ALLOC_FIFO_DEPTH) full_cycles++;
    end
    send_backs = u_dut.u_tracker.u_cha_victim_wait_checker.send_backs - send_backs_before;
    note($sformatf(
         "allocation FIFO: %0d entries at most, full in %0d of 1,000 cycles after the failure; %0d requests sent back",
         most_at_once,
         full_cycles,
         send_backs
         ));
    measure("alloc_fifo_most", real'(most_at_once), "entries", $sformatf(
            "%0d, cover point", ALLOC_FIFO_DEPTH));
    measure("alloc_fifo_send_backs", real'(send_backs), "decisions", "above 0, cover point");
    if (most_at_once < ALLOC_FIFO_DEPTH)
      fail($sformatf("case not reached: the allocation FIFO held at most %0d of %0d entries",
                     most_at_once, ALLOC_FIFO_DEPTH));
    if (send_backs == 0) fail("case not reached: no request found the allocation FIFO full");

    note("host snoop answers released: every request of the host is answered");
    released = cycle;
    host.set_hold(KIND_SNOOP, 0);
    wait_idle("the allocations after the release", 60000);
    note($sformatf("every allocation answered %0d cycles after the release", cycle - released));
    if (!host.last_grant_poison.exists(owned) || host.last_grant_poison[owned] != '1)
      fail($sformatf("host read of line 0x%0h lost by region 0 was not fully poisoned", owned));
    region[0].hang = 0;
    region[0].reset();
    ref_model.set_hung(0, 0);
    u_apb.write(12'h020, IRQ_FAILED);
    u_apb.write(12'h024, 32'h0);
    flush_and_compare();
  endtask

  // Figures of the victim wait checker inside the tracker
  function automatic void victim_figures(string what, output int unsigned queue_most);
    queue_most = u_dut.u_tracker.u_cha_victim_wait_checker.queue_most;
    note($sformatf(
         "%s: %0d victims, %0d queued for a tracker entry, at most %0d at once; worst start wait %0d, run %0d, slot hold %0d, request wait %0d cycles",
         what,
         u_dut.u_tracker.u_cha_victim_wait_checker.victims_made,
         u_dut.u_tracker.u_cha_victim_wait_checker.victims_queued,
         queue_most,
         u_dut.u_tracker.u_cha_victim_wait_checker.worst_start,
         u_dut.u_tracker.u_cha_victim_wait_checker.worst_run,
         u_dut.u_tracker.u_cha_victim_wait_checker.worst_hold,
         u_dut.u_tracker.u_cha_victim_wait_checker.worst_wait
         ));
  endfunction

  // Trackers held by requests and by victims, read inside the tracker for the log
  function automatic string tracker_use();
    int unsigned requests;
    int unsigned victims;
    requests = 0;
    victims  = 0;
    for (int e = 0; e < NUM_TRACKERS; e++) begin
      if (u_dut.u_tracker.entry_q[e].valid && u_dut.u_tracker.entry_q[e].victim) victims++;
      else if (u_dut.u_tracker.entry_q[e].valid) requests++;
    end
    return $sformatf("%0d trackers hold requests and %0d victims, %0d victims wait for one, %0d allocations for a slot",
                     requests, victims, u_dut.u_tracker.victim_queue_count, alloc_fifo_count());
  endfunction

  // Hold or release the snoop and recall answers of every requester
  function automatic void hold_snoop_answers(bit on);
    host.set_hold(KIND_SNOOP, on);
    for (int r = 0; r < NUM_REGIONS; r++) region[r].set_hold(KIND_SNOOP, on);
  endfunction

  // The victim-start queue filled to the NUM_VICTIMS - VICTIM_RESERVE records that the reserve
  // allows. Every victim slot holds a snoop or recall of a clean line whose answer is held,
  // with the owners spread over all five ports, a second set of allocations waits for slots,
  // and host reads on a closed AR take the other trackers. When the answers are released
  // together, the victims end faster than one a cycle, and the trackers they free go to the
  // waiting host reads while the woken allocations make their victims one a cycle, so the
  // requests reach the request limit and the new victims, whose answers are held again, queue
  // for the reserve.
  task automatic test_victim_start_queue_full();
    localparam longint unsigned BASE = 'h700000;
    localparam int unsigned SETS = (SF_SETS >= 64) ? 32 : SF_SETS / 2;
    localparam int unsigned QUEUE_LIMIT = NUM_VICTIMS - VICTIM_RESERVE;
    localparam int unsigned OTHER_READS = REQUEST_LIMIT;
    line_list_t owned;
    cha_line_t line;
    int unsigned queue_most;
    int unsigned next_index;
    int unsigned waited;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);

    note($sformatf("the host and the four regions hold clean lines in every way of %0d sets", SETS));
    for (int w = 0; w < SF_WAYS; w++)
    for (int set = 0; set < SETS; set++) begin
      line = line_at(BASE + w * SF_SETS + set);
      if ((w + set) % (NUM_REGIONS + 1) == NUM_REGIONS) host_do(OP_READ_SHARED, line);
      else region_do((w + set) % (NUM_REGIONS + 1), OP_READ_OWN, line);
      while ((host.outstanding >= 16 || region[0].req_q.size() > 4 || region[1].req_q.size() > 4 ||
              region[2].req_q.size() > 4 || region[3].req_q.size() > 4) && error_count == 0)
        tick();
    end
    wait_idle("the fill", 60000);

    note($sformatf("snoop and recall answers held; %0d host reads into the full sets take every slot, %0d more wait",
                   NUM_VICTIMS, NUM_VICTIMS));
    hold_snoop_answers(1);
    next_index = 0;
    for (int i = 0; i < 2 * NUM_VICTIMS; i++) begin
      host_do(OP_READ_SHARED, line_at(BASE + (SF_WAYS + next_index / SETS) * SF_SETS +
                                      next_index % SETS));
      next_index++;
    end
    waited = 0;
    while (alloc_fifo_count() < NUM_VICTIMS && waited < 2000 && error_count == 0) begin
      tick();
      waited++;
    end
    tick(50);
    note(tracker_use());

    note($sformatf("AR closes and the host presents %0d reads of lines in other sets", OTHER_READS));
    u_memory.ar_ready_pct = 0;
    for (int i = 0; i < OTHER_READS; i++)
      host_do(OP_READ_SHARED, line_at(BASE + SF_SETS * (i / SETS) + SETS + i % SETS));
    tick(100);
    note(tracker_use());

    note("every held answer is released at once, and the answers to the new victims are held");
    hold_snoop_answers(0);
    hold_snoop_answers(1);
    queue_most = 0;
    for (int i = 0; i < 400 && error_count == 0; i++) begin
      tick();
      if (u_dut.u_tracker.victim_queue_count > queue_most)
        queue_most = u_dut.u_tracker.victim_queue_count;
      if (i % 50 == 0) note(tracker_use());
    end
    note("the answers and AR are released");
    hold_snoop_answers(0);
    u_memory.ar_ready_pct = 100;
    wait_idle("the allocations and the held reads", 60000);
    victim_figures("after the release", queue_most);
    measure("victim_start_queue_most", real'(queue_most), "victims", $sformatf(
            "%0d, the most the reserve allows, cover point", QUEUE_LIMIT));
    if (queue_most < QUEUE_LIMIT)
      fail($sformatf("case not reached: at most %0d victims waited for a tracker entry, the reserve allows %0d",
                     queue_most, QUEUE_LIMIT));
    if (queue_most > QUEUE_LIMIT)
      fail($sformatf("%0d victims waited for a tracker entry, more than the %0d the reserve allows",
                     queue_most, QUEUE_LIMIT));
    flush_and_compare();
  endtask

  // Readies that take one transfer in five cycles and answers presented 16 cycles after the
  // message was taken, the limits of the victim bound's conditions. An answer is presented in
  // the cycle after its delay has run out, so the delay is set one lower.
  function automatic void slowest_host();
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.delay_min[k] = 15;
      host.delay_max[k] = 15;
    end
    host.snp_ready_pct = 0;
    host.rsp_ready_pct = 0;
    host.dat_ready_pct = 0;
    host.ready_low_max = 4;
  endfunction

  function automatic void slowest_region(int unsigned r);
    for (int k = 0; k < NUM_KINDS; k++) begin
      region[r].delay_min[k] = 15;
      region[r].delay_max[k] = 15;
    end
    region[r].snp_ready_pct = 0;
    region[r].rsp_ready_pct = 0;
    region[r].dat_ready_pct = 0;
    region[r].ready_low_max = 4;
  endfunction

  // Fail the test, not only the checker, on a figure past its bound
  function automatic void victim_bound_verdict();
    localparam int unsigned RUN_LIMIT = 1000;
    localparam int unsigned START_LIMIT = RUN_LIMIT + 1;
    longint unsigned start_worst;
    longint unsigned run_worst;
    longint unsigned hold_worst;
    longint unsigned wait_worst;
    start_worst = u_dut.u_tracker.u_cha_victim_wait_checker.worst_start;
    run_worst = u_dut.u_tracker.u_cha_victim_wait_checker.worst_run;
    hold_worst = u_dut.u_tracker.u_cha_victim_wait_checker.worst_hold;
    wait_worst = u_dut.u_tracker.u_cha_victim_wait_checker.worst_wait;
    if (start_worst > START_LIMIT)
      fail($sformatf("a victim waited %0d cycles for a tracker entry, bound %0d", start_worst,
                     START_LIMIT));
    if (run_worst > RUN_LIMIT)
      fail($sformatf("a victim ran for %0d cycles, bound %0d", run_worst, RUN_LIMIT));
    if (hold_worst > SLOT_HOLD_LIMIT)
      fail($sformatf("a victim slot was held for %0d cycles, bound %0d", hold_worst,
                     SLOT_HOLD_LIMIT));
    if (wait_worst > VICTIM_WAIT_LIMIT)
      fail($sformatf("a request waited %0d cycles for victims, bound %0d", wait_worst,
                     VICTIM_WAIT_LIMIT));
  endfunction

  // The victim bound's worst case, built as far as the ports allow under the bound's
  // conditions. Region 0 owns every way of the sets dirty, and the host reads every one of
  // those lines, so that the host's transactions are decided on the lines that later become
  // victims. They recall region 0 and read memory, up to the request limit at once against a
  // 60-cycle memory, and each answer waits behind the others on a host port that takes one
  // transfer in five cycles. Region 1 then allocates into the same sets, and its victims first
  // wait for those transactions, then recall region 0 on a snoop port that takes one transfer
  // in five cycles, and write the dirty data. The victim is chosen inside the filter, so the
  // test cannot make each victim the line with the latest transaction.
  task automatic test_victim_bound_worst();
    localparam longint unsigned BASE = 'h780000;
    localparam int unsigned SETS = (SF_SETS >= 64) ? 24 : SF_SETS;
    localparam int unsigned ALLOCATIONS = 2 * REQUEST_LIMIT;
    line_list_t owned;
    int unsigned queue_most;
    int unsigned host_sent;
    int unsigned region_sent;
    longint unsigned started;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);

    note($sformatf("region 0 owns every way of %0d sets and dirties each line", SETS));
    for (int w = 0; w < SF_WAYS; w++)
    for (int set = 0; set < SETS; set++) owned.push_back(line_at(BASE + w * SF_SETS + set));
    foreach (owned[i]) begin
      region_do(0, OP_READ_OWN, owned[i]);
      while (region[0].req_q.size() > 4 && error_count == 0) tick();
    end
    wait_idle("region 0's fill", 60000);
    foreach (owned[i]) void'(region[0].store(owned[i]));

    note("the host and regions 0 and 1 at the limits of the bound's conditions, memory at 60 cycles");
    slowest_host();
    slowest_region(0);
    slowest_region(1);
    u_memory.read_latency = 60;
    u_memory.stall_max = 0;
    victim_bound_check(1);

    note($sformatf("the host reads all %0d lines, region 1 allocates %0d lines into the same sets",
                   owned.size(), ALLOCATIONS));
    started = cycle;
    host_sent = 0;
    region_sent = 0;
    while ((host_sent < owned.size() || region_sent < ALLOCATIONS) && error_count == 0) begin
      if (host_sent < owned.size() && host.req_q.size() < 2) begin
        host_do(OP_READ_SHARED, owned[host_sent]);
        host_sent++;
      end
      if (host_sent >= REQUEST_LIMIT && region_sent < ALLOCATIONS && region[1].req_q.size() < 2) begin
        region_do(1, OP_READ_OWN, line_at(BASE + (SF_WAYS + region_sent / SETS) * SF_SETS +
                                         region_sent % SETS));
        region_sent++;
      end
      tick();
      if ((cycle - started) % 2000 == 0)
        note($sformatf("%0d host reads and %0d allocations sent; %s", host_sent, region_sent,
                       tracker_use()));
    end
    wait_idle("the reads and allocations", 200000);
    victim_bound_check(0);
    victim_figures($sformatf("done after %0d cycles", cycle - started), queue_most);

    measure("victim_start_wait_worst", real'(u_dut.u_tracker.u_cha_victim_wait_checker.worst_start),
            "cycles", "at most 1,001");
    measure("victim_run_worst", real'(u_dut.u_tracker.u_cha_victim_wait_checker.worst_run),
            "cycles", "at most 1,000");
    measure("victim_slot_hold_worst", real'(u_dut.u_tracker.u_cha_victim_wait_checker.worst_hold),
            "cycles", "at most 2,001");
    measure("victim_request_wait_worst",
            real'(u_dut.u_tracker.u_cha_victim_wait_checker.worst_wait), "cycles",
            "at most 6,003");
    measure("victim_start_queue_most_worst_case", real'(queue_most), "victims", "reported");
    victim_bound_verdict();
    if (u_dut.u_tracker.u_cha_victim_wait_checker.victims_made < ALLOCATIONS)
      fail($sformatf("case not reached: only %0d victims for %0d allocations into full sets",
                     u_dut.u_tracker.u_cha_victim_wait_checker.victims_made, ALLOCATIONS));
    quiet_knobs();
    host.ready_low_max = 0;
    region[0].ready_low_max = 0;
    region[1].ready_low_max = 0;
    flush_and_compare();
  endtask
