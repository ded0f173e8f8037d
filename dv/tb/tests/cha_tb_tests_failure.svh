// Region failure and poison tests

  // Region 0 stops answering in mid-recall: it is fenced, its lines read back poisoned and
  // the others keep running
  task automatic test_region_failure();
    localparam int unsigned TIMEOUT = 1000;
    localparam logic [APB_DATA_W-1:0] IRQ_FAILED = 32'h1 << 4;
    localparam logic [APB_DATA_W-1:0] IRQ_SCRUBBED = 32'h1 << 8;
    line_list_t owned;
    line_list_t waiting;
    longint unsigned wait_start;
    longint unsigned failed_at;
    longint unsigned answered_at;
    longint unsigned fence;
    int unsigned waited;
    bit busy;
    logic [APB_DATA_W-1:0] state;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    u_apb.write(12'h010, TIMEOUT);
    u_apb.write(12'h024, IRQ_FAILED);

    note("region 0 takes 64 lines and dirties half of them");
    owned = make_pool(64, 'hb00, 1024);
    foreach (owned[i]) begin
      region_do(0, OP_READ_OWN, owned[i]);
      while (region[0].req_q.size() > 4) tick();
    end
    wait_idle("region 0 reads");
    foreach (owned[i]) if (i % 2 == 0) void'(region[0].store(owned[i]));

    note("region 1 and the host keep running on their own lines");
    host.pool = make_pool(32, 'h2000, 512);
    host.issue_pct = 20;
    host.random_on = 1;
    region[1].pool = make_pool(32, 'h2800, 512);
    region[1].issue_pct = 20;
    region[1].random_on = 1;
    tick(200);

    note("region 0 hangs; the host reads 8 of its lines");
    region[0].hang = 1;
    ref_model.set_hung(0, 1);
    foreach (owned[i]) begin
      if (waiting.size() < 8 && region[0].state_of(owned[i]) != OWN_I) begin
        waiting.push_back(owned[i]);
        host_do(OP_READ_UNIQUE, owned[i]);
      end
    end
    if (waiting.size() == 0) fail("region 0 holds none of its lines (testbench)");
    wait_start = 0;
    failed_at = 0;
    answered_at = 0;
    waited = 0;
    while ((failed_at == 0 || answered_at == 0) && waited < 4 * TIMEOUT + 4000 &&
           error_count == 0) begin
      tick();
      waited++;
      if (wait_start == 0 && region_snp_valid[0]) wait_start = cycle;
      if (failed_at == 0 && irq === 1'b1) begin
        failed_at = cycle;
        ref_model.region_failed(0, failed_at - 3);
        u_monitor.set_region_active(0, 0);
      end
      busy = 0;
      foreach (waiting[i]) if (host.busy(waiting[i])) busy = 1;
      if (answered_at == 0 && !busy) answered_at = cycle;
    end
    if (failed_at == 0) fail("region 0 never failed after it stopped answering");
    if (answered_at == 0) fail("host reads of the hung region's lines were never answered");
    fence = ((failed_at > answered_at) ? failed_at : answered_at) - wait_start;
    measure("fence_after_timeout", real'(fence), "cycles", "within TIMEOUT + 1,000 = 2,000");
    if (fence > TIMEOUT + 1000)
      fail($sformatf("region 0 fenced %0d cycles after its wait began", fence));
    foreach (waiting[i]) begin
      if (!host.last_grant_poison.exists(waiting[i]) || host.last_grant_poison[waiting[i]] != '1)
        fail($sformatf("host read of lost line 0x%0h was not fully poisoned", waiting[i]));
    end
    u_apb.read(u_apb.region_reg(0, 12'h000), state);
    if (state[1:0] != REGION_FAILED)
      fail($sformatf("region 0 STATE 0x%0h, expected failed", state));

    note("wait for the scrub, then every line region 0 owned reads back poisoned");
    u_apb.write(12'h024, IRQ_SCRUBBED);
    tick(3);
    waited = 0;
    while (irq !== 1'b1 && waited < 40000 && error_count == 0) begin
      tick();
      waited++;
    end
    if (irq !== 1'b1) fail("scrub of region 0 never finished");
    note($sformatf(
         "scrub done %0d cycles after the failure, %0d lines lost",
         cycle - failed_at,
         ref_model.lines_lost
         ));
    u_apb.write(12'h020, IRQ_FAILED | IRQ_SCRUBBED);
    u_apb.write(12'h024, 32'h0);
    region[0].hang = 0;
    region[0].reset();
    ref_model.set_hung(0, 0);
    host.random_on = 0;
    region[1].random_on = 0;
    wait_idle("traffic after the failure");
    foreach (owned[i]) if (!(owned[i] inside {waiting})) host_do(OP_READ_SHARED, owned[i]);
    wait_idle("host reads of the lost lines");

    note("re-enable region 0 after its scrub");
    enable_region(0);
    region_do(0, OP_READ_OWN, owned[40]);
    region_do(0, OP_READ_OWN, fresh_line());
    wait_idle("region 0 after re-enable");
    flush_and_compare();
  endtask

  // Poison under partial writes: a word keeps its poison unless a write covers all 8 bytes
  task automatic test_poison_partial_write();
    localparam logic [APB_DATA_W-1:0] IRQ_FAILED = 32'h1 << 4;
    cha_line_t snooped;
    cha_line_t merged;
    cha_line_t lost;
    cha_line_t trigger;
    cha_line_t blocker;
    cha_line_t pair;
    line_mask_t mask;
    longint unsigned failed_at;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    snooped = fresh_line();
    merged  = fresh_line();
    lost    = fresh_line();
    trigger = fresh_line();
    blocker = fresh_line();
    pair = fresh_line();

    note("write-partial over snoop data whose words 0 and 1 are poisoned");
    u_memory.inject_poison[snooped] = 8'b0000_0011;
    host_do(OP_READ_UNIQUE, snooped);
    wait_host_state(snooped, HOST_E);
    if (host.last_grant_poison[snooped] != 8'b0000_0011)
      fail("RPOISON on words 0 and 1 did not reach the host");
    mask = '0;
    mask[23:20] = '1;
    void'(host.store_mask(snooped, mask));
    region[0].wp_fixed = 1;
    region[0].wp_mask = '0;
    region[0].wp_mask[0] = 1'b1;
    region[0].wp_mask[15:8] = '1;
    region_do(0, OP_WRITE_PARTIAL, snooped);
    wait_idle("write-partial over snoop data");
    wait_memory_quiet("the write-partial");
    expect_memory_poison(snooped, 8'b0000_0001, "one byte of word 0 and all of word 1 written");
    host_do(OP_READ_SHARED, snooped);
    wait_idle("read back");

    note("write-partial merged into a poisoned writeback that is not yet on AW");
    u_memory.inject_poison[merged] = 8'b0000_1100;
    host_do(OP_READ_UNIQUE, merged);
    host_do(OP_READ_UNIQUE, blocker);
    wait_host_state(merged, HOST_E);
    wait_host_state(blocker, HOST_E);
    mask = '0;
    mask[3:0] = '1;
    void'(host.store_mask(merged, mask));
    void'(host.store(blocker));

    // The first writeback sits on a stalled AW, so the second stays in the buffer unissued
    u_memory.aw_ready_pct = 0;
    host_do(OP_WRITEBACK, blocker);
    wait_idle("writeback onto a stalled AW");
    host_do(OP_WRITEBACK, merged);
    wait_idle("writeback with AW held");
    region[0].wp_mask = '0;
    region[0].wp_mask[16] = 1'b1;
    region[0].wp_mask[31:24] = '1;
    region_do(0, OP_WRITE_PARTIAL, merged);
    wait_idle("write-partial with AW held");
    tick(20);
    u_memory.aw_ready_pct = 100;
    wait_memory_quiet("the merged write");
    expect_memory_poison(merged, 8'b0000_0100, "one byte of word 2 and all of word 3 written");
    note($sformatf(
         "%0d AW transfers for the two writes of the merged line",
         mem_writes.exists(
             merged
         ) ? mem_writes[merged] : 0
         ));
    host_do(OP_READ_SHARED, merged);
    wait_idle("read back");

    note("two write-partials of one line back to back behind a stalled AW");
    host_do(OP_READ_UNIQUE, blocker);
    wait_host_state(blocker, HOST_E);
    void'(host.store(blocker));
    u_memory.aw_ready_pct = 0;
    host_do(OP_WRITEBACK, blocker);
    wait_idle("writeback onto a stalled AW");
    region[0].wp_mask = '0;
    region[0].wp_mask[7:0] = '1;
    region[1].wp_fixed = 1;
    region[1].wp_mask = '0;
    region[1].wp_mask[8] = 1'b1;
    region_do(0, OP_WRITE_PARTIAL, pair);
    region_do(1, OP_WRITE_PARTIAL, pair);
    wait_idle("two write-partials with AW held");
    tick(20);
    u_memory.aw_ready_pct = 100;
    wait_memory_quiet("the two write-partials");
    note($sformatf(
         "%0d AW transfers for the two write-partials of one line",
         mem_writes.exists(
             pair
         ) ? mem_writes[pair] : 0
         ));
    host_do(OP_READ_SHARED, pair);
    wait_idle("read back");
    region[1].wp_fixed = 0;

    note("write-partial of one byte onto a line lost by a failed region");
    u_apb.write(12'h010, 32'd300);
    u_apb.write(12'h024, IRQ_FAILED);
    region_do(0, OP_READ_OWN, lost);
    region_do(0, OP_READ_OWN, trigger);
    wait_idle("region 0 reads");
    void'(region[0].store(lost));
    region[0].hang = 1;
    ref_model.set_hung(0, 1);
    host_do(OP_READ_UNIQUE, trigger);
    watch_failure(0, 5000, failed_at);
    region[1].wp_fixed = 1;
    region[1].wp_mask = '0;
    region[1].wp_mask[0] = 1'b1;
    region[1].wp_mask[15:8] = '1;
    region_do(1, OP_WRITE_PARTIAL, lost);
    wait_idle("write-partial onto the lost line");
    wait_memory_quiet("the write onto the lost line");
    expect_memory_poison(lost, 8'b1111_1101,
                         "one byte of word 0 and all of word 1 over a lost line");
    host_do(OP_READ_SHARED, lost);
    wait_idle("read back");
    region[0].hang = 0;
    region[0].reset();
    ref_model.set_hung(0, 0);
    region[0].wp_fixed = 0;
    region[1].wp_fixed = 0;
    u_apb.write(12'h024, 32'h0);
    flush_and_compare();
  endtask

  // A failure before the region got any data of its read-own loses nothing the host held
  task automatic test_fail_before_data();
    cha_line_t held;
    cha_line_t owned;
    longint unsigned failed_at;
    start();
    quiet_knobs();
    enable_region(1);
    held  = fresh_line();
    owned = fresh_line();
    u_apb.write(12'h010, 32'd300);
    u_apb.write(12'h024, 32'h1 << 5);

    note("host holds a line Modified, region 1 owns another one");
    host_do(OP_READ_UNIQUE, held);
    wait_host_state(held, HOST_E);
    void'(host.store(held));
    region_do(1, OP_READ_OWN, owned);
    wait_region_state(1, owned, OWN_CLEAN);

    note("region 1 reads the host's line while the host answers snoops only after 3,000 cycles");
    host.delay_min[KIND_SNOOP] = 3000;
    host.delay_max[KIND_SNOOP] = 3000;
    region_do(1, OP_READ_OWN, held);
    while (!host.snoops_seen.exists(held) && error_count == 0) tick();

    note("region 1 stops answering; a host read of its own line times out and fails it");
    region[1].hang = 1;
    ref_model.set_hung(1, 1);
    host.delay_min[KIND_SNOOP] = 0;
    host.delay_max[KIND_SNOOP] = 0;
    host_do(OP_READ_UNIQUE, owned);
    watch_failure(1, 5000, failed_at);
    region[1].hang = 0;
    region[1].reset();
    ref_model.set_hung(1, 0);
    wait_idle("the host snoop answer and the lost line", 20000);

    note("the host reads its line back: its data, not poison");
    host_do(OP_READ_SHARED, held);
    wait_idle("host read");
    if (host.last_grant_poison[held] != '0)
      fail($sformatf(
           "host data of line 0x%0h came back poisoned (%b)", held, host.last_grant_poison[held]));
    u_apb.write(12'h024, 32'h0);
    flush_and_compare();
  endtask

  // Error data carries the slot of a tracker that ended when the error was queued. A read-own
  // that reuses the tracker and never leaves the home must not count as taken at a failure.
  task automatic test_fail_after_error_data();
    cha_line_t line;
    logic [ADDR_W-1:0] wrong;
    longint unsigned failed_at;
    int unsigned waited;
    int unsigned error_trk;
    start();
    quiet_knobs();
    enable_region(1);
    line  = fresh_line();
    wrong = addr_of(fresh_line()) ^ (ADDR_W'(1) << OFFSET_W);
    u_apb.write(12'h010, 32'd300);
    u_apb.write(12'h024, 32'h1 << 5);

    note("region 1 holds its data ready low and sends a read-own with wrong instance bits");
    region[1].dat_ready_pct = 0;
    region[1].issue_raw(OP_READ_OWN, wrong);
    waited = 0;
    while (!region_dat_out_valid[1] && waited < 200 && error_count == 0) begin
      tick();
      waited++;
    end
    if (!region_dat_out_valid[1]) fail("the error data never reached region 1's port");
    error_trk = region_dat_out[1].trk_id;
    tick(10);

    note("region 1 reads a line from memory while the error data waits at its port");
    region_do(1, OP_READ_OWN, line);
    tick(8);

    note("the error data leaves, and the port stalls again before the line's data arrives");
    region[1].dat_ready_pct = 100;
    waited = 0;
    while (region_dat_out_valid[1] && waited < 20 && error_count == 0) begin
      tick();
      waited++;
    end
    region[1].dat_ready_pct = 0;
    waited = 0;
    while (!region_dat_out_valid[1] && waited < 400 && error_count == 0) begin
      tick();
      waited++;
    end
    if (!region_dat_out_valid[1]) fail("the read-own's data never reached region 1's port");
    if (region_dat_out[1].trk_id != error_trk)
      fail($sformatf(
           "case not reached: the read-own took tracker %0d, the error data named %0d",
           region_dat_out[1].trk_id,
           error_trk
           ));
    note($sformatf("the read-own reuses tracker %0d and its data waits at the port", error_trk));

    note("the acknowledge timeout fails region 1");
    watch_failure(1, 5000, failed_at);
    region[1].reset();
    region[1].dat_ready_pct = 100;
    wait_idle("the failure of region 1", 20000);

    note("the host reads the line: memory data, not poison");
    host_do(OP_READ_SHARED, line);
    wait_idle("host read");
    if (host.last_grant_poison[line] != '0)
      fail($sformatf(
           "host data of line 0x%0h came back poisoned (%b)", line, host.last_grant_poison[line]));
    u_apb.write(12'h024, 32'h0);
    flush_and_compare();
  endtask

  // An error answer to a read-own that is still waiting for room at the region's port when the
  // region fails must end without touching the line. The erroneous address differs from a line
  // the region owns dirty only in its instance bits, so that a lookup made for the error entry
  // would land on that line. An entry that never ends holds a tracker for good, which shows as
  // one read fewer in flight once the host fills the request limit.
  task automatic test_fail_with_error_queued();
    cha_line_t lines[$];
    cha_line_t owned;
    logic [ADDR_W-1:0] wrong;
    longint unsigned failed_at;
    int unsigned waited;
    int unsigned first_event;
    longint unsigned drain_cycles;
    bit seen;
    start();
    quiet_knobs();
    enable_region(1);
    owned = fresh_line();
    for (int i = 0; i < REGION_CREDITS - 1; i++) lines.push_back(fresh_line());
    wrong = addr_of(owned) ^ (ADDR_W'(1) << OFFSET_W);
    u_apb.write(12'h010, 32'd300);
    u_apb.write(12'h024, 32'h1 << 5);

    note("region 1 owns a line and dirties it");
    region_do(1, OP_READ_OWN, owned);
    wait_region_state(1, owned, OWN_CLEAN);
    void'(region[1].store(owned));

    note("region 1 holds its data ready low and fills its response queues with read-owns");
    region[1].dat_ready_pct = 0;
    foreach (lines[i]) region_do(1, OP_READ_OWN, lines[i]);
    tick(200);

    note($sformatf(
         "a read-own of 0x%0h, the owned line under other instance bits, gets an error answer that waits behind them",
         wrong));
    first_event = ref_model.error_events.size();
    region[1].issue_raw(OP_READ_OWN, wrong);
    waited = 0;
    while (ref_model.error_events.size() == first_event && waited < 100 && error_count == 0) begin
      tick();
      waited++;
    end
    if (ref_model.error_events.size() == first_event ||
        ref_model.error_events[first_event].code != ERR_INSTANCE)
      fail("case not reached: the read-own with wrong instance bits was not logged as ERR_INSTANCE");
    tick(50);
    if (!region_dat_out_valid[1] || region_dat_out[1].error)
      fail("case not reached: region 1's port does not hold read-own data ahead of the error answer");

    note("the data timeout fails region 1");
    watch_failure(1, 5000, failed_at);
    region[1].reset();
    region[1].dat_ready_pct = 100;
    u_apb.write(12'h020, 32'h1 << 5);
    wait_idle("the failure of region 1", 20000);

    note("the scrub of region 1 finishes, so no tracker entry is left waiting on it");
    wait_irq(32'h1 << 9, 40000, "the scrub of region 1", seen);

    note("the host reads the owned line: lost at the failure, so every word poisoned");
    host_do(OP_READ_SHARED, owned);
    wait_idle("host read of the lost line");
    if (!host.last_grant_poison.exists(owned) || host.last_grant_poison[owned] != '1)
      fail($sformatf(
           "host read of line 0x%0h, owned dirty by region 1 at its failure, came back with poison %b",
           owned,
           host.last_grant_poison.exists(owned) ? host.last_grant_poison[owned] : '0
           ));
    expect_memory_poison(owned, '1, "line owned dirty by the failed region");

    note($sformatf("the host reads %0d fresh lines against a 600-cycle memory", REQUEST_LIMIT));
    u_memory.read_latency = 600;
    u_memory.max_reads_in_flight = 0;
    for (int i = 0; i < REQUEST_LIMIT; i++) host_do(OP_READ_SHARED, fresh_line());
    wait_idle("the host reads", 20000);
    u_memory.read_latency = 60;
    note($sformatf("at most %0d reads in flight", u_memory.max_reads_in_flight));
    if (u_memory.max_reads_in_flight < ((REQUEST_LIMIT < MEM_READS) ? REQUEST_LIMIT : MEM_READS))
      fail($sformatf(
           "only %0d of %0d host reads were in flight at once after the failure",
           u_memory.max_reads_in_flight,
           REQUEST_LIMIT
           ));

    note("region 1 is enabled again and reads one of its lost lines");
    enable_region(1);
    region_do(1, OP_READ_OWN, lines[0]);
    waited = 0;
    while (!region[1].idle() && waited < 2000 && error_count == 0) begin
      tick();
      waited++;
    end
    if (!region[1].idle()) fail("region 1's read-own after the re-enable was not answered");

    // A tracker entry left over from the failure would still count as a request of region 1
    note("region 1 gives its line back and is quiesced: no request of it may be left in the home");
    void'(region[1].flush());
    wait_idle("region 1's evict");
    quiesce_and_time(1, drain_cycles);
    note($sformatf("region 1 isolated %0d cycles after the quiesce command", drain_cycles));
    if (drain_cycles > 6000)
      fail($sformatf("region 1 took %0d cycles to drain, limit 6,000", drain_cycles));
    flush_and_compare();
  endtask
