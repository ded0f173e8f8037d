// Filter victim and overflow tests

  // The victim bound: a slot hold time of at most a start wait of one run time plus a
  // cycle and a run time of 1,000 cycles, times the FIFO wait in slot hold times plus one for
  // a request whose own line is a victim
  localparam int unsigned SLOT_HOLD_LIMIT = 2 * 1000 + 1;
  localparam int unsigned FIFO_HOLD_TIMES = (REQUEST_LIMIT + NUM_VICTIMS - 1) / NUM_VICTIMS;
  localparam int unsigned VICTIM_WAIT_LIMIT = (FIFO_HOLD_TIMES + 1) * SLOT_HOLD_LIMIT;

  // Backpressure on every channel within the requester behaviour under which the
  // specification states the victim bound. That bound also assumes a memory that takes
  // every AR, AW and W at once, so the memory stalls of up to 4 cycles here are harsher.
  function automatic void bounded_noisy_knobs();
    noisy_knobs();
    host.ready_low_max = 4;
    for (int k = 0; k < NUM_KINDS; k++) host.delay_max[k] = 10;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].ready_low_max = 4;
      for (int k = 0; k < NUM_KINDS; k++) region[r].delay_max[k] = 10;
    end
    u_memory.stall_max = 4;
    u_memory.read_jitter = 0;
  endfunction

  // Check the victim bound inside the home while the test keeps its conditions
  function automatic void victim_bound_check(bit on);
    u_dut.u_tracker.u_cha_victim_wait_checker.bound_on = on;
    note($sformatf("victim bound checked inside the home: %0d", on));
  endfunction

  function automatic int unsigned lines_held_now();
    int unsigned held;
    held = host.held_lines();
    for (int r = 0; r < NUM_REGIONS; r++) held += region[r].held_lines();
    return held;
  endfunction

  // Give back every held line in rounds, since an agent has only 256 transaction IDs
  task automatic give_back_all(string label);
    int unsigned held;
    host.random_on = 0;
    for (int r = 0; r < NUM_REGIONS; r++) region[r].random_on = 0;
    wait_idle({label, ", the last random requests"}, 60000);
    for (int round = 0; round < 400 && error_count == 0; round++) begin
      held = lines_held_now();
      if (held == 0) break;
      if (round % 10 == 0) note($sformatf("%s: %0d lines still held", label, held));
      void'(host.flush());
      for (int r = 0; r < NUM_REGIONS; r++) void'(region[r].flush());
      wait_idle(label, 60000);
    end
  endtask

  function automatic void print_victim_figures();
    note($sformatf(
         "%0d answers timed, %0d over 512 cycles, %0d over 1,024, %0d over 1,536; longest request latency %0d cycles",
         u_monitor.answers_timed,
         u_monitor.waits_over[0],
         u_monitor.waits_over[1],
         u_monitor.waits_over[2],
         u_monitor.latency_worst
         ));
    note($sformatf("worst wait: %s", u_monitor.wait_worst_what));
    measure("victim_wait_upper_bound", real'(u_monitor.wait_worst), "cycles",
            $sformatf("at most %0d", VICTIM_WAIT_LIMIT));
    measure("victim_answer_worst", real'(u_monitor.victim_answer_worst), "cycles",
            "part of the slot hold time, no target of its own");
  endfunction

  // Use case 4: a working set three times the filter from the host and all regions
  task automatic test_rand_overflow();
    localparam int unsigned FILTER_LINES = SF_SETS * SF_WAYS;
    localparam int unsigned LINES_PER_SET = 3 * SF_WAYS;
    localparam longint unsigned POOL_BASE = 'h200000;
    localparam int unsigned CHUNK = 5000;
    localparam int unsigned FILL_LIMIT = 60000;
    localparam int unsigned MEASURE_CYCLES = 40000;
    line_list_t pool;
    longint unsigned full_at;
    longint unsigned grants_at_full;
    longint unsigned victims_at_full;
    real allocation_rate;
    real victim_rate;
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    bounded_noisy_knobs();

    // Working set: the same number of lines in every set
    for (int k = 0; k < LINES_PER_SET; k++)
    for (int set = 0; set < SF_SETS; set++) pool.push_back(line_at(POOL_BASE + k * SF_SETS + set));
    note($sformatf(
         "working set of %0d lines, %0d in each of %0d sets, filter of %0d lines and %0d victim slots",
         pool.size(),
         LINES_PER_SET,
         SF_SETS,
         FILTER_LINES,
         NUM_VICTIMS
         ));
    host.pool = pool;
    host.issue_pct = 100;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = pool;
      region[r].issue_pct = 100;
      region[r].random_on = 1;
    end
    u_monitor.census_on = 1;
    u_monitor.wait_reset();
    victim_bound_check(1);

    // The filter counts as full once an eighth of its lines have been victims
    note("filling the filter");
    full_at = 0;
    for (int waited = 0; waited < FILL_LIMIT && error_count == 0; waited += CHUNK / 5) begin
      tick(CHUNK / 5);
      if (u_monitor.victim_snoops > FILTER_LINES / 8) begin
        full_at = cycle;
        break;
      end
    end
    if (full_at == 0) fail($sformatf("the filter did not fill within %0d cycles", FILL_LIMIT));
    grants_at_full  = u_monitor.data_grants;
    victims_at_full = u_monitor.victim_snoops;
    note($sformatf(
         "filter full at cycle %0d: %0d lines held, %0d grants and %0d victim snoops so far",
         full_at,
         lines_held_now(),
         grants_at_full,
         victims_at_full
         ));

    for (int chunk = 0; chunk < MEASURE_CYCLES / CHUNK && error_count == 0; chunk++) begin
      tick(CHUNK);
      note($sformatf(
           "%0d lines held (most in one set %0d, most beyond the ways %0d), %0d grants checked, %0d victim snoops, worst wait %0d",
           lines_held_now(),
           u_monitor.census_held_max,
           u_monitor.census_excess_max,
           ref_model.grants_checked,
           u_monitor.victim_snoops,
           u_monitor.wait_worst
           ));
    end
    allocation_rate = real'(u_monitor.data_grants - grants_at_full) / real'(cycle - full_at);
    victim_rate = real'(u_monitor.victim_snoops - victims_at_full) / real'(cycle - full_at);

    note("stopping traffic and giving every line back");
    give_back_all("the overflow drain");
    u_monitor.census_on = 0;
    quiet_knobs();
    host.ready_low_max = 0;
    for (int r = 0; r < NUM_REGIONS; r++) region[r].ready_low_max = 0;
    u_memory.stall_max = 0;
    flush_and_compare();

    note($sformatf(
         "filter capacity checked in %0d cycles; most lines held in one set %0d, most beyond the ways of their sets %0d",
         u_monitor.census_checks,
         u_monitor.census_held_max,
         u_monitor.census_excess_max
         ));
    print_victim_figures();
    measure("allocation_rate", allocation_rate, "grants with data per cycle", "none, reported");
    measure("victim_rate", victim_rate, "victim snoops and recalls per cycle", "none, reported");
    if (u_monitor.data_grants < 2 * FILTER_LINES)
      fail($sformatf(
           "only %0d grants with data, fewer than twice the %0d filter lines",
           u_monitor.data_grants,
           FILTER_LINES
           ));
    if (u_monitor.victim_snoops == 0)
      fail("no victim snoop or recall seen: the filter never overflowed");
    if (u_monitor.wait_worst > VICTIM_WAIT_LIMIT)
      fail($sformatf(
           "a request waited %0d cycles beyond its line's predecessor, more than the %0d-cycle victim bound",
           u_monitor.wait_worst,
           VICTIM_WAIT_LIMIT
           ));
  endtask

  // Byte enables of a write-partial as a list of whole words and single bytes
  function automatic line_mask_t mask_of(logic [LINE_WORDS-1:0] words, int bytes[$]);
    line_mask_t mask;
    mask = '0;
    for (int w = 0; w < LINE_WORDS; w++) if (words[w]) mask[8*w+:8] = '1;
    foreach (bytes[i]) mask[bytes[i]] = 1'b1;
    return mask;
  endfunction

  // Writes that meet in the writeback buffer behind an AW held low
  task automatic test_wb_merge();
    cha_line_t blocker;
    cha_line_t hosted;
    cha_line_t owned;
    cha_line_t deep;
    cha_line_t snooped;
    // Three writes ahead of the poisoned one, or as many as a small buffer holds
    localparam int unsigned AHEAD = (WB_LINES > 3) ? 3 : WB_LINES - 1;
    cha_line_t blockers[AHEAD];
    int unsigned writes;
    int unsigned aw_count;
    int unsigned merged;
    int no_bytes[$];
    line_mask_t masks[4];
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    blocker = fresh_line();
    hosted  = fresh_line();
    owned   = fresh_line();
    deep    = fresh_line();
    snooped = fresh_line();
    foreach (blockers[i]) blockers[i] = fresh_line();
    merged  = 0;

    note("host takes a line with words 2 and 3 poisoned by memory and stores to bytes 0 to 3");
    u_memory.inject_poison[hosted] = 8'b0000_1100;
    host_do(OP_READ_UNIQUE, hosted);
    host_do(OP_READ_UNIQUE, blocker);
    wait_host_state(hosted, HOST_E);
    wait_host_state(blocker, HOST_E);
    if (host.last_grant_poison[hosted] != 8'b0000_1100)
      fail($sformatf(
           "RPOISON on words 2 and 3 reached the host as %b", host.last_grant_poison[hosted]));
    void'(host.store_mask(hosted, mask_of('0, '{0, 1, 2, 3})));
    void'(host.store(blocker));

    note("AW held low: the blocker's write waits on AW, the next writes stay unissued");
    u_memory.aw_ready_pct = 0;
    host_do(OP_WRITEBACK, blocker);
    wait_idle("the blocker's writeback");
    host_do(OP_WRITEBACK, hosted);
    wait_idle("the poisoned writeback");
    for (int r = 0; r < NUM_REGIONS; r++) region[r].wp_fixed = 1;
    masks[0] = mask_of(8'b0000_0100, '{40});
    masks[1] = mask_of(8'b0100_0000, '{24});
    masks[2] = mask_of(8'b0000_0001, no_bytes);
    masks[3] = mask_of('0, '{33, 63});
    for (int i = 0; i < 4; i++) begin
      region[i%NUM_REGIONS].wp_mask = masks[i];
      region_do(i % NUM_REGIONS, OP_WRITE_PARTIAL, hosted);
      wait_idle($sformatf("write-partial %0d with AW held", i));
    end
    writes = 5;
    tick(20);
    if (mem_writes.exists(hosted) || mem_writes.exists(blocker))
      fail("memory was written while AWREADY was held low");
    u_memory.aw_ready_pct = 100;
    wait_memory_quiet("the buffered writes");

    // Word 2 written whole by region 0 loses its poison, word 3 keeps it under one byte
    expect_memory_poison(hosted, 8'b0000_1000, "poisoned writeback under four write-partials");
    aw_count = mem_writes.exists(hosted) ? mem_writes[hosted] : 0;
    note($sformatf("%0d writes of the line left memory as %0d AW transfers", writes, aw_count));
    if (aw_count < writes) merged++;
    host_do(OP_READ_SHARED, hosted);
    wait_idle("read back");

    note("region 0 owns a line with word 5 poisoned, writes back only its dirty bytes");
    u_memory.inject_poison[owned] = 8'b0010_0000;
    region_do(0, OP_READ_OWN, owned);
    wait_region_state(0, owned, OWN_CLEAN);
    void'(region[0].store(owned));
    region[0].partial_wb_pct = 100;
    host_do(OP_READ_UNIQUE, blocker);
    wait_host_state(blocker, HOST_E);
    void'(host.store(blocker));
    u_memory.aw_ready_pct = 0;
    host_do(OP_WRITEBACK, blocker);
    wait_idle("the blocker's writeback");
    region_do(0, OP_WRITEBACK, owned);
    wait_idle("the partial writeback");
    region[1].wp_mask = mask_of(8'b0010_0000, no_bytes);
    region[2%NUM_REGIONS].wp_mask = mask_of('0, '{0, 47});
    region_do(1, OP_WRITE_PARTIAL, owned);
    region_do(2 % NUM_REGIONS, OP_WRITE_PARTIAL, owned);
    wait_idle("two write-partials at once with AW held");
    region[0].wp_mask = mask_of(8'b1000_0000, '{41});
    region_do(0, OP_WRITE_PARTIAL, owned);
    wait_idle("the former owner's write-partial");
    writes = 4;
    tick(20);
    u_memory.aw_ready_pct = 100;
    wait_memory_quiet("the second group of buffered writes");
    aw_count = mem_writes.exists(owned) ? mem_writes[owned] : 0;
    note($sformatf("%0d writes of the line left memory as %0d AW transfers", writes, aw_count));
    if (aw_count < writes) merged++;
    host_do(OP_READ_SHARED, owned);
    wait_idle("read back");

    note($sformatf("a poisoned writeback %0d entries behind the head of the buffer", AHEAD));
    u_memory.inject_poison[deep] = 8'b0000_0010;
    host_do(OP_READ_UNIQUE, deep);
    foreach (blockers[i]) host_do(OP_READ_UNIQUE, blockers[i]);
    wait_idle("host reads");
    void'(host.store_mask(deep, mask_of('0, '{0, 1, 2, 3})));
    foreach (blockers[i]) void'(host.store(blockers[i]));
    u_memory.aw_ready_pct = 0;
    foreach (blockers[i]) host_do(OP_WRITEBACK, blockers[i]);
    wait_idle("writebacks onto a held AW");
    host_do(OP_WRITEBACK, deep);
    wait_idle("the poisoned writeback");
    region[1].wp_mask = mask_of('0, '{9});
    region_do(1, OP_WRITE_PARTIAL, deep);
    wait_idle("a one-byte write-partial of the poisoned word");
    tick(20);
    u_memory.aw_ready_pct = 100;
    wait_memory_quiet("the third group of buffered writes");
    expect_memory_poison(deep, 8'b0000_0010, "one byte over a poisoned word");
    aw_count = mem_writes.exists(deep) ? mem_writes[deep] : 0;
    note($sformatf("2 writes of the line left memory as %0d AW transfers", aw_count));
    if (aw_count < 2) merged++;

    note("write-partials onto a host-Modified line whose words 4 and 5 are poisoned");
    u_memory.inject_poison[snooped] = 8'b0011_0000;
    host_do(OP_READ_UNIQUE, snooped);
    host_do(OP_READ_UNIQUE, blocker);
    wait_idle("host reads");
    void'(host.store_mask(snooped, mask_of('0, '{0, 1, 2, 3})));
    void'(host.store(blocker));
    u_memory.aw_ready_pct = 0;
    host_do(OP_WRITEBACK, blocker);
    wait_idle("the blocker's writeback");
    region[0].wp_mask = mask_of(8'b0001_0000, no_bytes);
    region_do(0, OP_WRITE_PARTIAL, snooped);
    wait_idle("write-partial over the host's poisoned line");
    region[1].wp_mask = mask_of('0, '{44});
    region_do(1, OP_WRITE_PARTIAL, snooped);
    wait_idle("a one-byte write-partial of the poisoned word 5");
    tick(20);
    u_memory.aw_ready_pct = 100;
    wait_memory_quiet("the fourth group of buffered writes");
    expect_memory_poison(snooped, 8'b0010_0000, "word 4 written whole, word 5 under one byte");
    aw_count = mem_writes.exists(snooped) ? mem_writes[snooped] : 0;
    note($sformatf("2 writes of the line left memory as %0d AW transfers", aw_count));
    if (aw_count < 2) merged++;

    for (int r = 0; r < NUM_REGIONS; r++) region[r].wp_fixed = 0;
    region[0].partial_wb_pct = 50;
    flush_and_compare();
    measure("merged_groups", real'(merged), "of 4 groups of writes", "at least 1, cover point");
    if (merged == 0) fail("no write merged into a buffered write: the cover point was not reached");
  endtask

  // Recalls of one line that region r has been sent so far, over a list of lines
  function automatic int unsigned recalls_of(int unsigned r, line_list_t lines);
    int unsigned count;
    count = 0;
    foreach (lines[i])
    if (region[r].snoops_seen.exists(lines[i])) count += region[r].snoops_seen[lines[i]];
    return count;
  endfunction

  // A read-own of a line one lookup behind the allocation that makes the line a victim.
  // The victim is not chosen from the ports, so every way of the set is tried in turn as
  // the target, at three spacings. A round whose target was recalled by a tracker other
  // than the one that granted it to region 0 had its target as the victim.
  task automatic test_victim_back_to_back();
    localparam longint unsigned BASE = 'h300000;
    localparam int unsigned GAPS = 3;
    localparam int unsigned ROUNDS = GAPS * SF_WAYS;
    line_list_t ways;
    cha_line_t newcomer;
    cha_line_t target;
    int unsigned set;
    int unsigned recalls;
    int unsigned hits[GAPS];
    bit trace_rounds;
    bit victim_recall;
    trace_rounds = $test$plusargs("trace");
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    foreach (hits[g]) hits[g] = 0;
    for (int round = 0; round < ROUNDS && error_count == 0; round++) begin
      set = round % SF_SETS;
      ways.delete();
      for (int w = 0; w < SF_WAYS; w++)
      ways.push_back(line_at(BASE + (round * (SF_WAYS + 1) + w) * SF_SETS + set));
      newcomer = line_at(BASE + (round * (SF_WAYS + 1) + SF_WAYS) * SF_SETS + set);
      target = ways[round%SF_WAYS];

      // Region 1 owns the set dirty, filled in way order
      foreach (ways[w]) region_do(1, OP_READ_OWN, ways[w]);
      wait_idle($sformatf("round %0d fill", round));
      foreach (ways[w]) void'(region[1].store(ways[w]));

      // The host allocates, region 0 reads the target right behind it
      @(negedge clk);
      host_do(OP_READ_SHARED, newcomer);
      if (round / SF_WAYS > 0) tick(round / SF_WAYS);
      region_do(0, OP_READ_OWN, target);
      wait_idle($sformatf("round %0d", round));
      recalls = recalls_of(1, ways);
      victim_recall = region[1].last_snoop_trk.exists(target) &&
          region[0].last_grant_trk.exists(target) &&
          region[1].last_snoop_trk[target] != region[0].last_grant_trk[target];
      if (trace_rounds)
        note($sformatf("round %0d: %0d recalls, target recalled as a victim %0d", round, recalls,
                       victim_recall));
      if (victim_recall) hits[round/SF_WAYS]++;
      if (round % 8 == 7 || round == ROUNDS - 1)
        note($sformatf(
             "%0d rounds done; target was the victim in %0d, %0d and %0d rounds at spacings 0, 1 and 2",
             round + 1,
             hits[0],
             hits[1],
             hits[2]
             ));

      // Hand the lines back so the set is empty for the next round on it
      void'(host.flush());
      void'(region[0].flush());
      void'(region[1].flush());
      wait_idle($sformatf("round %0d flush", round));
    end
    flush_and_compare();
    measure("target_was_victim", real'(hits[0] + hits[1] + hits[2]), "rounds",
            "at least 1, cover point");
    if (hits[0] + hits[1] + hits[2] == 0)
      fail("no round read its target while it was the victim: the cover point was not reached");
  endtask

  // Snoops taken and not yet answered, the larger of this and a previous count
  function automatic int unsigned max_snoops_waiting(int unsigned most, bit with_regions);
    int unsigned waiting;
    waiting = 0;
    foreach (host.rsp_q[i]) if (host.rsp_q[i].kind == KIND_SNOOP) waiting++;
    if (with_regions)
      for (int r = 0; r < NUM_REGIONS; r++)
      foreach (region[r].rsp_q[i]) if (region[r].rsp_q[i].kind == KIND_SNOOP) waiting++;
    return (waiting > most) ? waiting : most;
  endfunction

  // Victim buffer full: allocations into full sets while the victims' snoops are slow,
  // then while they are held. Every allocation must finish, and within the victim bound
  // while the host answers within 16 cycles.
  task automatic test_victim_fifo_wait();
    localparam longint unsigned BASE = 'h400000;
    localparam int unsigned BURST = 2 * REQUEST_LIMIT + 8;
    localparam int unsigned SETS = (2 * BURST < SF_SETS) ? 2 * BURST : SF_SETS;
    localparam int unsigned HOLD_CYCLES = 1000;
    localparam int unsigned FIFO_COVER = (REQUEST_LIMIT < NUM_VICTIMS) ? REQUEST_LIMIT : NUM_VICTIMS;
    longint unsigned taken_before;
    longint unsigned taken;
    int unsigned closed_run;
    int unsigned waiting_for_slot;
    line_list_t fill;
    line_list_t burst[2];
    int unsigned answered;
    int unsigned most_snoops;
    longint unsigned released;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);

    note($sformatf("host fills %0d sets with %0d lines each", SETS, SF_WAYS));
    for (int w = 0; w < SF_WAYS; w++)
    for (int set = 0; set < SETS; set++) fill.push_back(line_at(BASE + w * SF_SETS + set));
    foreach (fill[i]) begin
      host_do(OP_READ_SHARED, fill[i]);
      while (host.outstanding >= 32) tick();
    end
    wait_idle("the fill", 60000);

    // New lines, one per set, half from the host and half from the regions
    for (int phase = 0; phase < 2; phase++)
    for (int i = 0; i < BURST; i++)
    burst[phase].push_back(line_at(
        BASE + (SF_WAYS + (phase * BURST + i) / SETS) * SF_SETS + (phase * BURST + i) % SETS));

    note($sformatf("%0d allocations at once, host snoop answers after 16 cycles", BURST));
    host.delay_min[KIND_SNOOP] = 16;
    host.delay_max[KIND_SNOOP] = 16;
    u_monitor.wait_reset();
    victim_bound_check(1);
    for (int i = 0; i < BURST; i++) begin
      if (i % 2 == 0) host_do(OP_READ_SHARED, burst[0][i]);
      else region_do((i / 2) % NUM_REGIONS, OP_READ_OWN, burst[0][i]);
    end
    most_snoops = 0;
    for (int waited = 0; waited < IDLE_LIMIT && !all_idle() && error_count == 0; waited++) begin
      tick();
      most_snoops = max_snoops_waiting(most_snoops, 0);
    end
    wait_idle("the first burst");
    note($sformatf("at most %0d victim snoops waiting for their answer at once", most_snoops));
    print_victim_figures();
    if (u_monitor.wait_worst > VICTIM_WAIT_LIMIT)
      fail($sformatf(
           "an allocation waited %0d cycles, more than the %0d-cycle victim bound",
           u_monitor.wait_worst,
           VICTIM_WAIT_LIMIT
           ));

    note($sformatf(
         "%0d allocations into other sets with every snoop and recall answer held for %0d cycles",
         BURST,
         HOLD_CYCLES
         ));
    victim_bound_check(0);
    host.delay_min[KIND_SNOOP] = 0;
    host.delay_max[KIND_SNOOP] = 0;
    host.set_hold(KIND_SNOOP, 1);
    for (int r = 0; r < NUM_REGIONS; r++) region[r].set_hold(KIND_SNOOP, 1);
    u_monitor.wait_reset();
    taken_before = host_accepts;
    for (int r = 0; r < NUM_REGIONS; r++) taken_before += region[r].credit_pulses;
    for (int i = 0; i < BURST; i++) begin
      if (i % 2 == 0) host_do(OP_READ_SHARED, burst[1][i]);
      else region_do((i / 2) % NUM_REGIONS, OP_READ_OWN, burst[1][i]);
    end
    most_snoops = 0;
    closed_run = 0;
    repeat (HOLD_CYCLES) begin
      tick();
      most_snoops = max_snoops_waiting(most_snoops, 1);
      closed_run  = (host_req_valid && !host_req_ready) ? closed_run + 1 : 0;
    end
    answered = 0;
    for (int i = 0; i < BURST; i++) begin
      if (i % 2 == 0 && host.state_of(burst[1][i]) != HOST_I) answered++;
      if (i % 2 == 1 && region[(i/2)%NUM_REGIONS].state_of(burst[1][i]) != OWN_I) answered++;
    end
    // The host port stays closed only while no tracker entry is left for a request. Every
    // request taken and unanswered is then in a tracker waiting for a slot, apart from at
    // most three in the ingress stages (two in the host register, one handed over)
    taken = host_accepts;
    for (int r = 0; r < NUM_REGIONS; r++) taken += region[r].credit_pulses;
    taken -= taken_before;
    note($sformatf(
         "while held: %0d snoops and recalls waiting for their answer, %0d of %0d allocations answered, %0d taken by the ingress and unanswered",
         most_snoops,
         answered,
         BURST,
         taken - answered
         ));
    note($sformatf(
         "host port closed with a request presented for the last %0d cycles of the hold",
         closed_run
         ));
    waiting_for_slot = (closed_run >= HOLD_CYCLES / 2 && taken >= answered + 3) ?
        int'(taken - answered - 3) : 0;
    measure("alloc_fifo_waiting", real'(waiting_for_slot), "allocations", $sformatf(
            "at least %0d, cover point", FIFO_COVER));
    if (waiting_for_slot < FIFO_COVER)
      fail($sformatf(
           "the host port was closed for only the last %0d cycles of the hold, so the allocation FIFO was not shown to hold %0d requests",
           closed_run,
           FIFO_COVER
           ));
    if (most_snoops > NUM_VICTIMS)
      fail($sformatf(
           "%0d victim snoops outstanding at once, more than %0d victim slots", most_snoops, NUM_VICTIMS));
    if (answered > NUM_VICTIMS)
      fail($sformatf(
           "%0d allocations answered with every victim slot held, more than %0d slots",
           answered,
           NUM_VICTIMS
           ));
    if (answered == 0) fail("no allocation answered while the victim snoops were held");

    released = cycle;
    host.set_hold(KIND_SNOOP, 0);
    for (int r = 0; r < NUM_REGIONS; r++) region[r].set_hold(KIND_SNOOP, 0);
    wait_idle("allocations after the release", 60000);
    note($sformatf(
         "every allocation answered %0d cycles after the release; worst wait from its request %0d cycles, outside the bound's conditions",
         cycle - released,
         u_monitor.wait_worst
         ));
    measure("alloc_fifo_drain", real'(cycle - released), "cycles after the snoop release",
            "every allocation answered");
    flush_and_compare();
  endtask

  // Walk-spawned transactions and new requests inserted on one line near the same cycle:
  // the host reads every line a quiescing region owns, in set order, starting at a
  // different delay after the quiesce in each round, while region 0 writes every
  // fourth line
  task automatic test_walk_spawn_race();
    localparam longint unsigned BASE = 'h500000;
    localparam int unsigned LINES = SF_SETS / 2;
    localparam int unsigned ROUNDS = 6;
    int unsigned delays[ROUNDS] = '{0, 3, 9, 27, 81, 243};
    line_list_t lines;
    longint unsigned drain_cycles;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    for (int i = 0; i < LINES; i++) lines.push_back(line_at(BASE + 2 * i));

    for (int round = 0; round < ROUNDS && error_count == 0; round++) begin
      foreach (lines[i]) begin
        region_do(1, OP_READ_OWN, lines[i]);
        while (region[1].req_q.size() > 4) tick();
      end
      wait_idle($sformatf("round %0d fill", round));
      foreach (lines[i]) void'(region[1].store(lines[i]));

      fork
        quiesce_and_time(1, drain_cycles);
        begin
          tick(delays[round]);
          foreach (lines[i]) begin
            host_do(i % 2 == 0 ? OP_READ_UNIQUE : OP_READ_SHARED, lines[i]);
            if (i % 4 == 1) region_do(0, OP_WRITE_PARTIAL, lines[i]);
            while (host.req_q.size() > 1) tick();
          end
        end
      join
      wait_idle($sformatf("round %0d requests", round));
      if (region[1].held_lines() != 0)
        fail($sformatf("region 1 holds %0d lines after its quiesce", region[1].held_lines()));
      note($sformatf(
           "round %0d: host reads %0d cycles after the quiesce, region 1 isolated after %0d cycles",
           round,
           delays[round],
           drain_cycles
           ));

      void'(host.flush());
      void'(region[0].flush());
      wait_idle($sformatf("round %0d flush", round));
      enable_region(1);
    end
    flush_and_compare();
  endtask
