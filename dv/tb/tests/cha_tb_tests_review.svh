// Design review tests

  // Write-partial order: the requester's bytes land after delayed snoop or recall data
  task automatic test_write_partial_order();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    a = fresh_line();
    b = fresh_line();
    c = fresh_line();

    note("write-partial to a host-Modified line, host snoop answer 200 cycles late");
    host_do(OP_READ_UNIQUE, a);
    wait_host_state(a, HOST_E);
    void'(host.store(a));
    host.delay_min[KIND_SNOOP] = 200;
    host.delay_max[KIND_SNOOP] = 200;
    region_do(0, OP_WRITE_PARTIAL, a);
    wait_idle("write-partial after a late snoop");
    host.delay_min[KIND_SNOOP] = 0;
    host.delay_max[KIND_SNOOP] = 0;
    host_do(OP_READ_SHARED, a);
    wait_idle("read back");

    note("write-partial to a line region 1 owns dirty, recall answer 200 cycles late");
    region_do(1, OP_READ_OWN, b);
    wait_region_state(1, b, OWN_CLEAN);
    void'(region[1].store(b));
    region[1].delay_min[KIND_SNOOP] = 200;
    region[1].delay_max[KIND_SNOOP] = 200;
    region_do(0, OP_WRITE_PARTIAL, b);
    wait_idle("write-partial after a late recall");
    region[1].delay_min[KIND_SNOOP] = 0;
    region[1].delay_max[KIND_SNOOP] = 0;
    host_do(OP_READ_SHARED, b);
    wait_idle("read back");

    note("write-partial with the host snoop answer held until released");
    host_do(OP_READ_UNIQUE, c);
    wait_host_state(c, HOST_E);
    void'(host.store(c));
    host.set_hold(KIND_SNOOP, 1);
    region_do(0, OP_WRITE_PARTIAL, c);
    while (!host.snoops_seen.exists(c) && error_count == 0) tick();
    tick(300);
    if (!region[0].busy(c)) fail("write-partial finished while the host snoop answer was held");
    host.set_hold(KIND_SNOOP, 0);
    wait_idle("held snoop");
    region_do(1, OP_READ_OWN, c);
    wait_idle("read back");
    flush_and_compare();
  endtask

  // Tracker reuse: snoop data long before slow memory reads, and no ARID reused early
  task automatic test_tracker_reuse();
    cha_line_t lines[$];
    start();
    quiet_knobs();
    enable_region(0);
    u_memory.read_latency = 400;
    u_memory.read_jitter  = 200;
    for (int i = 0; i < 48; i++) begin
      lines.push_back(fresh_line());
      host_do(OP_READ_UNIQUE, lines[$]);
    end
    wait_idle("host reads");
    foreach (lines[i]) void'(host.store(lines[i]));
    note("region takes every host-Modified line: snoop data at once, memory 400 to 600 cycles");
    foreach (lines[i]) begin
      region_do(0, OP_READ_OWN, lines[i]);
      while (region[0].req_q.size() > 8) tick();
    end
    wait_idle("region reads", 60000);
    note("host reads them back: recalls and slow memory again");
    foreach (lines[i]) host_do(OP_READ_SHARED, lines[i]);
    wait_idle("host reads back", 60000);
    note("random traffic with slow memory");
    host.pool = make_pool(64, 'h800, 256);
    region[0].pool = host.pool;
    host.random_on = 1;
    region[0].random_on = 1;
    tick(15000);
    flush_and_compare();
    note($sformatf("most memory reads in flight: %0d", u_memory.max_reads_in_flight));
  endtask

  // Read after write: a read right after a write of the same line, with B held back
  task automatic test_raw_order();
    cha_line_t lines[$];
    cha_line_t region_lines[$];
    cha_line_t partial_lines[$];
    int unsigned done;
    start();
    quiet_knobs();
    enable_region(0);
    u_memory.write_latency = 300;
    for (int i = 0; i < 16; i++) begin
      lines.push_back(fresh_line());
      host_do(OP_READ_UNIQUE, lines[$]);
      region_lines.push_back(fresh_line());
      region_do(0, OP_READ_OWN, region_lines[$]);
      partial_lines.push_back(fresh_line());
    end
    wait_idle("first reads");
    foreach (lines[i]) void'(host.store(lines[i]));
    foreach (region_lines[i]) void'(region[0].store(region_lines[i]));
    region[0].partial_wb_pct = 100;
    note("writebacks and write-partials, each read again as soon as it completes");
    foreach (lines[i]) begin
      host_do(OP_WRITEBACK, lines[i]);
      region_do(0, OP_WRITEBACK, region_lines[i]);
      region_do(0, OP_WRITE_PARTIAL, partial_lines[i]);
    end
    done = 0;
    while (done < 3 * 16 && error_count == 0) begin
      tick();
      foreach (lines[i]) begin
        if (lines[i] != '0 && !host.busy(lines[i]) && host.state_of(lines[i]) == HOST_I) begin
          host_do(OP_READ_SHARED, lines[i]);
          lines[i] = '0;
          done++;
        end
        if (region_lines[i] != '0 && !region[0].busy(
                region_lines[i]
            ) && !host.busy(
                region_lines[i]
            )) begin
          host_do(OP_READ_SHARED, region_lines[i]);
          region_lines[i] = '0;
          done++;
        end
        if (partial_lines[i] != '0 && !region[0].busy(
                partial_lines[i]
            ) && !host.busy(
                partial_lines[i]
            )) begin
          host_do(OP_READ_SHARED, partial_lines[i]);
          partial_lines[i] = '0;
          done++;
        end
      end
    end
    wait_idle("reads after writes", 60000);
    flush_and_compare();
  endtask

  // Conflicted requests wait in line without slowing the ingress
  task automatic test_conflicted_no_lookup();
    localparam int unsigned BURST = REQUEST_LIMIT - NUM_REGIONS;
    cha_line_t hot;
    longint unsigned first;
    longint unsigned last;
    longint unsigned start_count;
    real rate;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    hot = fresh_line();
    host.allow_read_repeat = 1;

    note("region 0 holds the hot line with its acknowledge held; three regions queue on it");
    region[0].set_hold(KIND_ACK, 1);
    region_do(0, OP_READ_OWN, hot);
    while (region[0].state_of(hot) != OWN_CLEAN && error_count == 0) tick();
    for (int r = 1; r < NUM_REGIONS; r++) region_do(r, OP_READ_OWN, hot);
    tick(50);

    note("host burst, every third request to the hot line");
    start_count = host_accepts;
    for (int i = 0; i < BURST; i++) begin
      if (i % 3 == 0) host_do(OP_READ_SHARED, hot);
      else host_do(OP_READ_SHARED, fresh_line());
    end
    first = 0;
    last  = 0;
    while (host_accepts - start_count < BURST && error_count == 0) begin
      tick();
      if (host_req_valid && host_req_ready) begin
        if (host_accepts - start_count == 0) first = cycle;
        last = cycle;
      end
    end
    rate = real'(BURST) / real'(last - first + 1);
    measure("ingress_conflicted_burst", rate, "requests/cycle", "1 request per cycle");
    if (rate < INGRESS_TARGET)
      fail($sformatf("burst with conflicted requests taken at %0.3f requests per cycle", rate));
    region[0].set_hold(KIND_ACK, 0);
    wait_idle("the hot line", 60000);
    host.allow_read_repeat = 0;
    flush_and_compare();
  endtask
