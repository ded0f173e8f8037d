// Recall answers around the region timeout

  // Port handshakes of one region's answers to a recall
  longint unsigned late_recall_presented;
  longint unsigned late_message_cycles[$];
  bit late_sampling;

  task automatic late_sample_region(int unsigned r);
    while (late_sampling) begin
      tick();
      if (region_snp_valid[r] && region_snp_ready[r]) late_recall_presented = cycle;
      if (region_rsp_in_valid[r] && region_rsp_in_ready[r]) late_message_cycles.push_back(cycle);
      if (region_dat_in_valid[r] && region_dat_in_ready[r]) late_message_cycles.push_back(cycle);
    end
  endtask

  // One step of the sweep: region 1 answers a recall of its dirty line after delay cycles
  task automatic late_recall_step(int unsigned delay, output bit failed,
                                  output int unsigned dropped);
    cha_line_t line;
    logic [APB_DATA_W-1:0] isolated_before;
    logic [APB_DATA_W-1:0] isolated_after;
    logic [APB_DATA_W-1:0] unexpected_before;
    logic [APB_DATA_W-1:0] unexpected_after;
    line_poison_t host_poison;
    line_poison_t memory_poison;
    longint unsigned failed_at;
    longint unsigned cut_low;
    longint unsigned cut_high;
    longint unsigned cut;
    int unsigned waited;
    int unsigned later;
    bit cut_found;
    string cycles_text;

    // Reset the home and the models, so that every step has the same timing
    apply_reset(10);
    wait_filter_clear();
    quiet_knobs();
    u_apb.write(12'h010, 32'd300);
    enable_region(1);
    line = line_at(12'h0f4);

    // Give region 1 the line dirty
    region_do(1, OP_READ_OWN, line);
    wait_region_state(1, line, OWN_CLEAN);
    void'(region[1].store(line));
    wait_idle("the read-own");
    region[1].delay_min[KIND_SNOOP] = delay;
    region[1].delay_max[KIND_SNOOP] = delay;
    u_apb.write(12'h024, 32'h1 << 5);
    u_apb.read(u_apb.region_reg(1, 12'h034), isolated_before);
    u_apb.read(12'h044, unexpected_before);

    // Recall the line with a host read and watch for the failure
    late_message_cycles.delete();
    late_recall_presented = 0;
    late_sampling = 1;
    fork
      late_sample_region(1);
    join_none
    host_do(OP_READ_SHARED, line);
    failed = 0;
    failed_at = 0;
    waited = 0;
    while (irq !== 1'b1 && waited < 1500 && error_count == 0) begin
      tick();
      waited++;
    end
    if (irq === 1'b1) begin
      failed = 1;
      failed_at = cycle;
      ref_model.region_failed(1, failed_at - 2);
      u_monitor.set_region_active(1, 0);
      region[1].fail_region();
    end
    tick(1500 - waited);
    late_sampling = 0;
    tick();
    wait_idle("the first host read");
    host_poison = host.last_grant_poison[line];

    // Read the line again from the host
    host_do(OP_READ_SHARED, line);
    wait_idle("the second host read");
    wait_memory_quiet("the recall copy");
    memory_poison = mem_read_poison(line);
    u_apb.read(u_apb.region_reg(1, 12'h034), isolated_after);
    u_apb.read(12'h044, unexpected_after);
    u_apb.write(12'h024, 32'h0);
    dropped = isolated_after - isolated_before;

    cycles_text = "";
    foreach (late_message_cycles[i])
      cycles_text = {cycles_text, $sformatf(" %0d", late_message_cycles[i] - late_recall_presented)};
    note($sformatf(
         "delay %0d: answers at%s after the recall, %s, %0d dropped, host poison %b, memory poison %b",
         delay, cycles_text,
         failed ? $sformatf("interrupt at %0d", failed_at - late_recall_presented) : "no failure",
         dropped, host_poison, memory_poison));
    if (late_message_cycles.size() != 1 + BEATS)
      fail($sformatf("delay %0d: region 1 sent %0d answers and beats, expected %0d",
                     delay, late_message_cycles.size(), 1 + BEATS));
    if (unexpected_after != unexpected_before)
      fail($sformatf("delay %0d: DROP_UNEXPECTED moved by %0d", delay,
                     unexpected_after - unexpected_before));

    // Check that nothing is dropped or poisoned without a failure
    if (!failed) begin
      if (dropped != 0 || host_poison != '0 || memory_poison != '0)
        fail($sformatf("delay %0d: no failure, yet %0d dropped, host poison %b, memory poison %b",
                       delay, dropped, host_poison, memory_poison));
      return;
    end

    // The failure cycle lies at most 2 cycles before the interrupt. There must be one failure
    // cycle in that range with every message before it taken and every later one dropped.
    cut_low = failed_at - 2;
    cut_high = failed_at;
    cut_found = 0;
    cut = 0;
    for (longint unsigned candidate = cut_low; candidate <= cut_high; candidate++) begin
      later = 0;
      foreach (late_message_cycles[i]) if (late_message_cycles[i] >= candidate) later++;
      if (later == dropped && !cut_found) begin
        cut_found = 1;
        cut = candidate;
      end
    end
    if (!cut_found) begin
      fail($sformatf(
           "delay %0d: %0d dropped, which no failure cycle from %0d to %0d after the recall explains",
           delay, dropped, cut_low - late_recall_presented, cut_high - late_recall_presented));
      return;
    end

    // Check the poison of the host data and of memory against the drops
    if (dropped == 0 && (host_poison != '0 || memory_poison != '0))
      fail($sformatf(
           "delay %0d: every answer came before the failure, yet host poison %b, memory poison %b",
           delay, host_poison, memory_poison));
    if (dropped != 0 && (host_poison != '1 || memory_poison != '1))
      fail($sformatf(
           "delay %0d: %0d dropped, yet host poison %b, memory poison %b instead of all ones",
           delay, dropped, host_poison, memory_poison));
  endtask

  // Sweep the recall answer delay across the timeout of a 300-cycle TIMEOUT
  task automatic test_timeout_recall_beats();
    bit failed;
    int unsigned dropped;
    int unsigned failures;
    int unsigned lost;
    start();
    failures = 0;
    lost = 0;
    for (int unsigned delay = 288; delay <= 316 && error_count == 0; delay++) begin
      late_recall_step(delay, failed, dropped);
      failures += failed;
      lost += (dropped != 0);
    end
    if (error_count == 0 && (failures == 0 || lost == 0 || failures == 29))
      fail($sformatf("the sweep missed the boundary: %0d failures, %0d lost lines in 29 steps",
                     failures, lost));
    note($sformatf("sweep done: %0d of 29 steps failed the region, %0d lost the line", failures,
                   lost));
    flush_and_compare();
  endtask

  // Requests with one transaction ID. Region 0 sends a read-own and then a write-partial of
  // another line with the same ID, twice, so the write-partial's data request leaves while the
  // read-own waits for memory. The host then reads one line and evicts another with one ID.
  task automatic test_shared_txn_id();
    cha_line_t lines[6];
    start();
    quiet_knobs();
    enable_region(0);
    foreach (lines[i]) lines[i] = fresh_line();
    host_do(OP_READ_SHARED, lines[5]);
    wait_idle("host read before the shared IDs");

    shared_txn_id = TXN_ID_W'(NUM_TXN_IDS - 1);
    share_txn_ports = '0;
    share_txn_ports[0] = 1'b1;
    share_txn_ports[HOST_PORT] = 1'b1;
    for (int pair = 0; pair < 2; pair++) begin
      note($sformatf("region 0: read-own of line 0x%0h, then write-partial of line 0x%0h, one ID",
                     lines[2*pair], lines[2*pair+1]));
      region_do(0, OP_READ_OWN, lines[2*pair]);
      while (region[0].req_q.size() != 0 && error_count == 0) tick();
      tick(2);
      region_do(0, OP_WRITE_PARTIAL, lines[2*pair+1]);
      wait_idle("read-own and write-partial with one ID");
    end

    note("host: read-shared and evict of two lines, one ID");
    host_do(OP_READ_SHARED, lines[4]);
    host_do(OP_EVICT, lines[5]);
    wait_idle("host read and evict with one ID");
    share_txn_ports = '0;
    flush_and_compare();
  endtask
