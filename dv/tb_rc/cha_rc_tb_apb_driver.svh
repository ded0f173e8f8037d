// APB4 manager

class cha_rc_apb_driver;
  virtual cha_rc_apb_if vif;
  bit busy;

  function new(virtual cha_rc_apb_if vif_in);
    vif = vif_in;
    busy = 0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Setup phase at the next edge, access phase after it; PREADY is expected high at once. With
  // now set, the caller is at an edge already and the setup phase starts in the next cycle.
  task transfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                logic [APB_DATA_W/8-1:0] strobe, output logic [APB_DATA_W-1:0] rdata,
                output bit slverr, input bit now = 0);
    while (busy) @(posedge vif.clk);
    busy = 1;
    if (!now) @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : '0;
    vif.pstrb <= write ? strobe : '0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    if (!vif.pready) fail($sformatf("APB: PREADY low in the access phase at 0x%03h", addr));
    rdata = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy = 0;
  endtask

  task read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata);
    bit slverr;
    transfer(0, addr, '0, '0, rdata, slverr);
    if (slverr) fail($sformatf("APB: PSLVERR on a read of 0x%03h", addr));
  endtask

  task write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata);
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    transfer(1, addr, wdata, '1, rdata, slverr);
    if (slverr) fail($sformatf("APB: PSLVERR on a write of 0x%03h", addr));
  endtask

  // Read and compare under a mask
  task expect_read(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] expected,
                   logic [APB_DATA_W-1:0] mask, string what);
    logic [APB_DATA_W-1:0] rdata;
    read(addr, rdata);
    if ((rdata & mask) !== (expected & mask))
      fail($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what,
                     addr, rdata, expected, mask));
  endtask
endclass
