// Register, interrupt and reset tests

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_WALK_LIMIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_INFO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_ADDR_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_ADDR_HI = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_POP = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_UNEXPECTED = 12'h044;
  localparam logic [APB_ADDR_W-1:0] RG_STATE = 12'h00;
  localparam logic [APB_ADDR_W-1:0] RG_CMD = 12'h04;
  localparam logic [APB_ADDR_W-1:0] RG_WIN0_BASE_LO = 12'h08;
  localparam logic [APB_ADDR_W-1:0] RG_WIN0_BASE_HI = 12'h0c;
  localparam logic [APB_ADDR_W-1:0] RG_WIN0_LIMIT_LO = 12'h10;
  localparam logic [APB_ADDR_W-1:0] RG_WIN0_LIMIT_HI = 12'h14;
  localparam logic [APB_ADDR_W-1:0] RG_WIN1_BASE_LO = 12'h18;
  localparam logic [APB_ADDR_W-1:0] RG_WIN1_BASE_HI = 12'h1c;
  localparam logic [APB_ADDR_W-1:0] RG_WIN1_LIMIT_LO = 12'h20;
  localparam logic [APB_ADDR_W-1:0] RG_WIN1_LIMIT_HI = 12'h24;
  localparam logic [APB_ADDR_W-1:0] RG_WIN_ENABLE = 12'h28;
  localparam logic [APB_ADDR_W-1:0] RG_CREDITS = 12'h2c;
  localparam logic [APB_ADDR_W-1:0] RG_DROP_STALE = 12'h30;
  localparam logic [APB_ADDR_W-1:0] RG_DROP_ISOLATED = 12'h34;
  localparam logic [APB_ADDR_W-1:0] RG_DROP_CREDIT = 12'h38;
  localparam logic [APB_ADDR_W-1:0] RG_CREDIT_COUNT = 12'h3c;
  localparam logic [APB_DATA_W-1:0] CMD_QUIESCE = 32'h1;
  localparam logic [APB_DATA_W-1:0] CMD_ENABLE = 32'h2;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned IRQ_LOGGED_BIT = 16;
  localparam int unsigned IRQ_OVERFLOW_BIT = 17;
  localparam int unsigned IRQ_MEMORY_BIT = 18;
  localparam int unsigned IRQ_WAIT_LIMIT = 40000;

  typedef struct {
    string name;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] reset_value;
    logic [APB_DATA_W-1:0] writable;
    bit read_only;
    bit write_only;
  } reg_desc_t;

  function automatic logic [APB_ADDR_W-1:0] region_addr(int unsigned r,
                                                        logic [APB_ADDR_W-1:0] offset);
    return u_apb.region_reg(r, offset);
  endfunction

  // Status and enable bits that exist at this size
  function automatic logic [APB_DATA_W-1:0] irq_bits();
    logic [APB_DATA_W-1:0] bits;
    bits = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      bits[r] = 1'b1;
      bits[4+r] = 1'b1;
      bits[8+r] = 1'b1;
    end
    bits[IRQ_LOGGED_BIT] = 1'b1;
    bits[IRQ_OVERFLOW_BIT] = 1'b1;
    bits[IRQ_MEMORY_BIT] = 1'b1;
    return bits;
  endfunction

  // Status bits of regions that do not exist at this size are left out of checks
  function automatic logic [APB_DATA_W-1:0] check_mask(logic [APB_ADDR_W-1:0] addr);
    if (addr == REG_IRQ_STATUS || addr == REG_IRQ_ENABLE) return irq_bits() | ~32'h0007_0fff;
    return '1;
  endfunction

  // Every mapped register with its reset value and writable bits
  function automatic void register_list(ref reg_desc_t regs[$]);
    regs.delete();
    regs.push_back('{"ID", REG_ID, ID_VALUE, '0, 1, 0});
    regs.push_back('{"CONFIG", REG_CONFIG, {
                   12'h0, 8'(NUM_VICTIMS), 8'(NUM_TRACKERS), 4'(NUM_REGIONS)}, '0, 1, 0});
    regs.push_back('{"TIMEOUT", REG_TIMEOUT, 32'd4096, 32'h00ff_ffff, 0, 0});
    regs.push_back('{"WALK_LIMIT", REG_WALK_LIMIT, WALK_MAX, 32'h1f, 0, 0});
    regs.push_back('{"IRQ_STATUS", REG_IRQ_STATUS, 32'h0, '0, 0, 0});
    regs.push_back('{"IRQ_ENABLE", REG_IRQ_ENABLE, 32'h0, irq_bits(), 0, 0});
    regs.push_back('{"ERRLOG_STATUS", REG_ERRLOG_STATUS, 32'h0, '0, 1, 0});
    regs.push_back('{"ERRLOG_INFO", REG_ERRLOG_INFO, 32'h0, '0, 1, 0});
    regs.push_back('{"ERRLOG_ADDR_LO", REG_ERRLOG_ADDR_LO, 32'h0, '0, 1, 0});
    regs.push_back('{"ERRLOG_ADDR_HI", REG_ERRLOG_ADDR_HI, 32'h0, '0, 1, 0});
    regs.push_back('{"ERRLOG_POP", REG_ERRLOG_POP, 32'h0, '0, 0, 1});
    regs.push_back('{"DROP_UNEXPECTED", REG_DROP_UNEXPECTED, 32'h0, '0, 1, 0});
    for (int r = 0; r < NUM_REGIONS; r++) begin
      regs.push_back('{$sformatf("r%0d.STATE", r), region_addr(r, RG_STATE), 32'h0, '0, 1, 0});
      regs.push_back('{$sformatf("r%0d.CMD", r), region_addr(r, RG_CMD), 32'h0, '0, 0, 1});
      regs.push_back('{$sformatf("r%0d.WIN0_BASE_LO", r), region_addr(r, RG_WIN0_BASE_LO), 32'h0,
                     32'hffff_ffc0, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN0_BASE_HI", r), region_addr(r, RG_WIN0_BASE_HI), 32'h0,
                     32'h0000_ffff, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN0_LIMIT_LO", r), region_addr(r, RG_WIN0_LIMIT_LO),
                     32'h0, 32'hffff_ffc0, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN0_LIMIT_HI", r), region_addr(r, RG_WIN0_LIMIT_HI),
                     32'h0, 32'h0000_ffff, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN1_BASE_LO", r), region_addr(r, RG_WIN1_BASE_LO), 32'h0,
                     32'hffff_ffc0, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN1_BASE_HI", r), region_addr(r, RG_WIN1_BASE_HI), 32'h0,
                     32'h0000_ffff, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN1_LIMIT_LO", r), region_addr(r, RG_WIN1_LIMIT_LO),
                     32'h0, 32'hffff_ffc0, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN1_LIMIT_HI", r), region_addr(r, RG_WIN1_LIMIT_HI),
                     32'h0, 32'h0000_ffff, 0, 0});
      regs.push_back('{$sformatf("r%0d.WIN_ENABLE", r), region_addr(r, RG_WIN_ENABLE), 32'h0,
                     32'h3, 0, 0});
      regs.push_back('{$sformatf("r%0d.CREDITS", r), region_addr(r, RG_CREDITS), REGION_CREDITS,
                     '0, 1, 0});
      regs.push_back('{$sformatf("r%0d.DROP_STALE", r), region_addr(r, RG_DROP_STALE), 32'h0, '0,
                     1, 0});
      regs.push_back('{$sformatf("r%0d.DROP_ISOLATED", r), region_addr(r, RG_DROP_ISOLATED),
                     32'h0, '0, 1, 0});
      regs.push_back('{$sformatf("r%0d.DROP_CREDIT", r), region_addr(r, RG_DROP_CREDIT), 32'h0,
                     '0, 1, 0});
      regs.push_back('{$sformatf("r%0d.CREDIT_COUNT", r), region_addr(r, RG_CREDIT_COUNT), 32'h0,
                     '0, 1, 0});
    end
  endfunction

  // Every unmapped word offset, and misaligned offsets of mapped registers
  function automatic void unmapped_list(ref logic [APB_ADDR_W-1:0] addrs[$]);
    bit mapped[logic [APB_ADDR_W-1:0]];
    reg_desc_t regs[$];
    register_list(regs);
    foreach (regs[i]) mapped[regs[i].addr] = 1;
    addrs.delete();
    for (int a = 0; a < (1 << APB_ADDR_W); a += 4) begin
      if (!mapped.exists(APB_ADDR_W'(a))) addrs.push_back(APB_ADDR_W'(a));
    end
    addrs.push_back(REG_ID + 12'h1);
    addrs.push_back(REG_TIMEOUT + 12'h2);
    addrs.push_back(REG_IRQ_STATUS + 12'h3);
    addrs.push_back(REG_ERRLOG_POP + 12'h1);
    addrs.push_back(region_addr(0, RG_CMD) + 12'h1);
    addrs.push_back(region_addr(0, RG_WIN0_BASE_LO) + 12'h2);
  endfunction

  // Read every register and compare it with its reset value
  task automatic check_reset_values(string when);
    reg_desc_t regs[$];
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] mask;
    int unsigned checked;
    register_list(regs);
    checked = 0;
    foreach (regs[i]) begin
      u_apb.read(regs[i].addr, value);
      mask = check_mask(regs[i].addr);
      if ((value & mask) !== (regs[i].reset_value & mask))
        fail($sformatf(
             "%s: %s (0x%03h) reads 0x%08h, reset value 0x%08h",
             when,
             regs[i].name,
             regs[i].addr,
             value,
             regs[i].reset_value
             ));
      checked++;
    end
    note($sformatf("%s: %0d registers read their reset values", when, checked));
  endtask

  task automatic wait_irq_status_bit(int unsigned bit_index, string what);
    logic [APB_DATA_W-1:0] status;
    int unsigned waited;
    waited = 0;
    u_apb.read(REG_IRQ_STATUS, status);
    while (!status[bit_index] && waited < IRQ_WAIT_LIMIT && error_count == 0) begin
      tick(20);
      waited += 20;
      u_apb.read(REG_IRQ_STATUS, status);
    end
    if (!status[bit_index])
      fail($sformatf("%s: IRQ_STATUS bit %0d not set after %0d cycles", what, bit_index, waited));
  endtask

  // irq_o must reach the given level within 2 cycles of the end of the last APB write
  task automatic expect_irq_within_two(logic level, string what);
    tick(2);
    @(negedge clk);
    if (irq !== level)
      fail($sformatf("%s: irq_o is %b 2 cycles later, expected %b", what, irq, level));
  endtask

  // Mask, raise and clear one status bit; the bit must already be set
  task automatic check_irq_source(int unsigned bit_index, string what);
    logic [APB_DATA_W-1:0] bit_mask;
    logic [APB_DATA_W/8-1:0] other_bytes;
    bit_mask = APB_DATA_W'(1) << bit_index;
    other_bytes = ~(4'b0001 << (bit_index / 8));
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    u_apb.read_expect(REG_IRQ_STATUS, bit_mask, bit_mask, {what, ": status bit"});
    expect_irq_within_two(1'b0, {what, " with its enable clear"});
    u_apb.write(REG_IRQ_ENABLE, bit_mask);
    expect_irq_within_two(1'b1, {what, " enabled"});
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    expect_irq_within_two(1'b0, {what, " masked again"});
    u_apb.write(REG_IRQ_ENABLE, bit_mask);
    expect_irq_within_two(1'b1, {what, " enabled again"});

    // Writing 0, or 1 under the other bytes' strobes, clears nothing
    u_apb.write(REG_IRQ_STATUS, 32'h0);
    u_apb.write_strobe(REG_IRQ_STATUS, bit_mask, other_bytes);
    u_apb.read_expect(REG_IRQ_STATUS, bit_mask, bit_mask,
                      {what, ": bit after writes that must not clear it"});
    expect_irq_within_two(1'b1, {what, " after writes that must not clear it"});
    u_apb.write_strobe(REG_IRQ_STATUS, bit_mask, ~other_bytes);
    u_apb.read_expect(REG_IRQ_STATUS, bit_mask, 32'h0, {what, ": bit after write-one-to-clear"});
    expect_irq_within_two(1'b0, {what, " cleared"});
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    note($sformatf("%s: IRQ_STATUS bit %0d masked, raised and cleared", what, bit_index));
  endtask

  // Reset values, access types, byte strobes, PSLVERR and the absence of side effects
  task automatic test_regs_access();
    reg_desc_t regs[$];
    logic [APB_ADDR_W-1:0] unmapped[$];
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] pattern;
    logic [APB_DATA_W-1:0] info;
    longint unsigned pulses;
    int unsigned refused;
    start();
    quiet_knobs();
    check_reset_values("after reset");
    register_list(regs);

    note("read-write registers: two patterns and their complements");
    foreach (regs[i]) begin
      if (regs[i].read_only || regs[i].write_only || regs[i].writable == '0) continue;
      for (int k = 0; k < 2; k++) begin
        pattern = (k == 0) ? 32'ha5c3_5a3c : 32'h5a3c_a5c3;
        if (regs[i].addr == REG_WALK_LIMIT) pattern = (k == 0) ? 32'hffff_ffe1 : WALK_MAX;
        u_apb.write(regs[i].addr, pattern);
        u_apb.read_expect(regs[i].addr, check_mask(regs[i].addr), pattern & regs[i].writable,
                          $sformatf("%s after writing 0x%08h", regs[i].name, pattern));
      end
    end

    note("byte strobes: a write changes only the bytes whose PSTRB bit is set");
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      u_apb.write(region_addr(0, RG_WIN1_BASE_LO), 32'h0);
      u_apb.write_strobe(region_addr(0, RG_WIN1_BASE_LO), 32'hffff_ffff, 4'(1 << b));
      u_apb.read_expect(region_addr(0, RG_WIN1_BASE_LO), '1, (32'hff << (8 * b)) & 32'hffff_ffc0,
                        $sformatf("r0.WIN1_BASE_LO after a write with PSTRB bit %0d", b));
    end
    u_apb.write(REG_TIMEOUT, 32'd4096);
    u_apb.write_strobe(REG_TIMEOUT, 32'h0012_3456, 4'b0100);
    u_apb.read_expect(REG_TIMEOUT, '1, 32'h0012_1000, "TIMEOUT after a write of byte 2 only");
    u_apb.write_strobe(REG_TIMEOUT, 32'h0, 4'b0000);
    u_apb.read_expect(REG_TIMEOUT, '1, 32'h0012_1000, "TIMEOUT after a write with no strobes");

    note("put a record in the log for the side-effect checks");
    host.issue_raw(OP_NONE, addr_of(line_at('h3001)));
    info = host.req_q[$].txn_id;
    wait_idle("opcode error");
    tick(20);
    u_apb.read_expect(REG_ERRLOG_STATUS, 32'hff, 32'h1, "ERRLOG_STATUS with one record");
    u_apb.read_expect(REG_ERRLOG_INFO, 32'h80ff_007f, {1'b1, 7'h0, info[7:0], 9'h0, 3'(HOST_PORT),
                                                        4'(ERR_OPCODE)}, "ERRLOG_INFO");

    note("read-only registers: PSLVERR on a write, value unchanged");
    refused = 0;
    foreach (regs[i]) begin
      if (!regs[i].read_only) continue;
      u_apb.read(regs[i].addr, value);
      u_apb.write(regs[i].addr, ~value, 1);
      u_apb.read_expect(regs[i].addr, '1, value, {regs[i].name, " after a refused write"});
      refused++;
    end
    u_apb.read_expect(REG_ERRLOG_STATUS, 32'hff, 32'h1,
                      "ERRLOG_STATUS: a refused write to a log register popped the record");

    note("write-only registers read 0 without an error, and reads have no side effects");
    foreach (regs[i]) begin
      if (!regs[i].write_only) continue;
      u_apb.read_expect(regs[i].addr, '1, 32'h0, {regs[i].name, " read"});
    end
    for (int k = 0; k < 3; k++) begin
      u_apb.read(REG_ERRLOG_INFO, value);
      u_apb.read(REG_IRQ_STATUS, value);
    end
    u_apb.read_expect(REG_ERRLOG_STATUS, 32'hff, 32'h1, "ERRLOG_STATUS after reads");
    u_apb.read_expect(REG_IRQ_STATUS, 32'h1 << IRQ_LOGGED_BIT, 32'h1 << IRQ_LOGGED_BIT,
                      "IRQ_STATUS error-logged bit after reads");

    note("unmapped and misaligned offsets: PSLVERR on read and write, nothing changes");
    unmapped_list(unmapped);
    pulses = credit_pulses;
    foreach (unmapped[i]) begin
      u_apb.read(unmapped[i], value, 1);
      u_apb.write(unmapped[i], 32'hffff_ffff, 1);
    end
    note($sformatf(
         "%0d unmapped offsets refused, %0d read-only registers refused",
         unmapped.size(),
         refused
         ));
    u_apb.read_expect(REG_ERRLOG_STATUS, 32'hff, 32'h1,
                      "ERRLOG_STATUS after a write to a misaligned ERRLOG_POP");
    for (int r = 0; r < NUM_REGIONS; r++)
      u_apb.read_expect(region_addr(r, RG_STATE), '1, 32'h0,
                        $sformatf("r%0d.STATE after writes to unmapped offsets", r));
    u_apb.read_expect(REG_TIMEOUT, '1, 32'h0012_1000, "TIMEOUT after writes to unmapped offsets");
    u_apb.read_expect(REG_IRQ_STATUS, 32'h1 << IRQ_LOGGED_BIT, 32'h1 << IRQ_LOGGED_BIT,
                      "IRQ_STATUS error-logged bit after writes to unmapped offsets");
    u_apb.read_expect(REG_IRQ_ENABLE, check_mask(REG_IRQ_ENABLE), 32'h5a3c_a5c3 & irq_bits(),
                      "IRQ_ENABLE after writes to unmapped offsets");
    tick(20);
    if (credit_pulses != pulses) fail("a credit pulse followed writes to unmapped offsets");

    note("CMD acts only with PSTRB[0]; ERRLOG_POP pops on any write");
    u_apb.set_window(0, 0, 1, '0, '1);
    u_apb.write_strobe(region_addr(0, RG_CMD), CMD_ENABLE, 4'b1110);
    tick(20);
    u_apb.read_expect(region_addr(0, RG_STATE), '1, 32'h0, "r0.STATE after CMD without PSTRB[0]");
    if (credit_pulses != pulses) fail("credits came back after a CMD write without PSTRB[0]");
    u_apb.write_strobe(REG_ERRLOG_POP, 32'h0, 4'b0000);
    u_apb.read_expect(REG_ERRLOG_STATUS, 32'hff, 32'h0,
                      "ERRLOG_STATUS after a pop with no strobes");
    u_apb.read_expect(REG_ERRLOG_INFO, 32'h8000_0000, 32'h0, "ERRLOG_INFO valid after the pop");
    u_apb.write(REG_ERRLOG_POP, 32'h1);
    u_apb.read_expect(REG_ERRLOG_STATUS, '1, 32'h0, "ERRLOG_STATUS after a pop of an empty log");

    note("CMD with both quiesce and enable set is refused");
    u_apb.write(region_addr(0, RG_CMD), CMD_QUIESCE | CMD_ENABLE, 1);
    tick(20);
    u_apb.read_expect(region_addr(0, RG_STATE), '1, 32'h0, "r0.STATE after a refused CMD");
    if (credit_pulses != pulses) fail("credits came back after a refused CMD write");

    note("commands that do not act in the current state are ignored");
    u_apb.write(region_addr(0, RG_CMD), CMD_QUIESCE);
    tick(5);
    u_apb.read_expect(region_addr(0, RG_STATE), '1, 32'h0, "r0.STATE after quiesce while isolated");
    enable_region(0);
    u_apb.write(region_addr(0, RG_CMD), CMD_ENABLE);
    tick(5);
    u_apb.read_expect(region_addr(0, RG_STATE), 32'h33, {26'h0, 2'(region_epoch_expected[0]), 2'h0,
                                                         REGION_ACTIVE},
                      "r0.STATE after enable while active (ignored, epoch kept)");
    if (region_epoch[0] != region_epoch_expected[0])
      fail($sformatf("region_epoch_o[0] is %0d after an ignored enable", region_epoch[0]));
    region_do(0, OP_READ_OWN, fresh_line());
    wait_idle("read-own after the register checks");
    flush_and_compare();
  endtask

  // Every interrupt source: status set, masked, enabled and cleared
  task automatic test_irq_sources();
    cha_line_t line;
    cha_line_t owned;
    int unsigned r;
    start();
    quiet_knobs();
    r = NUM_REGIONS - 1;
    u_apb.write(REG_TIMEOUT, 32'd300);

    note("error logged");
    host.issue_raw(OP_NONE, addr_of(line_at('h3101)));
    wait_idle("opcode error");
    wait_irq_status_bit(IRQ_LOGGED_BIT, "error logged");
    check_irq_source(IRQ_LOGGED_BIT, "error logged");

    note("log overflow");
    for (int i = 0; i < LOG_DEPTH + 1; i++) host.issue_raw(OP_NONE, addr_of(line_at('h3102 + i)));
    wait_idle("opcode errors");
    wait_irq_status_bit(IRQ_OVERFLOW_BIT, "log overflow");
    check_irq_source(IRQ_OVERFLOW_BIT, "log overflow");
    drain_log();
    u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_LOGGED_BIT);

    note("memory error: RRESP");
    line = fresh_line();
    u_memory.inject_rresp[line] = 1;
    host_do(OP_READ_SHARED, line);
    wait_idle("read with RRESP error");
    wait_irq_status_bit(IRQ_MEMORY_BIT, "RRESP");
    check_irq_source(IRQ_MEMORY_BIT, "memory error (RRESP)");

    note("memory error: BRESP");
    line = fresh_line();
    host_do(OP_READ_UNIQUE, line);
    wait_host_state(line, HOST_E);
    void'(host.store(line));
    u_memory.inject_bresp[line] = 1;
    host_do(OP_WRITEBACK, line);
    wait_idle("writeback with BRESP error");
    wait_irq_status_bit(IRQ_MEMORY_BIT, "BRESP");
    check_irq_source(IRQ_MEMORY_BIT, "memory error (BRESP)");

    note($sformatf("quiesce done, region %0d", r));
    enable_region(r);
    region_do(r, OP_READ_OWN, fresh_line());
    wait_idle("read-own before the quiesce");
    u_apb.write(region_addr(r, RG_CMD), CMD_QUIESCE);
    wait_irq_status_bit(r, "quiesce done");
    u_monitor.set_region_active(r, 0);
    u_apb.read_expect(region_addr(r, RG_STATE), 32'h3, REGION_ISOLATED, "STATE after quiesce done");
    check_irq_source(r, "quiesce done");

    note($sformatf("region failed and scrub done, region %0d", r));
    enable_region(r);
    owned = fresh_line();
    region_do(r, OP_READ_OWN, owned);
    wait_region_state(r, owned, OWN_CLEAN);
    void'(region[r].store(owned));
    region[r].hang = 1;
    ref_model.set_hung(r, 1);
    host_do(OP_READ_SHARED, owned);
    wait_irq_status_bit(4 + r, "region failed");
    ref_model.region_failed(r, cycle - 40);
    u_monitor.set_region_active(r, 0);
    u_apb.read_expect(region_addr(r, RG_STATE), 32'h3, REGION_FAILED, "STATE after the timeout");
    check_irq_source(4 + r, "region failed");
    wait_irq_status_bit(8 + r, "scrub done");
    check_irq_source(8 + r, "scrub done");
    region[r].hang = 0;
    region[r].reset();
    ref_model.set_hung(r, 0);
    wait_idle("host read of the lost line");
    if (host.last_grant_poison[owned] != '1) fail("host read of the lost line was not poisoned");

    note("irq_o is the OR of the enabled status bits");
    u_apb.write(REG_IRQ_STATUS, '1);
    u_apb.read_expect(REG_IRQ_STATUS, irq_bits(), 32'h0, "IRQ_STATUS after clearing every bit");
    host.issue_raw(OP_NONE, addr_of(line_at('h3201)));
    wait_idle("opcode error");
    wait_irq_status_bit(IRQ_LOGGED_BIT, "error logged");
    line = fresh_line();
    u_memory.inject_rresp[line] = 1;
    host_do(OP_READ_SHARED, line);
    wait_idle("read with RRESP error");
    wait_irq_status_bit(IRQ_MEMORY_BIT, "RRESP");
    u_apb.write(REG_IRQ_ENABLE, irq_bits());
    expect_irq_within_two(1'b1, "two status bits enabled");
    u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_LOGGED_BIT);
    expect_irq_within_two(1'b1, "one of two status bits cleared");
    u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MEMORY_BIT);
    expect_irq_within_two(1'b0, "both status bits cleared");
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    flush_and_compare();
  endtask

  // Quiesce and re-enable from software: new windows, next epoch, stale messages dropped
  task automatic test_quiesce_software();
    line_list_t owned;
    cha_line_t old_base;
    cha_line_t old_limit;
    cha_line_t new_base;
    cha_line_t new_limit;
    int unsigned old_epoch;
    int unsigned first_event;
    longint unsigned pulses;
    logic [APB_DATA_W-1:0] state;
    cha_req_t stray;
    start();
    quiet_knobs();
    old_base = line_at('h4000);
    old_limit = line_at('h40ff);
    new_base = line_at('h4100);
    new_limit = line_at('h41ff);
    enable_region_window(0, old_base, old_limit);
    enable_region(1);

    note("region 0 takes 40 lines of its window and dirties half of them");
    owned = make_pool(40, 'h4000, 240);
    foreach (owned[i]) begin
      region_do(0, OP_READ_OWN, owned[i]);
      while (region[0].req_q.size() > 4) tick();
    end
    wait_idle("region 0 reads");
    foreach (owned[i]) if (i % 2 == 0) void'(region[0].store(owned[i]));

    note("new windows written while active take effect only at the next enable");
    u_apb.set_window(0, 0, 1, new_base, new_limit);
    u_apb.set_window(0, 1, 1, line_at('h4300), line_at('h4300));
    error_case(0, OP_READ_OWN, addr_of(line_at('h4180)), ERR_WINDOW, "read-own in the new window");
    region_do(0, OP_READ_OWN, line_at('h40f0));
    wait_idle("read-own in the old window");

    note("host and region 1 run while region 0 is quiesced");
    host.pool = make_pool(32, 'h4800, 256);
    for (int i = 0; i < 8; i++) host.pool.push_back(owned[i]);
    host.issue_pct = 20;
    host.random_on = 1;
    region[1].pool = make_pool(32, 'h4a00, 256);
    region[1].issue_pct = 20;
    region[1].random_on = 1;
    tick(200);
    pulses = region[0].credit_pulses;
    u_apb.write(region_addr(0, RG_CMD), CMD_QUIESCE);
    u_apb.read(region_addr(0, RG_STATE), state);
    if (state[1:0] != REGION_QUIESCING && state[1:0] != REGION_ISOLATED)
      fail($sformatf("r0.STATE 0x%0h right after the quiesce write", state));
    wait_irq_status_bit(0, "quiesce done");
    u_monitor.set_region_active(0, 0);
    u_apb.read_expect(region_addr(0, RG_STATE), 32'h33, {26'h0, 2'(region_epoch_expected[0]), 2'h0,
                                                         REGION_ISOLATED},
                      "r0.STATE after quiesce");
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 holds %0d lines after its quiesce", region[0].held_lines()));
    if (region[0].credit_pulses != pulses)
      fail($sformatf(
           "%0d credit pulses to region 0 after its quiesce command",
           region[0].credit_pulses - pulses
           ));
    u_apb.write(REG_IRQ_STATUS, 32'h1);

    note("while isolated: a request and a response are dropped and counted");
    first_event = ref_model.error_events.size();
    stray = '0;
    stray.opcode = OP_READ_OWN;
    stray.txn_id = 8'd17;
    stray.addr = addr_of(new_base);
    stray.epoch = 2'(region_epoch_expected[0]);
    @(negedge clk);
    g_region[0].u_region.send_forced(stray);
    region[0].push_stale_rsp(2'(region_epoch_expected[0]));
    tick(40);

    note("enable with the new windows and the next epoch");
    old_epoch = region_epoch_expected[0];
    region_epoch_expected[0] = (region_epoch_expected[0] + 1) % 4;
    ref_model.latch_windows(0);
    u_monitor.set_region_active(0, 1);
    pulses = region[0].credit_pulses;
    u_apb.write(region_addr(0, RG_CMD), CMD_ENABLE);
    @(negedge clk);
    if (region_epoch[0] != region_epoch_expected[0])
      fail($sformatf(
           "region_epoch_o[0] is %0d the cycle after enable, expected %0d",
           region_epoch[0],
           region_epoch_expected[0]
           ));
    tick(200);
    if (region[0].credit_pulses - pulses != REGION_CREDITS)
      fail($sformatf(
           "%0d credit pulses after enable, expected %0d",
           region[0].credit_pulses - pulses,
           REGION_CREDITS
           ));
    u_apb.read_expect(region_addr(0, RG_STATE), 32'h33, {26'h0, 2'(region_epoch_expected[0]), 2'h0,
                                                         REGION_ACTIVE}, "r0.STATE after enable");

    note("messages with the old epoch on every channel are dropped and counted");
    stray.txn_id = 8'd18;
    stray.epoch = 2'(old_epoch);
    @(negedge clk);
    g_region[0].u_region.send_forced(stray);
    region[0].push_stale_rsp(2'(old_epoch));
    region[0].push_stale_dat(2'(old_epoch));
    tick(40);
    if (region[0].credit_pulses - pulses != REGION_CREDITS)
      fail("a credit came back for a dropped request");
    u_apb.read_expect(region_addr(0, RG_DROP_ISOLATED), '1, ref_model.drop_isolated[0],
                      "r0.DROP_ISOLATED");
    u_apb.read_expect(region_addr(0, RG_DROP_STALE), '1, ref_model.drop_stale[0], "r0.DROP_STALE");
    note($sformatf(
         "region 0 drops: %0d isolated, %0d stale",
         ref_model.drop_isolated[0],
         ref_model.drop_stale[0]
         ));
    check_log("drops around the reload", first_event, 0);

    note("the new windows apply; the old one no longer does");
    host.random_on = 0;
    region[1].random_on = 0;
    region_do(0, OP_READ_OWN, line_at('h4180));
    region_do(0, OP_READ_OWN, line_at('h4300));
    wait_idle("read-own in the new windows");
    error_case(0, OP_READ_OWN, addr_of(line_at('h4010)), ERR_WINDOW, "read-own in the old window");
    error_case(0, OP_READ_OWN, addr_of(line_at('h4301)), ERR_WINDOW, "read-own past window 1");
    flush_and_compare();
  endtask

  // Reset while traffic runs and an APB access is in flight; registers then read their reset
  // values and traffic runs again
  task automatic test_reset_apb_in_flight();
    bit apb_running;
    logic [APB_DATA_W-1:0] value;
    int unsigned accesses;
    start();
    enable_region(0);
    enable_region(1);
    noisy_knobs();
    host.pool = make_pool(64, 'h5400, 256);
    region[0].pool = host.pool;
    region[1].pool = make_pool(32, 'h5600, 256);
    host.issue_pct = 50;
    region[0].issue_pct = 50;
    region[1].issue_pct = 50;
    host.random_on = 1;
    region[0].random_on = 1;
    region[1].random_on = 1;
    u_apb.write(REG_IRQ_ENABLE, irq_bits());
    u_apb.write(REG_WALK_LIMIT, 32'd3);
    host.issue_raw(OP_NONE, addr_of(line_at('h5401)));

    note("software keeps writing and reading registers while the traffic runs");
    apb_running = 1;
    accesses = 0;
    fork
      begin
        while (apb_running) begin
          u_apb.write(REG_TIMEOUT, 32'd5000 + accesses);
          if (!apb_running) break;
          u_apb.read(REG_ERRLOG_INFO, value);
          if (!apb_running) break;
          u_apb.write(region_addr(1, RG_WIN1_LIMIT_LO), 32'hffff_ffc0);
          if (!apb_running) break;
          u_apb.read(region_addr(0, RG_DROP_STALE), value);
          accesses++;
        end
      end
    join_none
    tick(1500);
    while (!(apb_psel === 1'b1 && apb_pwrite === 1'b1)) tick();
    note($sformatf(
         "reset during an APB write to 0x%03h, %0d host and %0d region 0 requests outstanding",
         apb_paddr,
         host.outstanding,
         region[0].outstanding
         ));
    apb_running = 0;
    apply_reset(7);
    while (u_apb.busy) tick();
    if (!u_apb.aborted) fail("the APB access was not in flight at the reset (testbench)");
    wait_filter_clear();
    note($sformatf("%0d APB access rounds before the reset", accesses));
    check_reset_values("after a reset in mid-traffic");
    if (irq !== 1'b0) fail("irq_o high after reset");

    note("traffic again");
    enable_region(0);
    enable_region(1);
    tick(3000);
    quiet_knobs();
    flush_and_compare();
  endtask

  // An APB access and a host request in the first cycle after reset
  task automatic test_first_cycle_after_reset();
    cha_line_t line;
    logic [APB_DATA_W-1:0] data;
    bit slverr;
    longint unsigned released;
    longint unsigned pulses;
    longint unsigned region_pulses;
    start();
    quiet_knobs();
    line = fresh_line();

    note("reset with a host request held through it and an APB write ready for cycle 1");
    fork
      apply_reset(10);
      begin
        @(negedge rst_n);
        tick();
        host_do(OP_READ_SHARED, line);
        host.keep_through_reset = 1;
        @(posedge rst_n);
        released = cycle;
        u_apb.transfer(1, REG_TIMEOUT, 32'd777, data, slverr, '1, 1);
        if (slverr) fail("PSLVERR on a TIMEOUT write in the first cycle after reset");
        if (u_apb.aborted) fail("APB write in the first cycle after reset was dropped (testbench)");
      end
    join
    host.keep_through_reset = 0;
    note($sformatf(
         "APB write done %0d cycle after reset ended, setup phase in the first", cycle - released));
    u_apb.read_expect(REG_TIMEOUT, '1, 32'd777, "TIMEOUT written in the first cycle after reset");
    u_apb.read_expect(REG_ID, '1, ID_VALUE, "ID in the filter clear");

    // The window writes and the enable take about 25 cycles, which fit in the product clear only
    pulses = credit_pulses;
    region_pulses = region[0].credit_pulses;
    if (SF_SETS >= 64)
      note("enable during the filter clear: active at once, credits only after the clear");
    else
      note($sformatf("enable: the %0d-cycle filter clear is too short to enable inside it",
                     SF_SETS));
    enable_region_during_clear(0);
    u_apb.read_expect(region_addr(0, RG_STATE), 32'h33, {26'h0, 2'd1, 2'h0, REGION_ACTIVE},
                      "r0.STATE after the enable");
    if (SF_SETS >= 64 && u_monitor.since_reset >= SF_SETS)
      fail("the enable came after the filter clear (testbench)");
    if (SF_SETS >= 64 && credit_pulses != pulses) fail("credit pulse during the filter clear");
    wait_idle("host request held through reset");
    if (u_monitor.first_host_accept_edge <= SF_SETS)
      fail($sformatf(
           "host request taken at edge %0d after reset, inside the filter clear",
           u_monitor.first_host_accept_edge
           ));
    note($sformatf(
         "host request held from the first cycle taken at edge %0d (first allowed %0d)",
         u_monitor.first_host_accept_edge,
         SF_SETS + 1
         ));
    while (region[0].credit_pulses - region_pulses < REGION_CREDITS &&
           u_monitor.since_reset < SF_SETS + 1000)
      tick();
    if (region[0].credits != REGION_CREDITS)
      fail($sformatf("region 0 holds %0d credits after the clear", region[0].credits));
    region_do(0, OP_READ_OWN, fresh_line());
    wait_idle("region read-own");
    flush_and_compare();
  endtask

  // Enable without waiting for credits, for use while the filter clear runs
  task automatic enable_region_during_clear(int unsigned r);
    u_apb.set_window(r, 0, 1, '0, '1);
    region_epoch_expected[r] = (region_epoch_expected[r] + 1) % 4;
    u_monitor.set_region_active(r, 1);
    u_apb.write(region_addr(r, RG_CMD), CMD_ENABLE);
    ref_model.latch_windows(r);
  endtask
