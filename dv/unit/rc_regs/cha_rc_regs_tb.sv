// Region cache register unit testbench

module cha_rc_regs_tb;
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_unit_pkg::*;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Register block ports
  logic                                               apb_psel;
  logic                                               apb_penable;
  logic                                               apb_pwrite;
  logic            [  APB_ADDR_W-1:0]                 apb_paddr;
  logic            [  APB_DATA_W-1:0]                 apb_pwdata;
  logic            [APB_DATA_W/8-1:0]                 apb_pstrb;
  logic            [  APB_DATA_W-1:0]                 apb_prdata;
  logic                                               apb_pready;
  logic                                               apb_pslverr;
  logic                                               irq;
  logic                                               fab_enable;
  logic                                               port_ready;
  logic                                               reset_hold;
  logic                                               fab_in_reset;
  logic            [   RC_REQS_W-1:0]                 reqs;
  logic                                               timeout_tick;
  logic            [    RC_HOMES-1:0]                 regs_home_abort;
  logic            [    RC_HOMES-1:0]                 home_abort;
  logic            [    RC_HOMES-1:0]                 abort_busy;
  logic            [    RC_HOMES-1:0]                 err_lost;
  logic            [    RC_HOMES-1:0][   EPOCH_W-1:0] epoch;
  logic            [    RC_HOMES-1:0][RC_LINES_W-1:0] lines_valid;
  cha_rc_events_t                                     pipe_events;
  cha_rc_events_t                                     wb_events;
  logic            [RC_ERR_LANES-1:0]                 err_valid;
  cha_rc_err_rec_t [RC_ERR_LANES-1:0]                 err_rec;

  cha_rc_regs dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel_i             (apb_psel),
      .apb_penable_i          (apb_penable),
      .apb_pwrite_i           (apb_pwrite),
      .apb_paddr_i            (apb_paddr),
      .apb_pwdata_i           (apb_pwdata),
      .apb_pstrb_i            (apb_pstrb),
      .apb_pprot_i            (3'b000),
      .apb_prdata_o           (apb_prdata),
      .apb_pready_o           (apb_pready),
      .apb_pslverr_o          (apb_pslverr),
      .irq_o                  (irq),
      .regs_cdc_fab_enable_o  (fab_enable),
      .cdc_regs_port_ready_i  (port_ready),
      .cdc_regs_reset_hold_i  (reset_hold),
      .cdc_regs_fab_in_reset_i(fab_in_reset),
      .cdc_regs_reqs_i        (reqs),
      .regs_all_timeout_tick_o(timeout_tick),
      .regs_home_abort_o      (regs_home_abort),
      .home_abort_i           (home_abort),
      .pipe_regs_abort_busy_i (abort_busy),
      .home_regs_epoch_i      (epoch),
      .pipe_regs_lines_valid_i(lines_valid),
      .pipe_regs_events_i     (pipe_events),
      .wb_regs_events_i       (wb_events),
      .err_valid_i            (err_valid),
      .err_rec_i              (err_rec),
      .home_regs_err_lost_i   (err_lost)
  );

  // Count abort pulses and ticks
  int abort_pulses[RC_HOMES];
  int ticks = 0;

  always @(posedge clk) begin
    for (int home = 0; home < RC_HOMES; home++) if (regs_home_abort[home]) abort_pulses[home]++;
    if (timeout_tick) ticks++;
  end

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

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected, input string name,
                            input bit expect_error = 1'b0);
    logic [31:0] data;
    logic error;
    apb_transfer(1'b0, addr, '0, '0, data, error);
    check(error === expect_error, $sformatf(
          "read %s PSLVERR %0b, expected %0b", name, error, expect_error));
    check(data === expected, $sformatf("%s reads 0x%08x, expected 0x%08x", name, data, expected));
  endtask

  function automatic cha_rc_err_rec_t lane_record(int lane, int number);
    cha_rc_err_rec_t record;
    record.code = cha_rc_err_e'(1 + (lane + number) % 7);
    record.home = cha_rc_home_t'(lane % RC_HOMES);
    record.line = cha_line_t'(42'h3_5a5a_1234_5 + 42'(number * 16 + lane));
    record.id   = 8'(number * 8 + lane);
    return record;
  endfunction

  task automatic post_records(input logic [RC_ERR_LANES-1:0] valid, input int number,
                              inout cha_rc_err_rec_t expected[$]);
    @(posedge clk);
    #1;
    err_valid = valid;
    for (int lane = 0; lane < RC_ERR_LANES; lane++) begin
      err_rec[lane] = lane_record(lane, number);
      if (valid[lane]) expected.push_back(err_rec[lane]);
    end
    @(posedge clk);
    #1;
    err_valid = '0;
  endtask

  function automatic logic [31:0] info_of(cha_rc_err_rec_t record);
    logic [31:0] info;
    info = '0;
    info[31] = 1'b1;
    info[27:24] = record.code;
    info[17:16] = 2'(record.home);
    info[7:0] = record.id;
    return info;
  endfunction

  task automatic pulse_events(input cha_rc_events_t pipe, input cha_rc_events_t wb);
    @(posedge clk);
    #1;
    pipe_events = pipe;
    wb_events   = wb;
    @(posedge clk);
    #1;
    pipe_events = '0;
    wb_events   = '0;
  endtask

  initial begin
    logic [31:0] irq_all;
    cha_rc_err_rec_t expected[$];
    cha_rc_events_t events;
    int ticks_before;

    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    port_ready = 1'b0;
    reset_hold = 1'b1;
    fab_in_reset = 1'b0;
    reqs = '0;
    home_abort = '0;
    abort_busy = '0;
    err_lost = '0;
    epoch = '0;
    lines_valid = '0;
    pipe_events = '0;
    wb_events = '0;
    err_valid = '0;
    err_rec = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    irq_all = 32'h0000_0007 | (((32'd1 << RC_HOMES) - 1) << 4);

    $display("rc regs: reset values");
    expect_reg(RC_REG_FAB_CTRL, 32'h0, "FAB_CTRL");
    expect_reg(RC_REG_FAB_STATUS, 32'h2, "FAB_STATUS");
    expect_reg(RC_REG_MISS_TIMEOUT, 32'h0001_0000, "MISS_TIMEOUT");
    expect_reg(RC_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_reg(RC_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_reg(RC_REG_ERRLOG_INFO, 32'h0, "ERRLOG_INFO");
    expect_reg(RC_REG_ERRLOG_STATUS, 32'h0, "ERRLOG_STATUS");
    for (int index = 0; index < RC_COUNTERS; index++) begin
      expect_reg(RC_REG_COUNTER + 12'(4 * index), 32'h0, $sformatf("COUNTER %0d", index));
    end
    check(!fab_enable && !irq, "port disabled and interrupt low after reset");

    $display("rc regs: fabric control and status");
    write_reg(RC_REG_FAB_CTRL, 32'h1, 1'b0, 4'h2);
    check(!fab_enable, "FAB_CTRL write without PSTRB[0] leaves the port disabled");
    write_reg(RC_REG_FAB_CTRL, 32'hffff_ffff);
    check(fab_enable, "FAB_CTRL ENABLE drives the crossing");
    expect_reg(RC_REG_FAB_CTRL, 32'h1, "FAB_CTRL");
    port_ready = 1'b1;
    reset_hold = 1'b0;
    fab_in_reset = 1'b1;
    reqs = RC_REQS_W'(RC_TAGS);
    expect_reg(RC_REG_FAB_STATUS, 32'h5 | (32'(RC_TAGS) << 8), "FAB_STATUS");
    write_reg(RC_REG_FAB_STATUS, 32'h0, 1'b1);

    $display("rc regs: miss timeout and tick");
    write_reg(RC_REG_MISS_TIMEOUT, 32'hffff_ff0a, 1'b0, 4'h1);
    expect_reg(RC_REG_MISS_TIMEOUT, 32'h0001_000a, "MISS_TIMEOUT after a byte write");
    write_reg(RC_REG_MISS_TIMEOUT, 32'h0000_000a);
    repeat (12) @(posedge clk);
    ticks_before = ticks;
    repeat (200) @(posedge clk);
    check(ticks - ticks_before == 20, $sformatf(
          "%0d ticks in 200 cycles at MISS_TIMEOUT 10", ticks - ticks_before));
    write_reg(RC_REG_MISS_TIMEOUT, 32'h0);
    ticks_before = ticks;
    repeat (100) @(posedge clk);
    check(ticks == ticks_before, "no tick while MISS_TIMEOUT is 0");
    write_reg(RC_REG_MISS_TIMEOUT, 32'h0001_0000);

    $display("rc regs: home abort and status");
    write_reg(RC_REG_HOME_CMD, 32'h1, 1'b0, 4'he);
    repeat (2) @(posedge clk);
    check(abort_pulses[0] == 0, "HOME_CMD without PSTRB[0] aborts nothing");
    write_reg(RC_REG_HOME_CMD, 32'(1 << (RC_HOMES - 1)));
    repeat (2) @(posedge clk);
    check(abort_pulses[RC_HOMES-1] == 1, "HOME_CMD aborts the home of its bit");
    expect_reg(RC_REG_HOME_CMD, 32'h0, "HOME_CMD reads 0");
    for (int home = 0; home < RC_HOMES; home++) epoch[home] = EPOCH_W'(home + 1);
    @(posedge clk);
    #1 home_abort = RC_HOMES'(1);
    @(posedge clk);
    #1 home_abort = '0;
    abort_busy = RC_HOMES'(1);
    begin
      logic [31:0] status;
      status = 32'h1;
      for (int home = 0; home < RC_HOMES; home++) status[8+2*home+:2] = 2'(home + 1);
      expect_reg(RC_REG_HOME_STATUS, status, "HOME_STATUS while home 0 aborts");
      expect_reg(RC_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS while home 0 aborts");
      @(posedge clk);
      #1 abort_busy = '0;
      status[0] = 1'b0;
      expect_reg(RC_REG_HOME_STATUS, status, "HOME_STATUS after the abort");
    end
    write_reg(RC_REG_HOME_STATUS, 32'h0, 1'b1);

    $display("rc regs: interrupts");
    expect_reg(RC_REG_IRQ_STATUS, 32'h10, "IRQ_STATUS abort done of home 0");
    check(!irq, "interrupt low while disabled");
    write_reg(RC_REG_IRQ_ENABLE, 32'hffff_ffff);
    expect_reg(RC_REG_IRQ_ENABLE, irq_all, "IRQ_ENABLE holds the defined bits only");
    check(irq, "interrupt high with an enabled status bit");
    write_reg(RC_REG_IRQ_STATUS, 32'h10, 1'b0, 4'h2);
    expect_reg(RC_REG_IRQ_STATUS, 32'h10, "IRQ_STATUS after a clear without its byte");
    write_reg(RC_REG_IRQ_STATUS, 32'h10);
    expect_reg(RC_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clear");
    repeat (2) @(posedge clk);
    check(!irq, "interrupt low after the clear");
    events = '0;
    events.timeouts = 3'd2;
    pulse_events(events, '0);
    repeat (2) @(posedge clk);
    expect_reg(RC_REG_IRQ_STATUS, 32'h4, "IRQ_STATUS timeout");
    write_reg(RC_REG_IRQ_STATUS, 32'h4);
    write_reg(RC_REG_IRQ_ENABLE, 32'h0);

    $display("rc regs: counters");
    write_reg(RC_REG_COUNTER_CLEAR, 32'h1);
    for (int round = 0; round < 3; round++) begin
      cha_rc_events_t pipe;
      cha_rc_events_t wb;
      pipe = '0;
      wb = '0;
      pipe.hit = 1'b1;
      pipe.miss = 1'b1;
      pipe.recall = 1'b1;
      pipe.recall_data = (round != 0);
      wb.writebacks = 3'd2;
      wb.evicts = 3'd1;
      pipe.error_answers = 3'd3;
      pipe.timeouts = 3'd1;
      wb.timeouts = 3'd4;
      pulse_events(pipe, wb);
    end
    repeat (2) @(posedge clk);
    expect_reg(RC_REG_COUNTER + 12'h00, 32'd3, "hits");
    expect_reg(RC_REG_COUNTER + 12'h04, 32'd3, "misses");
    expect_reg(RC_REG_COUNTER + 12'h08, 32'd3, "recalls");
    expect_reg(RC_REG_COUNTER + 12'h0c, 32'd2, "recall data answers");
    expect_reg(RC_REG_COUNTER + 12'h10, 32'd6, "writebacks");
    expect_reg(RC_REG_COUNTER + 12'h14, 32'd3, "evicts");
    expect_reg(RC_REG_COUNTER + 12'h18, 32'd9, "error answers");
    expect_reg(RC_REG_COUNTER + 12'h1c, 32'd15, "timeouts");
    write_reg(RC_REG_COUNTER + 12'h00, 32'h0, 1'b1);
    expect_reg(RC_REG_COUNTER_CLEAR, 32'h0, "COUNTER_CLEAR reads 0");
    write_reg(RC_REG_COUNTER_CLEAR, 32'h1, 1'b0, 4'h2);
    expect_reg(RC_REG_COUNTER + 12'h00, 32'd3, "hits after a clear without PSTRB[0]");
    write_reg(RC_REG_COUNTER_CLEAR, 32'h1);
    expect_reg(RC_REG_COUNTER + 12'h1c, 32'd0, "timeouts after the clear");
    write_reg(RC_REG_IRQ_STATUS, 32'hff);

    $display("rc regs: lines valid");
    for (int home = 0; home < RC_HOMES; home++) begin
      lines_valid[home] = RC_LINES_W'(RC_HOME_LINES - home);
    end
    for (int home = 0; home < RC_HOMES; home++) begin
      expect_reg(RC_REG_LINES_VALID + 12'(4 * home), 32'(RC_HOME_LINES - home), $sformatf(
                 "LINES_VALID %0d", home));
    end

    $display("rc regs: PSLVERR and unmapped offsets");
    expect_reg(RC_REG_LINES_VALID + 12'(4 * RC_HOMES), 32'h0, "LINES_VALID past the homes", 1'b1);
    expect_reg(12'h01c, 32'h0, "offset 0x01c", 1'b1);
    expect_reg(12'h002, 32'h0, "offset 0x002", 1'b1);
    expect_reg(12'h0a4, 32'h0, "offset 0x0a4", 1'b1);
    expect_reg(12'hffc, 32'h0, "offset 0xffc", 1'b1);
    write_reg(12'h054, 32'h0, 1'b1);
    write_reg(RC_REG_ERRLOG_INFO, 32'h0, 1'b1);
    write_reg(RC_REG_LINES_VALID, 32'h0, 1'b1);
    expect_reg(RC_REG_LINES_VALID, 32'(RC_HOME_LINES), "LINES_VALID 0 after a refused write");
    expect_reg(RC_REG_ERRLOG_POP, 32'h0, "ERRLOG_POP reads 0");

    $display("rc regs: error log");
    post_records(RC_ERR_LANES'(5), 1, expected);
    for (int round = 2; expected.size() <= RC_LOG_DEPTH; round++) begin
      post_records({RC_ERR_LANES{1'b1}}, round, expected);
    end
    repeat (2) @(posedge clk);
    check(expected.size() > RC_LOG_DEPTH, "more records than the log holds");
    expect_reg(RC_REG_ERRLOG_STATUS,
               32'(RC_LOG_DEPTH) | (32'(expected.size() - RC_LOG_DEPTH) << 16),
               "ERRLOG_STATUS full with records lost");
    expect_reg(RC_REG_IRQ_STATUS, 32'h3, "IRQ_STATUS record and record lost");
    for (int index = 0; index < RC_LOG_DEPTH; index++) begin
      logic [ADDR_W-1:0] addr;
      addr = {expected[index].line, 6'b0};
      expect_reg(RC_REG_ERRLOG_INFO, info_of(expected[index]), $sformatf("record %0d INFO", index));
      expect_reg(RC_REG_ERRLOG_ADDR_LO, addr[31:0], $sformatf("record %0d ADDR_LO", index));
      expect_reg(RC_REG_ERRLOG_ADDR_HI, 32'(addr[47:32]), $sformatf("record %0d ADDR_HI", index));
      write_reg(RC_REG_ERRLOG_POP, 32'h0, 1'b0, 4'h0);
    end
    expect_reg(RC_REG_ERRLOG_INFO, 32'h0, "ERRLOG_INFO of the empty log");
    write_reg(RC_REG_ERRLOG_POP, 32'h0);
    expect_reg(RC_REG_ERRLOG_STATUS, 32'(expected.size() - RC_LOG_DEPTH) << 16,
               "ERRLOG_STATUS after a pop of the empty log");
    write_reg(RC_REG_IRQ_STATUS, 32'h3);
    @(posedge clk);
    #1 err_lost = '1;
    @(posedge clk);
    #1 err_lost = '0;
    repeat (2) @(posedge clk);
    expect_reg(RC_REG_ERRLOG_STATUS, 32'(expected.size() - RC_LOG_DEPTH + RC_HOMES) << 16,
               "ERRLOG_STATUS after records lost at the home ports");
    expect_reg(RC_REG_IRQ_STATUS, 32'h2, "IRQ_STATUS record lost at the home ports");

    $display("rc regs: reset in traffic");
    post_records(RC_ERR_LANES'(3), 3, expected);
    @(posedge clk);
    #3 rst_n = 1'b0;
    #20 rst_n = 1'b1;
    expect_reg(RC_REG_ERRLOG_STATUS, 32'h0, "ERRLOG_STATUS after a reset");
    expect_reg(RC_REG_FAB_CTRL, 32'h0, "FAB_CTRL after a reset");
    expect_reg(RC_REG_MISS_TIMEOUT, 32'h0001_0000, "MISS_TIMEOUT after a reset");

    report_verdict("cha_rc_regs_tb");
    $finish;
  end

endmodule
