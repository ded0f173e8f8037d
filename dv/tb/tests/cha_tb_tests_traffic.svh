// Random traffic tests

  // Host and one region, random traffic with backpressure everywhere
  task automatic test_mixed_random();
    start();
    enable_region(0);
    noisy_knobs();
    host.pool = make_pool(96, 'h400, 512);
    region[0].pool = host.pool;
    host.issue_pct = 40;
    region[0].issue_pct = 40;
    host.random_on = 1;
    region[0].random_on = 1;
    for (int chunk = 0; chunk < 20 && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d host and %0d region requests issued, %0d grants checked",
           host.issued,
           region[0].issued,
           ref_model.grants_checked
           ));
    end
    quiet_knobs();
    flush_and_compare();
    if (host.issued < 100 || region[0].issued < 100)
      fail($sformatf(
           "too little traffic: host %0d, region %0d requests", host.issued, region[0].issued));
  endtask

  // Wait for a number of host handshakes; returns the cycles of the first and the last
  task automatic watch_host_burst(longint unsigned start_count, int unsigned count,
                                  output longint unsigned first, output longint unsigned last);
    int unsigned waited;
    int unsigned log_start;
    log_start = host_accept_log.size() - (host_accepts - start_count);
    waited = 0;
    while (host_accepts - start_count < count && error_count == 0 && waited < IDLE_LIMIT) begin
      tick();
      waited++;
    end
    if (host_accepts - start_count < count) begin
      fail($sformatf("hang: only %0d of %0d host requests taken", host_accepts - start_count, count
           ));
      first = 0;
      last  = 0;
      return;
    end
    first = host_accept_log[log_start];
    last  = host_accept_log[log_start+count-1];
  endtask

  // Host and all four regions on eight hot lines
  task automatic test_hot_lines();
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    noisy_knobs();
    host.pool = make_pool(8, 'h600, 64);
    host.issue_pct = 50;
    host.max_outstanding = 8;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = host.pool;
      region[r].issue_pct = 40;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < 15 && error_count == 0; chunk++) begin
      tick(1000);
      note(
          $sformatf(
          "%0d grants checked, %0d shadow writes", ref_model.grants_checked, ref_model.shadow_writes
          ));
    end
    quiet_knobs();
    flush_and_compare();
  endtask

  // The host and all four regions at full rate on a shared pool, backpressure everywhere
  task automatic test_mixed_random_all_regions();
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    noisy_knobs();
    host.pool = make_pool(128, 'h4000, 1024);
    host.issue_pct = 100;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = host.pool;
      region[r].issue_pct = 100;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < 20 && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d requests and %0d grants checked, %0d shadow writes",
           ref_model.requests,
           ref_model.grants_checked,
           ref_model.shadow_writes
           ));
    end
    quiet_knobs();
    flush_and_compare();
    for (int r = 0; r < NUM_REGIONS; r++)
      if (region[r].issued < 100)
        fail($sformatf("region %0d issued only %0d requests", r, region[r].issued));
  endtask

  // Many more lines than ways in two filter sets, so most allocations make a victim
  task automatic test_filter_overflow();
    line_list_t pool;
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    noisy_knobs();
    for (int i = 0; i < 48; i++) begin
      pool.push_back(line_at('h3000 + SF_SETS * i + 5));
      pool.push_back(line_at('h3000 + SF_SETS * i + 6));
    end
    host.pool = pool;
    host.issue_pct = 50;
    host.max_outstanding = 24;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = pool;
      region[r].issue_pct = 40;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < 15 && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d grants checked, %0d host snoops", ref_model.grants_checked, host.snoops_seen.size()
           ));
    end
    quiet_knobs();
    flush_and_compare();
  endtask

  // The host and all four regions at full rate against a 60-cycle memory, with random
  // backpressure on every channel and now and then a stall of up to 60 cycles, so that
  // the home's queues toward one port fill while the others keep running
  task automatic test_mixed_random_stalls();
    localparam int unsigned STALL_PCT = 1;
    localparam int unsigned STALL_CYCLES = 60;
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    noisy_knobs();
    u_memory.read_jitter = 0;
    host.burst_pct = STALL_PCT;
    host.burst_len = STALL_CYCLES;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].burst_pct = STALL_PCT;
      region[r].burst_len = STALL_CYCLES;
    end
    u_memory.burst_pct = STALL_PCT;
    u_memory.burst_len = STALL_CYCLES;
    host.pool = make_pool(256, 'h5000, 2048);
    host.issue_pct = 100;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = host.pool;
      region[r].issue_pct = 100;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < 20 && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d requests and %0d grants checked, %0d shadow writes",
           ref_model.requests,
           ref_model.grants_checked,
           ref_model.shadow_writes
           ));
    end
    host.burst_pct = 0;
    for (int r = 0; r < NUM_REGIONS; r++) region[r].burst_pct = 0;
    u_memory.burst_pct = 0;
    quiet_knobs();
    flush_and_compare();
    if (host.issued < 100) fail($sformatf("the host issued only %0d requests", host.issued));
    for (int r = 0; r < NUM_REGIONS; r++)
      if (region[r].issued < 100)
        fail($sformatf("region %0d issued only %0d requests", r, region[r].issued));
  endtask

  // The host and every region at full rate on eight lines, with every answer 4 cycles after
  // its message and a 2-cycle memory, so most cycles of a wait are the home's own work
  task automatic test_hot_lines_fast();
    localparam int unsigned ANSWER_DELAY = 4;
    localparam int unsigned MEMORY_LATENCY = 2;
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    quiet_knobs();
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.delay_min[k] = ANSWER_DELAY;
      host.delay_max[k] = ANSWER_DELAY;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region[r].delay_min[k] = ANSWER_DELAY;
        region[r].delay_max[k] = ANSWER_DELAY;
      end
    end
    u_memory.read_latency = MEMORY_LATENCY;
    u_memory.write_latency = MEMORY_LATENCY;
    host.pool = make_pool(8, 'h600, 64);
    host.issue_pct = 100;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = host.pool;
      region[r].issue_pct = 100;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < 5 && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d requests and %0d grants checked, %0d shadow writes",
           ref_model.requests,
           ref_model.grants_checked,
           ref_model.shadow_writes
           ));
    end
    quiet_knobs();
    flush_and_compare();
    if (host.issued < 100) fail($sformatf("the host issued only %0d requests", host.issued));
    for (int r = 0; r < NUM_REGIONS; r++)
      if (region[r].issued < 100)
        fail($sformatf("region %0d issued only %0d requests", r, region[r].issued));
  endtask
