// APB4 register driver

module cha_tb_apb
  import cha_pkg::*;
  import cha_tb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [  APB_ADDR_W-1:0] paddr_o,
    output logic [  APB_DATA_W-1:0] pwdata_o,
    output logic [APB_DATA_W/8-1:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic [  APB_DATA_W-1:0] prdata_i,
    input  logic                    pready_i,
    input  logic                    pslverr_i
);

  localparam int unsigned APB_WAIT_LIMIT = 16;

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
  localparam logic [APB_ADDR_W-1:0] REGION_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REGION_STRIDE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] RG_STATE = 12'h00;
  localparam logic [APB_ADDR_W-1:0] RG_CMD = 12'h04;
  localparam logic [APB_ADDR_W-1:0] RG_WIN0_BASE_LO = 12'h08;
  localparam logic [APB_ADDR_W-1:0] RG_WIN_ENABLE = 12'h28;
  localparam logic [APB_ADDR_W-1:0] RG_CREDITS = 12'h2c;
  localparam logic [APB_ADDR_W-1:0] RG_DROP_STALE = 12'h30;
  localparam logic [APB_ADDR_W-1:0] RG_DROP_ISOLATED = 12'h34;
  localparam logic [APB_DATA_W-1:0] CMD_QUIESCE = 32'h1;
  localparam logic [APB_DATA_W-1:0] CMD_ENABLE = 32'h2;

  // One transfer at a time when several processes use the port
  bit busy;
  bit aborted;

  initial begin
    busy = 0;
    aborted = 0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  function automatic logic [APB_ADDR_W-1:0] region_reg(int unsigned region,
                                                       logic [APB_ADDR_W-1:0] offset);
    return REGION_BASE + APB_ADDR_W'(region) * REGION_STRIDE + offset;
  endfunction

  // One transfer: setup phase, then access phase until PREADY. With immediate set, the setup
  // phase is driven at once rather than after the next edge, so a caller on a falling edge can
  // place it in the very next cycle. A transfer that meets a reset is dropped at the next edge
  // and sets aborted, as the manager is reset with the home.
  task automatic transfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                          output logic [APB_DATA_W-1:0] rdata, output bit slverr,
                          input logic [APB_DATA_W/8-1:0] strobe = '1, input bit immediate = 0);
    int unsigned waits;
    while (busy) @(posedge clk);
    busy = 1;
    aborted = 0;
    rdata = '0;
    slverr = 0;
    if (!immediate) @(posedge clk);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : '0;
    pstrb_o <= write ? strobe : '0;
    @(posedge clk);
    penable_o <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (!pready_i && waits < APB_WAIT_LIMIT && rst_n);
    if (!rst_n) begin
      aborted = 1;
    end else begin
      if (!pready_i) fail($sformatf("APB access to 0x%03h got no PREADY", addr));
      rdata  = prdata_i;
      slverr = pslverr_i;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        // A region isolated by a quiesce reads the epoch after the isolation step
        if (epoch_tracked && !write && addr == region_reg(r, 12'h000) &&
            prdata_i[1:0] == REGION_ISOLATED && quiesce_commanded[r] && !isolation_stepped[r] &&
            prdata_i[5:4] == 2'(region_epoch_expected[r]))
          fail($sformatf("region %0d isolated by a quiesce with its epoch unchanged", r));
        // Note commands; a quiesce of a region that is not live is ignored by the home
        if (write && addr == region_reg(r, RG_CMD) && strobe[0] && !slverr) begin
          if (wdata[1]) begin
            quiesce_commanded[r] = 0;
            region_live[r] = 1;
          end else if (wdata[0] && region_live[r]) begin
            quiesce_commanded[r] = 1;
            isolation_stepped[r] = 0;
          end
        end
      end
    end
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    pwrite_o <= 1'b0;
    busy = 0;
  endtask

  task automatic write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                       bit expect_error = 0);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    transfer(1, addr, data, unused, slverr);
    if (!aborted && slverr != expect_error)
      fail($sformatf("APB write 0x%03h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
  endtask

  // Write with byte strobes
  task automatic write_strobe(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                              logic [APB_DATA_W/8-1:0] strobe, bit expect_error = 0);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    transfer(1, addr, data, unused, slverr, strobe);
    if (!aborted && slverr != expect_error)
      fail($sformatf(
           "APB write 0x%03h strobes %b: PSLVERR %0d, expected %0d",
           addr,
           strobe,
           slverr,
           expect_error
           ));
  endtask

  task automatic read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 0);
    bit slverr;
    transfer(0, addr, '0, data, slverr);
    if (!aborted && slverr != expect_error)
      fail($sformatf("APB read 0x%03h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
  endtask

  task automatic read_expect(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] mask,
                             logic [APB_DATA_W-1:0] want, string what);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) !== (want & mask))
      fail($sformatf(
           "%s (0x%03h) reads 0x%08h, expected 0x%08h under mask 0x%08h",
           what,
           addr,
           data,
           want,
           mask
           ));
  endtask

  // Program a window; the reference model latches it at the next enable
  task automatic set_window(int unsigned region, int unsigned window, bit enable, cha_line_t base,
                            cha_line_t limit);
    logic [ADDR_W-1:0] base_addr;
    logic [ADDR_W-1:0] limit_addr;
    logic [APB_DATA_W-1:0] enables;
    base_addr  = addr_of(base);
    limit_addr = addr_of(limit);
    write(region_reg(region, RG_WIN0_BASE_LO + 12'(16 * window)), base_addr[31:0]);
    write(region_reg(region, RG_WIN0_BASE_LO + 12'(16 * window) + 12'h4), 32'(base_addr[47:32]));
    write(region_reg(region, RG_WIN0_BASE_LO + 12'(16 * window) + 12'h8), limit_addr[31:0]);
    write(region_reg(region, RG_WIN0_BASE_LO + 12'(16 * window) + 12'hc), 32'(limit_addr[47:32]));
    read(region_reg(region, RG_WIN_ENABLE), enables);
    enables[window] = enable;
    write(region_reg(region, RG_WIN_ENABLE), enables);
    ref_model.set_window(region, window, enable, base, limit);
  endtask

  // Enable a region and wait for its full credit count; a busy region may spend credits as
  // they arrive, so the pulses are counted rather than the balance
  task automatic enable_region(int unsigned region, int unsigned epoch_expected);
    int unsigned waited;
    longint unsigned pulses;
    pulses = cha_tb_pkg::region[region].credit_pulses;
    write(region_reg(region, RG_CMD), CMD_ENABLE);
    ref_model.latch_windows(region);
    waited = 0;
    while (cha_tb_pkg::region[region].credit_pulses - pulses < REGION_CREDITS && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (cha_tb_pkg::region[region].credit_pulses - pulses < REGION_CREDITS)
      fail($sformatf(
           "region %0d got %0d credits 1000 cycles after enable, expected %0d",
           region,
           cha_tb_pkg::region[region].credit_pulses - pulses,
           REGION_CREDITS
           ));
    read_expect(region_reg(region, RG_STATE), 32'h33, {
                26'h0, 2'(epoch_expected), 2'h0, REGION_ACTIVE}, "region state");
  endtask

endmodule
