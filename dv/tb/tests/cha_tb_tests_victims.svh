// Filter victim and overflow tests

  // The victim bound: a slot hold time of at most 512 cycles, times the FIFO wait in
  // slot hold times plus one for a request whose own line is a victim
  localparam int unsigned SLOT_HOLD_LIMIT = 512;
  localparam int unsigned FIFO_HOLD_TIMES = (NUM_GENERAL + NUM_VICTIMS - 1) / NUM_VICTIMS;
  localparam int unsigned VICTIM_WAIT_LIMIT = (FIFO_HOLD_TIMES + 1) * SLOT_HOLD_LIMIT;

  // Backpressure on every channel, inside the requester and memory behaviour under
  // which the specification states the victim bound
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

  function automatic void print_victim_figures(longint unsigned cycles);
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
    int unsigned held;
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

    note("filling the filter");
    full_at = 0;
    for (int waited = 0; waited < FILL_LIMIT && error_count == 0; waited += CHUNK / 5) begin
      tick(CHUNK / 5);
      held = lines_held_now();
      if (held + u_monitor.census_excess_max >= FILTER_LINES || u_monitor.victim_snoops >
          FILTER_LINES / 8) begin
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
    print_victim_figures(cycle - full_at);
    measure("allocation_rate", allocation_rate, "grants with data per cycle", "none, reported");
    measure("victim_rate", victim_rate, "victim snoops and recalls per cycle", "none, reported");
    if (u_monitor.data_grants < 2 * FILTER_LINES)
      fail($sformatf(
           "only %0d grants with data, fewer than twice the %0d filter lines",
           u_monitor.data_grants,
           FILTER_LINES
           ));
    if (u_monitor.victim_snoops == 0) fail("no victim snoop or recall seen: the filter never overflowed");
    if (u_monitor.wait_worst > VICTIM_WAIT_LIMIT)
      fail($sformatf(
           "a request waited %0d cycles beyond its line's predecessor, more than the %0d-cycle victim bound",
           u_monitor.wait_worst,
           VICTIM_WAIT_LIMIT
           ));
  endtask
