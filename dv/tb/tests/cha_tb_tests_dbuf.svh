// Data buffer hazards

  // Read the data buffer checker's counts of the hazards reached
  function automatic int unsigned dbuf_read_contests(int unsigned bank);
    return u_dut.u_data_buffer.u_cha_data_buffer_checker.read_contest_count[bank];
  endfunction

  function automatic int unsigned dbuf_writes_held(int unsigned bank);
    return u_dut.u_data_buffer.u_cha_data_buffer_checker.held_write_count[bank];
  endfunction

  function automatic int unsigned dbuf_two_inbound_cycles();
    return u_dut.u_data_buffer.u_cha_data_buffer_checker.two_inbound_count;
  endfunction

  // Both readers of the data buffer in one bank: a host read of a line a region holds dirty
  // sends the recalled line to the host and copies it to memory from one slot, and then host
  // reads stream beside region writebacks on slots of their own
  task automatic test_dbuf_read_contest();
    localparam int unsigned GROUPS = 16;
    localparam int unsigned GROUP_LINES = 8;
    localparam int unsigned STREAM_CYCLES = 4000;
    cha_line_t line;
    line_list_t group;
    line_data_t want[cha_line_t];
    int unsigned contests_same_slot;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    enable_region(2);

    note($sformatf("%0d groups of %0d host reads of lines region 0 holds dirty", GROUPS,
                   GROUP_LINES));
    for (int g = 0; g < GROUPS && error_count == 0; g++) begin
      group.delete();
      for (int i = 0; i < GROUP_LINES; i++) begin
        line = fresh_line();
        region_do(0, OP_READ_OWN, line);
        group.push_back(line);
      end
      wait_idle("the read-owns of a group");
      foreach (group[i]) begin
        void'(region[0].store(group[i]));
        want[group[i]] = region[0].get_line(group[i]).data;
      end

      // Space the reads 0 to 3 cycles apart, so the copy and the answer start in every phase
      @(negedge clk);
      foreach (group[i]) begin
        host_do(i % 2 ? OP_READ_SHARED : OP_READ_UNIQUE, group[i]);
        tick((g + i) % 4);
      end
      wait_idle("a group of host reads");
      foreach (group[i]) begin
        for (int w = 0; w < LINE_WORDS; w++) begin
          if (host.last_grant_data[group[i]][64*w+:64] !== want[group[i]][64*w+:64])
            fail($sformatf("line 0x%0h: host got word %0d %016h, region 0 held %016h", group[i],
                           w, host.last_grant_data[group[i]][64*w+:64],
                           want[group[i]][64*w+:64]));
        end
      end
    end
    contests_same_slot = dbuf_read_contests(0) + dbuf_read_contests(1);
    note($sformatf("read contests so far: %0d in bank 0, %0d in bank 1", dbuf_read_contests(0),
                   dbuf_read_contests(1)));

    note($sformatf("host reads beside region writebacks for %0d cycles", STREAM_CYCLES));
    host.pool = make_pool(96, 'h18000, 4096);
    host.issue_pct = 100;
    host.store_pct = 0;
    host.random_on = 1;
    for (int r = 1; r <= 2; r++) begin
      region[r].pool = make_pool(64, 'h20000 + r * 'h2000, 4096);
      region[r].issue_pct = 100;
      region[r].store_pct = 100;
      region[r].write_partial_pct = 0;
      region[r].random_on = 1;
    end
    tick(STREAM_CYCLES);
    quiet_knobs();
    flush_and_compare();

    measure("read_contests_same_slot", real'(contests_same_slot), "cycles", "at least 1");
    measure("read_contests_bank0", real'(dbuf_read_contests(0)), "cycles", "at least 1");
    measure("read_contests_bank1", real'(dbuf_read_contests(1)), "cycles",
            "reported, none reachable from the ports");
    if (contests_same_slot == 0)
      fail("no host read of a recalled line met its copy to memory in one bank");
    if (dbuf_read_contests(0) <= contests_same_slot)
      fail("no response read met a copy of another slot in bank 0");
  endtask

  // Two inbound beats a cycle: every region writes back whole lines at full rate, so beats of
  // both beat numbers from different ports wait at the ingress in most cycles
  task automatic test_dbuf_two_streams();
    localparam int unsigned CHUNKS = 6;
    int unsigned two_before;
    start();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    quiet_knobs();
    two_before = dbuf_two_inbound_cycles();

    note("all regions and the host write back their own lines, stores on every step");
    host.pool = make_pool(64, 'h28000, 4096);
    host.issue_pct = 100;
    host.store_pct = 100;
    host.random_on = 1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].pool = make_pool(64, 'h30000 + r * 'h2000, 4096);
      region[r].issue_pct = 100;
      region[r].store_pct = 100;
      region[r].write_partial_pct = 20;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < CHUNKS && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf("%0d cycles with two inbound writes, %0d grants checked",
                     dbuf_two_inbound_cycles() - two_before, ref_model.grants_checked));
    end
    quiet_knobs();
    flush_and_compare();
    measure("two_inbound_write_cycles", real'(dbuf_two_inbound_cycles() - two_before), "cycles",
            "at least 1");
    if (dbuf_two_inbound_cycles() == two_before)
      fail("the data buffer never wrote two inbound beats in one cycle");
  endtask
