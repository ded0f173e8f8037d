// Register block unit testbench

module cha_regs_tb;
  import cha_pkg::*;

  localparam int unsigned LOG_DEPTH = 16;
  localparam logic [11:0] REGION_BLOCK = 12'h100;
  localparam logic [11:0] REGION_STRIDE = 12'h040;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Register block ports
  logic                                                   apb_psel;
  logic                                                   apb_penable;
  logic                                                   apb_pwrite;
  logic              [  APB_ADDR_W-1:0]                   apb_paddr;
  logic              [  APB_DATA_W-1:0]                   apb_pwdata;
  logic              [APB_DATA_W/8-1:0]                   apb_pstrb;
  logic              [             2:0]                   apb_pprot;
  logic              [  APB_DATA_W-1:0]                   apb_prdata;
  logic                                                   apb_pready;
  logic                                                   apb_pslverr;
  logic                                                   irq;
  cha_region_state_e [ NUM_REGIONS-1:0]                   rcm_reg_state;
  cha_epoch_t        [ NUM_REGIONS-1:0]                   rcm_reg_epoch;
  logic              [ NUM_REGIONS-1:0]                   rcm_reg_quiesce_done;
  logic              [ NUM_REGIONS-1:0]                   rcm_reg_failed;
  logic              [ NUM_REGIONS-1:0]                   reg_rcm_quiesce;
  logic              [ NUM_REGIONS-1:0]                   reg_rcm_enable;
  cha_window_t       [ NUM_REGIONS-1:0][             1:0] reg_rcm_window;
  logic              [   TIMEOUT_W-1:0]                   reg_timeout;
  logic              [WALK_LIMIT_W-1:0]                   reg_walk_limit;
  logic              [ NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_stale_drop;
  logic              [ NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_isolated_drop;
  logic              [ NUM_REGIONS-1:0]                   ing_reg_credit_drop;
  logic              [ NUM_REGIONS-1:0][    CREDIT_W-1:0] ing_reg_credit_count;
  logic                                                   mem_reg_error;
  logic              [   ERR_LANES-1:0]                   err_valid;
  cha_err_rec_t      [   ERR_LANES-1:0]                   err_rec;

  cha_regs dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel_i             (apb_psel),
      .apb_penable_i          (apb_penable),
      .apb_pwrite_i           (apb_pwrite),
      .apb_paddr_i            (apb_paddr),
      .apb_pwdata_i           (apb_pwdata),
      .apb_pstrb_i            (apb_pstrb),
      .apb_pprot_i            (apb_pprot),
      .apb_prdata_o           (apb_prdata),
      .apb_pready_o           (apb_pready),
      .apb_pslverr_o          (apb_pslverr),
      .irq_o                  (irq),
      .rcm_reg_state_i        (rcm_reg_state),
      .rcm_reg_epoch_i        (rcm_reg_epoch),
      .rcm_reg_quiesce_done_i (rcm_reg_quiesce_done),
      .rcm_reg_failed_i       (rcm_reg_failed),
      .reg_rcm_quiesce_o      (reg_rcm_quiesce),
      .reg_rcm_enable_o       (reg_rcm_enable),
      .reg_rcm_window_o       (reg_rcm_window),
      .reg_timeout_o          (reg_timeout),
      .reg_walk_limit_o       (reg_walk_limit),
      .ing_reg_stale_drop_i   (ing_reg_stale_drop),
      .ing_reg_isolated_drop_i(ing_reg_isolated_drop),
      .ing_reg_credit_drop_i  (ing_reg_credit_drop),
      .ing_reg_credit_count_i (ing_reg_credit_count),
      .mem_reg_error_i        (mem_reg_error),
      .err_valid_i            (err_valid),
      .err_rec_i              (err_rec)
  );

  int errors = 0;
  int checks = 0;
  int quiesce_pulses[NUM_REGIONS];
  int enable_pulses [NUM_REGIONS];

  // Count command pulses
  always @(posedge clk) begin
    for (int region = 0; region < NUM_REGIONS; region++) begin
      if (reg_rcm_quiesce[region]) quiesce_pulses[region]++;
      if (reg_rcm_enable[region]) enable_pulses[region]++;
    end
  end

  function automatic logic [11:0] region_addr(int region, logic [11:0] offset);
    return REGION_BLOCK + REGION_STRIDE * 12'(region) + offset;
  endfunction

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", message);
    end
  endtask

  // One APB4 transfer, setup phase then access phase
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic error);
    @(posedge clk);
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    #2;
    check(apb_pready === 1'b1, "PREADY high in the access phase");
    rdata = apb_prdata;
    error = apb_pslverr;
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0, input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    logic error;
    apb_transfer(1'b1, addr, data, strb, unused, error);
    check(error === expect_error, $sformatf(
          "write 0x%03x PSLVERR %0b, expected %0b", addr, error, expect_error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic error;
    apb_transfer(1'b0, addr, '0, '0, data, error);
    check(error === expect_error, $sformatf(
          "read 0x%03x PSLVERR %0b, expected %0b", addr, error, expect_error));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    read_reg(addr, data);
    check(data === expected, $sformatf("%s reads 0x%08x, expected 0x%08x", name, data, expected));
  endtask

  // Drive error records for one cycle, with fields that tell the lane and tag apart
  function automatic cha_err_rec_t lane_record(cha_err_e code, int lane, int tag);
    cha_err_rec_t record;
    record.code   = code;
    record.port   = cha_port_t'(lane % NUM_PORTS);
    record.addr   = 48'h0000_1234_5600 + 48'(tag * 64 + lane);
    record.txn_id = 8'(tag * 8 + lane);
    return record;
  endfunction

  task automatic post_records(input logic [ERR_LANES-1:0] valid, input cha_err_e code,
                              input int tag);
    @(posedge clk);
    #1;
    err_valid = valid;
    for (int lane = 0; lane < ERR_LANES; lane++) err_rec[lane] = lane_record(code, lane, tag);
    @(posedge clk);
    #1;
    err_valid = '0;
  endtask

  // Read the head record and pop it
  task automatic expect_head(input cha_err_rec_t record, input string name);
    expect_reg(
        12'h034,
        32'h8000_0000 | (32'(record.txn_id) << 16) | (32'(record.port) << 4) | 32'(record.code), {
        name, " ERRLOG_INFO"});
    expect_reg(12'h038, record.addr[31:0], {name, " ERRLOG_ADDR_LO"});
    expect_reg(12'h03c, 32'(record.addr[47:32]), {name, " ERRLOG_ADDR_HI"});
    write_reg(12'h040, 32'h0);
  endtask

  task automatic drop_pulse(input bit stale, input int region, input int count);
    @(posedge clk);
    #1;
    if (stale) ing_reg_stale_drop[region] = DROP_COUNT_W'(count);
    else ing_reg_isolated_drop[region] = DROP_COUNT_W'(count);
    @(posedge clk);
    #1;
    ing_reg_stale_drop = '0;
    ing_reg_isolated_drop = '0;
  endtask

  task automatic pulse(ref logic [NUM_REGIONS-1:0] signal, input int region);
    @(posedge clk);
    #1;
    signal[region] = 1'b1;
    @(posedge clk);
    #1;
    signal[region] = 1'b0;
  endtask

  // Reset values
  task automatic test_reset_values();
    logic [31:0] config_value;
    $display("regs: reset values");
    expect_reg(12'h000, 32'h4348_0001, "ID");
    config_value = 32'(NUM_REGIONS) | (32'(NUM_TRACKERS) << 4) | (32'(NUM_VICTIMS) << 12);
    expect_reg(12'h004, config_value, "CONFIG");
    expect_reg(12'h010, 32'd4096, "TIMEOUT");
    expect_reg(12'h014, 32'(WALK_MAX), "WALK_LIMIT");
    expect_reg(12'h020, 32'h0, "IRQ_STATUS");
    expect_reg(12'h024, 32'h0, "IRQ_ENABLE");
    expect_reg(12'h030, 32'h0, "ERRLOG_STATUS");
    expect_reg(12'h034, 32'h0, "ERRLOG_INFO");
    expect_reg(12'h044, 32'h0, "DROP_UNEXPECTED");
    check(reg_timeout == TIMEOUT_W'(4096), "timeout output at reset");
    check(reg_walk_limit == WALK_LIMIT_W'(WALK_MAX), "walk limit output at reset");
    check(irq === 1'b0, "irq low at reset");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      expect_reg(region_addr(region, 12'h00), 32'h0, "STATE");
      for (logic [11:0] offset = 12'h08; offset <= 12'h28; offset += 12'h4) begin
        expect_reg(region_addr(region, offset), 32'h0, "window register");
      end
      expect_reg(region_addr(region, 12'h2c), 32'(REGION_CREDITS), "CREDITS");
      expect_reg(region_addr(region, 12'h30), 32'h0, "DROP_STALE");
      expect_reg(region_addr(region, 12'h34), 32'h0, "DROP_ISOLATED");
      expect_reg(region_addr(region, 12'h38), 32'h0, "DROP_CREDIT");
      expect_reg(region_addr(region, 12'h3c), 32'h0, "CREDIT_COUNT");
    end
    check(reg_rcm_window == '0, "window outputs at reset");
  endtask

  // Read-write registers and byte strobes
  task automatic test_read_write();
    $display("regs: read-write registers");
    write_reg(12'h010, 32'hffff_ffff);
    expect_reg(12'h010, 32'h00ff_ffff, "TIMEOUT masked to 24 bits");
    write_reg(12'h010, 32'h0012_3456);
    expect_reg(12'h010, 32'h0012_3456, "TIMEOUT");
    check(reg_timeout == 24'h12_3456, "timeout output");
    write_reg(12'h010, 32'h00ab_cdef, 1'b0, 4'b0010);
    expect_reg(12'h010, 32'h0012_cd56, "TIMEOUT after a byte 1 write");
    write_reg(12'h014, 32'hffff_ffff);
    expect_reg(12'h014, 32'((1 << WALK_LIMIT_W) - 1), "WALK_LIMIT masked");
    write_reg(12'h014, 32'h1);
    expect_reg(12'h014, 32'h1, "WALK_LIMIT");
    check(reg_walk_limit == WALK_LIMIT_W'(1), "walk limit output");
    write_reg(12'h024, 32'hffff_ffff);
    expect_reg(12'h024, irq_bits_mask(), "IRQ_ENABLE holds the defined bits only");
    write_reg(12'h024, 32'h0);
  endtask

  function automatic logic [31:0] irq_bits_mask();
    logic [31:0] mask;
    mask = 32'h0007_0000;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      mask |= 32'h111 << region;
    end
    return mask;
  endfunction

  // Windows are line addresses, latched by the region at enable
  task automatic test_windows();
    $display("regs: windows");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      logic [47:0] base0;
      logic [47:0] limit0;
      logic [47:0] base1;
      logic [47:0] limit1;
      base0  = 48'h1234_5678_9abf + 48'(region) * 48'h1000;
      limit0 = 48'hfedc_ba98_7654 - 48'(region);
      base1  = 48'h0000_0000_0040 * 48'(region + 1);
      limit1 = 48'h8000_0000_0000 + 48'(region);
      write_reg(region_addr(region, 12'h08), base0[31:0]);
      write_reg(region_addr(region, 12'h0c), {16'hffff, base0[47:32]});
      write_reg(region_addr(region, 12'h10), limit0[31:0]);
      write_reg(region_addr(region, 12'h14), {16'h0000, limit0[47:32]});
      write_reg(region_addr(region, 12'h18), base1[31:0]);
      write_reg(region_addr(region, 12'h1c), {16'h0000, base1[47:32]});
      write_reg(region_addr(region, 12'h20), limit1[31:0]);
      write_reg(region_addr(region, 12'h24), {16'h0000, limit1[47:32]});
      write_reg(region_addr(region, 12'h28), 32'(region % 4));
      expect_reg(region_addr(region, 12'h08), {base0[31:6], 6'h0}, "WIN0_BASE_LO");
      expect_reg(region_addr(region, 12'h0c), {16'h0, base0[47:32]}, "WIN0_BASE_HI");
      expect_reg(region_addr(region, 12'h10), {limit0[31:6], 6'h0}, "WIN0_LIMIT_LO");
      expect_reg(region_addr(region, 12'h14), {16'h0, limit0[47:32]}, "WIN0_LIMIT_HI");
      expect_reg(region_addr(region, 12'h18), {base1[31:6], 6'h0}, "WIN1_BASE_LO");
      expect_reg(region_addr(region, 12'h1c), {16'h0, base1[47:32]}, "WIN1_BASE_HI");
      expect_reg(region_addr(region, 12'h20), {limit1[31:6], 6'h0}, "WIN1_LIMIT_LO");
      expect_reg(region_addr(region, 12'h24), {16'h0, limit1[47:32]}, "WIN1_LIMIT_HI");
      expect_reg(region_addr(region, 12'h28), 32'(region % 4), "WIN_ENABLE");
      check(reg_rcm_window[region][0].base == base0[47:6], "window 0 base output");
      check(reg_rcm_window[region][0].limit == limit0[47:6], "window 0 limit output");
      check(reg_rcm_window[region][1].base == base1[47:6], "window 1 base output");
      check(reg_rcm_window[region][1].limit == limit1[47:6], "window 1 limit output");
      check(reg_rcm_window[region][0].enable == region[0], "window 0 enable output");
      check(reg_rcm_window[region][1].enable == region[1], "window 1 enable output");
    end
  endtask

  // Commands pulse for one cycle
  task automatic test_commands();
    $display("regs: commands");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      int quiesce_before[NUM_REGIONS];
      int enable_before [NUM_REGIONS];
      quiesce_before = quiesce_pulses;
      enable_before  = enable_pulses;
      write_reg(region_addr(region, 12'h04), 32'h2);
      repeat (2) @(posedge clk);
      for (int other = 0; other < NUM_REGIONS; other++) begin
        check(enable_pulses[other] == enable_before[other] + int'(other == region),
              "enable pulses once, for its own region");
        check(quiesce_pulses[other] == quiesce_before[other], "no quiesce pulse on enable");
      end
      write_reg(region_addr(region, 12'h04), 32'h1);
      repeat (2) @(posedge clk);
      for (int other = 0; other < NUM_REGIONS; other++) begin
        check(quiesce_pulses[other] == quiesce_before[other] + int'(other == region),
              "quiesce pulses once, for its own region");
      end
      expect_reg(region_addr(region, 12'h04), 32'h0, "CMD reads zero");
      quiesce_before = quiesce_pulses;
      enable_before  = enable_pulses;
      write_reg(region_addr(region, 12'h04), 32'h3, 1'b1);
      write_reg(region_addr(region, 12'h04), 32'h3, 1'b0, 4'b1110);
      repeat (2) @(posedge clk);
      check(quiesce_pulses == quiesce_before && enable_pulses == enable_before,
            "a refused command or one without PSTRB[0] pulses nothing");
    end
  endtask

  // Error responses
  task automatic test_slave_errors();
    logic [31:0] data;
    $display("regs: PSLVERR");
    read_reg(12'h008, data, 1'b1);
    read_reg(12'h048, data, 1'b1);
    read_reg(12'h0fc, data, 1'b1);
    read_reg(12'h011, data, 1'b1);
    read_reg(REGION_BLOCK + REGION_STRIDE * 12'(NUM_REGIONS), data, 1'b1);
    read_reg(region_addr(0, 12'h3a), data, 1'b1);
    read_reg(12'hffc, data, 1'b1);
    write_reg(12'h000, 32'h0, 1'b1);
    write_reg(12'h004, 32'h0, 1'b1);
    write_reg(12'h030, 32'h0, 1'b1);
    write_reg(12'h034, 32'h0, 1'b1);
    write_reg(12'h038, 32'h0, 1'b1);
    write_reg(12'h03c, 32'h0, 1'b1);
    write_reg(12'h044, 32'h0, 1'b1);
    write_reg(12'h00c, 32'h0, 1'b1);
    write_reg(region_addr(1, 12'h00), 32'h0, 1'b1);
    write_reg(region_addr(1, 12'h2c), 32'h0, 1'b1);
    write_reg(region_addr(1, 12'h30), 32'h0, 1'b1);
    write_reg(region_addr(1, 12'h34), 32'h0, 1'b1);
    write_reg(region_addr(1, 12'h38), 32'h0, 1'b1);
    write_reg(region_addr(1, 12'h3c), 32'h0, 1'b1);
    expect_reg(12'h000, 32'h4348_0001, "ID after a refused write");
    expect_reg(region_addr(1, 12'h2c), 32'(REGION_CREDITS), "CREDITS after a refused write");
    read_reg(12'h040, data);
    check(data == 32'h0, "ERRLOG_POP reads zero");
  endtask

  // Region state and epoch
  task automatic test_state();
    $display("regs: region state");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      rcm_reg_state[region] = cha_region_state_e'(2'(region + 1));
      rcm_reg_epoch[region] = cha_epoch_t'(3 - region);
    end
    for (int region = 0; region < NUM_REGIONS; region++) begin
      expect_reg(region_addr(region, 12'h00), (32'(3 - region) << 4) | 32'((region + 1) % 4),
                 "STATE");
    end
    for (int region = 0; region < NUM_REGIONS; region++) begin
      rcm_reg_state[region] = REGION_ISOLATED;
      rcm_reg_epoch[region] = '0;
    end
  endtask

  // Interrupt status, enable and clear
  task automatic test_interrupts();
    logic [31:0] expected;
    $display("regs: interrupts");
    pulse(rcm_reg_failed, NUM_REGIONS - 1);
    expected = 32'h10 << (NUM_REGIONS - 1);
    expect_reg(12'h020, expected, "IRQ_STATUS after a failure");
    check(irq === 1'b0, "irq stays low while disabled");
    write_reg(12'h024, expected);
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "irq high once enabled");
    write_reg(12'h020, 32'h0);
    expect_reg(12'h020, expected, "writing zero clears nothing");
    write_reg(12'h020, expected);
    expect_reg(12'h020, 32'h0, "IRQ_STATUS cleared");
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq low after the clear");

    // Quiesce done while isolated, scrub done while failed
    rcm_reg_state[0] = REGION_ISOLATED;
    pulse(rcm_reg_quiesce_done, 0);
    rcm_reg_state[0] = REGION_FAILED;
    pulse(rcm_reg_quiesce_done, 0);
    rcm_reg_state[0] = REGION_ISOLATED;
    @(posedge clk);
    #1;
    mem_reg_error = 1'b1;
    @(posedge clk);
    #1;
    mem_reg_error = 1'b0;
    expect_reg(12'h020, 32'h0004_0101, "quiesce, scrub and memory error bits");
    write_reg(12'h024, 32'h0000_0100);
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "irq from scrub done");
    write_reg(12'h020, 32'h0000_0100);
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq low after the scrub bit clears");
    write_reg(12'h020, 32'hffff_ffff);
    expect_reg(12'h020, 32'h0, "IRQ_STATUS all cleared");

    // Interrupt within two cycles of an enabled event
    write_reg(12'h024, 32'h0000_0010);
    pulse(rcm_reg_failed, 0);
    @(posedge clk);
    #1;
    check(irq === 1'b1, "irq high within two cycles of the event");
    write_reg(12'h020, 32'h0000_0010);
    write_reg(12'h024, 32'h0);
  endtask

  // Error log FIFO, head fields, pop and overflow
  task automatic test_error_log();
    logic [31:0] data;
    int expected_count;
    $display("regs: error log");
    post_records(ERR_LANES'(5'b10101), ERR_WINDOW, 1);
    repeat (2) @(posedge clk);
    expect_reg(12'h030, 32'h3, "ERRLOG_STATUS after three records");
    expect_reg(12'h020, 32'h0001_0000, "error logged status");
    for (int index = 0; index < 3; index++) begin
      int source;
      source = index * 2;
      expect_reg(12'h034,
                 32'h8000_0000 | (32'(8 + source) << 16)
                 | (32'(source % NUM_PORTS) << 4) | 32'(ERR_WINDOW),
                 "ERRLOG_INFO");
      expect_reg(12'h038, 32'h1234_5600 + 32'(64 + source), "ERRLOG_ADDR_LO");
      expect_reg(12'h03c, 32'h0000_0000, "ERRLOG_ADDR_HI");
      write_reg(12'h040, 32'h0);
    end
    expect_reg(12'h030, 32'h0, "ERRLOG_STATUS empty");
    expect_reg(12'h034, 32'h0, "ERRLOG_INFO invalid when empty");
    write_reg(12'h040, 32'h0);
    expect_reg(12'h030, 32'h0, "pop of an empty log is harmless");

    // Fill past the depth
    expected_count = 0;
    for (int cycle = 0; cycle < 4; cycle++) begin
      post_records('1, ERR_OPCODE, cycle + 2);
      expected_count += ERR_LANES;
    end
    repeat (2) @(posedge clk);
    expect_reg(12'h030, (32'(expected_count - LOG_DEPTH) << 16) | 32'(LOG_DEPTH),
               "ERRLOG_STATUS full with overflow");
    read_reg(12'h020, data);
    check(data[17] === 1'b1, "log overflow status");
    expect_reg(12'h034, 32'h8000_0000 | (32'(16) << 16) | 32'(ERR_OPCODE),
               "oldest record kept at the head");
    for (int index = 0; index < LOG_DEPTH; index++) begin
      write_reg(12'h040, 32'h0);
    end
    expect_reg(12'h030, (32'(expected_count - LOG_DEPTH) << 16), "overflow count stays");
    write_reg(12'h020, 32'hffff_ffff);
  endtask

  // Every lane at once keeps the first records in lane order and counts the rest
  task automatic test_log_lanes();
    logic [31:0] status;
    int overflow_before;
    int lost;
    $display("regs: error log lanes");
    read_reg(12'h030, status);
    overflow_before = int'(status[31:16]);
    post_records('1, ERR_STALE_EPOCH, 20);
    repeat (2) @(posedge clk);
    lost = (ERR_LANES > LOG_DEPTH) ? ERR_LANES - LOG_DEPTH : 0;
    expect_reg(12'h030, (32'(overflow_before + lost) << 16) | 32'(ERR_LANES - lost),
               "ERRLOG_STATUS after every lane at once");
    for (int lane = 0; lane < ERR_LANES - lost; lane++) begin
      expect_head(lane_record(ERR_STALE_EPOCH, lane, 20), $sformatf("lane %0d", lane));
    end
    expect_reg(12'h030, 32'(overflow_before + lost) << 16, "log empty after the lanes");

    // Two places left: lanes 3 and 7 are kept, 9 and the timeouts are lost
    for (int index = 0; index < LOG_DEPTH - 2; index++) post_records(ERR_LANES'(1), ERR_OPCODE, 21);
    post_records(
        (ERR_LANES'(1) << 3) | (ERR_LANES'(1) << 7) | (ERR_LANES'(1) << 9)
                 | (ERR_LANES'(1) << ERR_LANE_TIMEOUT),
        ERR_WINDOW, 22);
    repeat (2) @(posedge clk);
    expect_reg(12'h030, (32'(overflow_before + lost + 2) << 16) | 32'(LOG_DEPTH),
               "two kept and two lost");
    for (int index = 0; index < LOG_DEPTH - 2; index++) begin
      expect_head(lane_record(ERR_OPCODE, 0, 21), "filler");
    end
    expect_head(lane_record(ERR_WINDOW, 3, 22), "lane 3");
    expect_head(lane_record(ERR_WINDOW, 7, 22), "lane 7");
    expect_reg(12'h030, 32'(overflow_before + lost + 2) << 16, "log empty again");

    // A pop in the cycle records arrive at a full log makes room for one
    for (int index = 0; index < LOG_DEPTH; index++) post_records(ERR_LANES'(1), ERR_OPCODE, 23);
    fork
      write_reg(12'h040, 32'h0);
      begin
        // The record is stored at the same clock edge as the pop takes effect
        post_records(ERR_LANES'(2), ERR_INSTANCE, 24);
      end
    join
    repeat (2) @(posedge clk);
    read_reg(12'h030, status);
    check(status[7:0] == 8'(LOG_DEPTH), "log full again after a pop and a record");
    for (int index = 0; index < LOG_DEPTH - 1; index++) begin
      expect_head(lane_record(ERR_OPCODE, 0, 23), "full log");
    end
    read_reg(12'h030, status);
    check(status[31:16] == 16'(overflow_before + lost + 2), $sformatf(
          "no record lost across a pop (overflow %0d)", status[31:16]));
    expect_head(lane_record(ERR_INSTANCE, 1, 24), "record taken beside a pop");
    write_reg(12'h020, 32'hffff_ffff);
  endtask

  // Drop counters add every drop of a cycle
  task automatic test_counters();
    $display("regs: drop counters");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      repeat (region + 1) drop_pulse(1'b1, region, 1);
      repeat (2 * region + 3) drop_pulse(1'b0, region, 1);
      drop_pulse(1'b1, region, 3);
      drop_pulse(1'b0, region, 2);
    end
    @(posedge clk);
    #1;
    for (int region = 0; region < NUM_REGIONS; region++) ing_reg_stale_drop[region] = 2'd1;
    @(posedge clk);
    #1;
    ing_reg_stale_drop = '0;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      expect_reg(region_addr(region, 12'h30), 32'(region + 5), "DROP_STALE");
      expect_reg(region_addr(region, 12'h34), 32'(2 * region + 5), "DROP_ISOLATED");
    end

    // A flood of three drops a cycle for 1,000 cycles
    @(posedge clk);
    #1;
    ing_reg_stale_drop[0] = 2'd3;
    repeat (1000) @(posedge clk);
    #1;
    ing_reg_stale_drop = '0;
    expect_reg(region_addr(0, 12'h30), 32'(5 + 3000), "DROP_STALE after a flood");

    post_records('1, ERR_UNEXP_DATA, 9);
    post_records(ERR_LANES'(3), ERR_UNEXP_RSP, 10);
    post_records('1, ERR_TIMEOUT, 11);
    repeat (2) @(posedge clk);
    expect_reg(12'h044, 32'(ERR_LANES + 2), "DROP_UNEXPECTED");
  endtask

  // Credit drops add one a cycle, and the credit count reads through
  task automatic test_credit_registers();
    $display("regs: credit drops and credit count");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      repeat (3 * region + 2) begin
        @(posedge clk);
        #1;
        ing_reg_credit_drop[region] = 1'b1;
        @(posedge clk);
        #1;
        ing_reg_credit_drop = '0;
      end
    end
    @(posedge clk);
    #1;
    ing_reg_credit_drop = '1;
    repeat (500) @(posedge clk);
    #1;
    ing_reg_credit_drop = '0;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      expect_reg(region_addr(region, 12'h38), 32'(3 * region + 2 + 500), "DROP_CREDIT");
      expect_reg(region_addr(region, 12'h30), 32'(region + 5 + ((region == 0) ? 3000 : 0)),
                 "DROP_STALE unchanged by credit drops");
    end
    for (int region = 0; region < NUM_REGIONS; region++) begin
      ing_reg_credit_count[region] = CREDIT_W'((region + 1) % (REGION_CREDITS + 1));
    end
    for (int region = 0; region < NUM_REGIONS; region++) begin
      expect_reg(region_addr(region, 12'h3c), 32'((region + 1) % (REGION_CREDITS + 1)),
                 "CREDIT_COUNT");
    end
    ing_reg_credit_count = '1;
    expect_reg(region_addr(1, 12'h3c), 32'((1 << CREDIT_W) - 1), "CREDIT_COUNT all ones");
    ing_reg_credit_count = '0;
  endtask

  // Main sequence
  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    rcm_reg_state = '{default: REGION_ISOLATED};
    rcm_reg_epoch = '0;
    rcm_reg_quiesce_done = '0;
    rcm_reg_failed = '0;
    ing_reg_stale_drop = '0;
    ing_reg_isolated_drop = '0;
    ing_reg_credit_drop = '0;
    ing_reg_credit_count = '0;
    mem_reg_error = 1'b0;
    err_valid = '0;
    err_rec = '0;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      quiesce_pulses[region] = 0;
      enable_pulses[region]  = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_reset_values();
    test_read_write();
    test_windows();
    test_commands();
    test_slave_errors();
    test_state();
    test_interrupts();
    test_error_log();
    test_log_lanes();
    test_counters();
    test_credit_registers();

    if (errors == 0) begin
      $display("TEST cha_regs_tb PASSED (%0d checks)", checks);
    end else begin
      $display("TEST cha_regs_tb FAILED (%0d of %0d checks)", errors, checks);
      $fatal(1, "register test failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (20000) @(posedge clk);
    $fatal(1, "TEST cha_regs_tb FAILED: watchdog");
  end

endmodule
