// Rate and latency measurements

  // Ingress rate: a host burst, then a burst from all five sources
  task automatic test_ingress_rate();
    // Bursts fit the request limit, since the target holds while it leaves room
    localparam int unsigned BURST = REQUEST_LIMIT;
    localparam int unsigned REGION_SHARE = 6;
    localparam int unsigned HOST_SHARE = REQUEST_LIMIT - NUM_REGIONS * REGION_SHARE;
    longint unsigned first;
    longint unsigned last;
    longint unsigned start_count;
    longint unsigned presented;
    int unsigned total;
    real rate;
    start();
    quiet_knobs();

    note("host burst of read misses to different lines");
    start_count = host_accepts;
    @(negedge clk);
    for (int i = 0; i < BURST; i++) host_do(OP_READ_SHARED, fresh_line());
    watch_host_burst(start_count, BURST, first, last);
    rate = real'(BURST) / real'(last - first + 1);
    note($sformatf("%0d host requests taken from cycle %0d to %0d", BURST, first, last));
    measure("ingress_host_burst", rate, "requests/cycle", "1 request per cycle");
    if (rate < INGRESS_TARGET)
      fail($sformatf("host burst taken at %0.3f requests per cycle", rate));
    wait_idle("the host burst");

    // Every region sends 6 requests while the host presents a longer burst; the host's
    // last request is then the last one taken, so its handshake closes the count
    note($sformatf(
         "burst from all five sources: %0d per region, %0d from the host", REGION_SHARE, HOST_SHARE
         ));
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    tick(20);
    start_count = host_accepts;
    @(negedge clk);
    for (int r = 0; r < NUM_REGIONS; r++)
      for (int i = 0; i < REGION_SHARE; i++) region_do(r, OP_READ_OWN, fresh_line());
    for (int i = 0; i < HOST_SHARE; i++) host_do(OP_READ_SHARED, fresh_line());
    @(posedge clk);
    presented = cycle + 1;
    watch_host_burst(start_count, HOST_SHARE, first, last);
    total = NUM_REGIONS * REGION_SHARE + HOST_SHARE;
    rate  = real'(total) / real'(last - presented + 1);
    note($sformatf(
         "%0d requests presented from cycle %0d, last host request taken at cycle %0d",
         total,
         presented,
         last
         ));
    measure("ingress_five_sources", rate, "requests/cycle", "1 request per cycle");
    if (rate < INGRESS_TARGET)
      fail($sformatf("five-source burst taken at %0.3f requests per cycle", rate));
    wait_idle("the five-source burst");
    flush_and_compare();
  endtask

  // R-channel occupancy from the first R beat to the last
  task automatic run_r_stream(bit with_writes, int unsigned reads, output real busy);
    cha_line_t granted[$];
    cha_line_t wb_lines[$];
    int unsigned issued;
    int unsigned wb_issued;
    int unsigned completed_reads;
    longint unsigned first_beat;
    longint unsigned last_beat;
    longint unsigned beats_before;
    longint unsigned beats;
    int unsigned r_next;
    cha_line_t line;
    issued = 0;
    wb_issued = 0;
    completed_reads = 0;
    r_first_beat = 0;
    r_last_beat = 0;
    beats_before = r_beats;
    r_next = 0;
    while ((issued < reads || !all_idle()) && error_count == 0 && cycle < 350000) begin
      // Reads from every port to lines nobody holds
      if (issued < reads && host.req_q.size() < 4) begin
        line = fresh_line();
        host_do(with_writes ? OP_READ_UNIQUE : OP_READ_SHARED, line);
        granted.push_back(line);
        issued++;
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (issued < reads && region[r].req_q.size() < 2 && region[r].outstanding < 8) begin
          region_do(r, OP_READ_OWN, fresh_line());
          issued++;
        end
      end

      // Write back every second line the host got Unique
      if (with_writes) begin
        while (granted.size() != 0 && host.state_of(
            granted[0]
        ) == HOST_E) begin
          line = granted.pop_front();
          completed_reads++;
          if (completed_reads % 2 == 0) begin
            void'(host.store(line));
            wb_lines.push_back(line);
          end
        end
        if (wb_lines.size() != 0 && host.req_q.size() < 6) begin
          host_do(OP_WRITEBACK, wb_lines.pop_front());
          wb_issued++;
        end
      end
      tick();
    end
    first_beat = r_first_beat;
    last_beat = r_last_beat;
    beats = r_beats - beats_before;
    busy = real'(beats) / real'(last_beat - first_beat + 1);
    note($sformatf(
         "%0d reads and %0d writebacks, %0d R beats from cycle %0d to %0d",
         issued,
         wb_issued,
         beats,
         first_beat,
         last_beat
         ));
  endtask

  task automatic test_r_busy(bit with_writes);
    real busy;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    run_r_stream(with_writes, 2000, busy);
    measure(with_writes ? "r_busy_mixed" : "r_busy_read", 100.0 * busy, "% of cycles",
            "at least 90%");
    if (busy < R_BUSY_TARGET)
      fail($sformatf("R channel busy %0.1f%% of cycles, below 90%%", 100.0 * busy));
    flush_and_compare();
  endtask

  // R-channel occupancy with the filter full in the sets used, so every miss makes a victim
  function automatic cha_line_t full_set_line(int unsigned k);
    localparam int unsigned FULL_SETS = 32;
    return line_at('h40000 + 100 + (k % FULL_SETS) + (k / FULL_SETS) * SF_SETS);
  endfunction

  task automatic test_r_busy_full_filter();
    localparam int unsigned PREFILL = 32 * SF_WAYS;
    localparam int unsigned READS = 2000;
    int unsigned next;
    int unsigned issued;
    longint unsigned beats_before;
    real busy;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);

    note("regions fill 32 filter sets with 16 owned lines each");
    for (next = 0; next < PREFILL && error_count == 0; next++) begin
      region_do(next % NUM_REGIONS, OP_READ_OWN, full_set_line(next));
      while (region[next%NUM_REGIONS].req_q.size() > 4) tick();
    end
    wait_idle("the filter fill", 100000);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].delay_min[KIND_SNOOP] = 20;
      region[r].delay_max[KIND_SNOOP] = 20;
    end

    note("2,000 read misses from every port into the full sets, recall answers after 20 cycles");
    issued = 0;
    r_first_beat = 0;
    r_last_beat = 0;
    beats_before = r_beats;
    while ((issued < READS || !all_idle()) && error_count == 0 && cycle < 350000) begin
      if (issued < READS && host.req_q.size() < 4) begin
        host_do(OP_READ_SHARED, full_set_line(next++));
        issued++;
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (issued < READS && region[r].req_q.size() < 2 && region[r].outstanding < 8) begin
          region_do(r, OP_READ_OWN, full_set_line(next++));
          issued++;
        end
      end
      tick();
    end
    busy = real'(r_beats - beats_before) / real'(r_last_beat - r_first_beat + 1);
    note($sformatf(
         "%0d reads, %0d R beats from cycle %0d to %0d, %0d host snoops",
         issued,
         r_beats - beats_before,
         r_first_beat,
         r_last_beat,
         host.snoops_seen.size()
         ));
    measure("r_busy_full_filter", 100.0 * busy, "% of cycles", "at least 90%");
    if (busy < R_BUSY_TARGET)
      fail($sformatf(
           "R channel busy %0.1f%% of cycles with the filter full, below 90%%", 100.0 * busy));
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].delay_min[KIND_SNOOP] = 0;
      region[r].delay_max[KIND_SNOOP] = 0;
    end
    flush_and_compare();
  endtask

  // Unconflicted misses on an idle home: request taken to ARVALID
  task automatic test_miss_to_ar();
    cha_line_t lines[$];
    cha_line_t burst[$];
    longint unsigned distance;
    longint unsigned worst;
    longint unsigned total;
    start();
    quiet_knobs();
    for (int i = 0; i < 32 && error_count == 0; i++) begin
      lines.push_back(fresh_line());
      host_do(OP_READ_SHARED, lines[$]);
      wait_idle("a single miss");
      tick(20);
    end
    worst = 0;
    total = 0;
    foreach (lines[i]) begin
      if (!ar_first_valid.exists(lines[i]) || !host_accept_cycle.exists(lines[i])) begin
        fail($sformatf("miss to line 0x%0h was not seen on AR", lines[i]));
        continue;
      end
      distance = ar_first_valid[lines[i]] - host_accept_cycle[lines[i]];
      total += distance;
      if (distance > worst) worst = distance;
    end
    measure("miss_to_ar_worst", real'(worst), "cycles", "within 8 cycles");
    measure("miss_to_ar_mean", real'(total) / real'(lines.size()), "cycles", "within 8 cycles");
    if (worst > MISS_TO_AR_TARGET)
      fail($sformatf("an unconflicted miss reached AR after %0d cycles", worst));

    // For information: the same figure under a back-to-back burst
    for (int i = 0; i < 32; i++) begin
      burst.push_back(fresh_line());
      host_do(OP_READ_SHARED, burst[$]);
    end
    wait_idle("the burst");
    worst = 0;
    foreach (burst[i]) begin
      if (!ar_first_valid.exists(burst[i])) continue;
      distance = ar_first_valid[burst[i]] - host_accept_cycle[burst[i]];
      if (distance > worst) worst = distance;
    end
    measure("miss_to_ar_burst_worst", real'(worst), "cycles", "information only");
    flush_and_compare();
  endtask

  // Reads on AR/R against a slow memory: host and region misses to distinct lines keep every
  // tracker that can read memory waiting on R, so the count must reach MEM_READS and stay there
  task automatic test_reads_48_in_flight();
    localparam int unsigned LATENCY = 600;
    localparam int unsigned HOST_READS = 96;
    localparam int unsigned REGION_READS = 24;
    int unsigned host_issued;
    int unsigned region_issued[NUM_REGIONS];
    int unsigned full_cycles;
    longint unsigned started;
    bit done;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    u_memory.read_latency = LATENCY;
    u_memory.ar_ready_pct = 100;
    u_memory.max_reads_in_flight = 0;
    u_memory.ar_at_mem_reads = 0;

    note($sformatf("%0d host and %0d region misses a region against a %0d-cycle memory",
                   HOST_READS, REGION_READS, LATENCY));
    host_issued = 0;
    foreach (region_issued[r]) region_issued[r] = 0;
    full_cycles = 0;
    started = cycle;
    done = 0;
    while (!done && error_count == 0) begin
      // Keep every source presenting misses
      if (host_issued < HOST_READS && host.req_q.size() < 4) begin
        host_do(host_issued % 2 ? OP_READ_UNIQUE : OP_READ_SHARED, fresh_line());
        host_issued++;
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_issued[r] < REGION_READS && region[r].req_q.size() < 2) begin
          region_do(r, OP_READ_OWN, fresh_line());
          region_issued[r]++;
        end
      end
      tick();

      // Reads outstanding on AR/R, counted as the cover point counts them
      if (u_memory.reads_in_flight == MEM_READS) full_cycles++;
      if (u_memory.max_reads_in_flight > MEM_READS)
        fail($sformatf("%0d reads in flight on AR/R, more than %0d", u_memory.max_reads_in_flight,
                       MEM_READS));
      done = host_issued == HOST_READS && all_idle();
      foreach (region_issued[r]) done &= region_issued[r] == REGION_READS;
      if (cycle % 1000 == 0)
        note($sformatf("%0d reads in flight, most so far %0d", u_memory.reads_in_flight,
                       u_memory.max_reads_in_flight));
      if (cycle - started > 40000) fail("hang: the misses did not complete in 40,000 cycles");
    end

    u_memory.read_latency = 60;
    flush_and_compare();
    measure("reads_in_flight_peak", real'(u_memory.max_reads_in_flight), "reads",
            $sformatf("exactly %0d", MEM_READS));
    measure("reads_in_flight_full_cycles", real'(full_cycles), "cycles", "reported");
    measure("ar_with_mem_reads_in_flight", real'(u_memory.ar_at_mem_reads), "AR handshakes",
            "at least 1, the cg_memory_read bin of MEM_READS");
    if (u_memory.max_reads_in_flight < MEM_READS)
      fail($sformatf("at most %0d reads in flight, never %0d", u_memory.max_reads_in_flight,
                     MEM_READS));
    if (u_memory.ar_at_mem_reads == 0)
      fail($sformatf("no AR handshake left exactly %0d reads in flight", MEM_READS));
  endtask
