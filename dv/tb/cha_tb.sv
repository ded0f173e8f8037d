// Cartmel-HA top-level testbench

module cha_tb;

  import cha_pkg::*;
  import cha_tb_pkg::*;

  localparam real CLK_PERIOD_NS = 3.0;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned IDLE_LIMIT = 20000;
  localparam int unsigned STOP_AFTER_ERROR = 50;
  localparam int unsigned MEMORY_QUIET = 200;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h43480001;
  localparam logic [APB_DATA_W-1:0] IRQ_ERROR_LOGGED = 32'h1 << 16;
  localparam logic [APB_DATA_W-1:0] IRQ_MEMORY_ERROR = 32'h1 << 18;
  localparam real INGRESS_TARGET = 1.0;
  localparam real R_BUSY_TARGET = 0.90;
  localparam int unsigned MISS_TO_AR_TARGET = 8;

  // Clock, reset and strap
  logic clk;
  logic rst_n;
  logic [INSTANCE_W-1:0] instance_id_strap;

  // Host port
  logic host_req_valid;
  logic host_req_ready;
  cha_req_t host_req;
  logic host_snp_valid;
  logic host_snp_ready;
  cha_snp_t host_snp;
  logic host_rsp_in_valid;
  logic host_rsp_in_ready;
  cha_rsp_t host_rsp_in;
  logic host_rsp_out_valid;
  logic host_rsp_out_ready;
  cha_rsp_t host_rsp_out;
  logic host_dat_in_valid;
  logic host_dat_in_ready;
  cha_dat_t host_dat_in;
  logic host_dat_out_valid;
  logic host_dat_out_ready;
  cha_dat_t host_dat_out;

  // Region ports, packed toward the home
  logic [NUM_REGIONS-1:0] region_req_valid;
  cha_req_t [NUM_REGIONS-1:0] region_req;
  logic [NUM_REGIONS-1:0] region_credit;
  logic [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch;
  logic [NUM_REGIONS-1:0] region_snp_valid;
  logic [NUM_REGIONS-1:0] region_snp_ready;
  cha_snp_t [NUM_REGIONS-1:0] region_snp;
  logic [NUM_REGIONS-1:0] region_rsp_in_valid;
  logic [NUM_REGIONS-1:0] region_rsp_in_ready;
  cha_rsp_t [NUM_REGIONS-1:0] region_rsp_in;
  logic [NUM_REGIONS-1:0] region_rsp_out_valid;
  logic [NUM_REGIONS-1:0] region_rsp_out_ready;
  cha_rsp_t [NUM_REGIONS-1:0] region_rsp_out;
  logic [NUM_REGIONS-1:0] region_dat_in_valid;
  logic [NUM_REGIONS-1:0] region_dat_in_ready;
  cha_dat_t [NUM_REGIONS-1:0] region_dat_in;
  logic [NUM_REGIONS-1:0] region_dat_out_valid;
  logic [NUM_REGIONS-1:0] region_dat_out_ready;
  cha_dat_t [NUM_REGIONS-1:0] region_dat_out;

  // Region model outputs, one element per model
  logic model_req_valid[NUM_REGIONS];
  cha_req_t model_req[NUM_REGIONS];
  logic model_snp_ready[NUM_REGIONS];
  logic model_rsp_in_valid[NUM_REGIONS];
  cha_rsp_t model_rsp_in[NUM_REGIONS];
  logic model_rsp_out_ready[NUM_REGIONS];
  logic model_dat_in_valid[NUM_REGIONS];
  cha_dat_t model_dat_in[NUM_REGIONS];
  logic model_dat_out_ready[NUM_REGIONS];

  // AXI5
  logic axi_ar_valid;
  logic axi_ar_ready;
  cha_axi_ax_t axi_ar;
  logic axi_r_valid;
  logic axi_r_ready;
  cha_axi_r_t axi_r;
  logic axi_aw_valid;
  logic axi_aw_ready;
  cha_axi_ax_t axi_aw;
  logic axi_w_valid;
  logic axi_w_ready;
  cha_axi_w_t axi_w;
  logic axi_b_valid;
  logic axi_b_ready;
  cha_axi_b_t axi_b;

  // APB4
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // Test control
  string test_name;
  int unsigned seed;
  int unsigned region_epoch_expected[NUM_REGIONS];
  longint unsigned next_fresh_index;
  bit test_done;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_req_valid[r] = model_req_valid[r];
      region_req[r] = model_req[r];
      region_snp_ready[r] = model_snp_ready[r];
      region_rsp_in_valid[r] = model_rsp_in_valid[r];
      region_rsp_in[r] = model_rsp_in[r];
      region_rsp_out_ready[r] = model_rsp_out_ready[r];
      region_dat_in_valid[r] = model_dat_in_valid[r];
      region_dat_in[r] = model_dat_in[r];
      region_dat_out_ready[r] = model_dat_out_ready[r];
    end
  end

  // Home agent
  cha_top u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .instance_id_i         (instance_id_strap),
      .host_req_valid_i      (host_req_valid),
      .host_req_ready_o      (host_req_ready),
      .host_req_i            (host_req),
      .host_snp_valid_o      (host_snp_valid),
      .host_snp_ready_i      (host_snp_ready),
      .host_snp_o            (host_snp),
      .host_rsp_in_valid_i   (host_rsp_in_valid),
      .host_rsp_in_ready_o   (host_rsp_in_ready),
      .host_rsp_in_i         (host_rsp_in),
      .host_rsp_out_valid_o  (host_rsp_out_valid),
      .host_rsp_out_ready_i  (host_rsp_out_ready),
      .host_rsp_out_o        (host_rsp_out),
      .host_dat_in_valid_i   (host_dat_in_valid),
      .host_dat_in_ready_o   (host_dat_in_ready),
      .host_dat_in_i         (host_dat_in),
      .host_dat_out_valid_o  (host_dat_out_valid),
      .host_dat_out_ready_i  (host_dat_out_ready),
      .host_dat_out_o        (host_dat_out),
      .region_req_valid_i    (region_req_valid),
      .region_req_i          (region_req),
      .region_credit_o       (region_credit),
      .region_epoch_o        (region_epoch),
      .region_snp_valid_o    (region_snp_valid),
      .region_snp_ready_i    (region_snp_ready),
      .region_snp_o          (region_snp),
      .region_rsp_in_valid_i (region_rsp_in_valid),
      .region_rsp_in_ready_o (region_rsp_in_ready),
      .region_rsp_in_i       (region_rsp_in),
      .region_rsp_out_valid_o(region_rsp_out_valid),
      .region_rsp_out_ready_i(region_rsp_out_ready),
      .region_rsp_out_o      (region_rsp_out),
      .region_dat_in_valid_i (region_dat_in_valid),
      .region_dat_in_ready_o (region_dat_in_ready),
      .region_dat_in_i       (region_dat_in),
      .region_dat_out_valid_o(region_dat_out_valid),
      .region_dat_out_ready_i(region_dat_out_ready),
      .region_dat_out_o      (region_dat_out),
      .axi_ar_valid_o        (axi_ar_valid),
      .axi_ar_ready_i        (axi_ar_ready),
      .axi_ar_o              (axi_ar),
      .axi_r_valid_i         (axi_r_valid),
      .axi_r_ready_o         (axi_r_ready),
      .axi_r_i               (axi_r),
      .axi_aw_valid_o        (axi_aw_valid),
      .axi_aw_ready_i        (axi_aw_ready),
      .axi_aw_o              (axi_aw),
      .axi_w_valid_o         (axi_w_valid),
      .axi_w_ready_i         (axi_w_ready),
      .axi_w_o               (axi_w),
      .axi_b_valid_i         (axi_b_valid),
      .axi_b_ready_o         (axi_b_ready),
      .axi_b_i               (axi_b),
      .apb_psel_i            (apb_psel),
      .apb_penable_i         (apb_penable),
      .apb_pwrite_i          (apb_pwrite),
      .apb_paddr_i           (apb_paddr),
      .apb_pwdata_i          (apb_pwdata),
      .apb_pstrb_i           (apb_pstrb),
      .apb_pprot_i           (apb_pprot),
      .apb_prdata_o          (apb_prdata),
      .apb_pready_o          (apb_pready),
      .apb_pslverr_o         (apb_pslverr),
      .irq_o                 (irq)
  );

  // Neighbours
  cha_tb_host u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid_o    (host_req_valid),
      .req_ready_i    (host_req_ready),
      .req_o          (host_req),
      .snp_valid_i    (host_snp_valid),
      .snp_ready_o    (host_snp_ready),
      .snp_i          (host_snp),
      .rsp_in_valid_o (host_rsp_in_valid),
      .rsp_in_ready_i (host_rsp_in_ready),
      .rsp_in_o       (host_rsp_in),
      .rsp_out_valid_i(host_rsp_out_valid),
      .rsp_out_ready_o(host_rsp_out_ready),
      .rsp_out_i      (host_rsp_out),
      .dat_in_valid_o (host_dat_in_valid),
      .dat_in_ready_i (host_dat_in_ready),
      .dat_in_o       (host_dat_in),
      .dat_out_valid_i(host_dat_out_valid),
      .dat_out_ready_o(host_dat_out_ready),
      .dat_out_i      (host_dat_out)
  );

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    cha_tb_region #(
        .REGION(r)
    ) u_region (
        .clk            (clk),
        .rst_n          (rst_n),
        .req_valid_o    (model_req_valid[r]),
        .req_o          (model_req[r]),
        .credit_i       (region_credit[r]),
        .epoch_i        (region_epoch[r]),
        .snp_valid_i    (region_snp_valid[r]),
        .snp_ready_o    (model_snp_ready[r]),
        .snp_i          (region_snp[r]),
        .rsp_in_valid_o (model_rsp_in_valid[r]),
        .rsp_in_ready_i (region_rsp_in_ready[r]),
        .rsp_in_o       (model_rsp_in[r]),
        .rsp_out_valid_i(region_rsp_out_valid[r]),
        .rsp_out_ready_o(model_rsp_out_ready[r]),
        .rsp_out_i      (region_rsp_out[r]),
        .dat_in_valid_o (model_dat_in_valid[r]),
        .dat_in_ready_i (region_dat_in_ready[r]),
        .dat_in_o       (model_dat_in[r]),
        .dat_out_valid_i(region_dat_out_valid[r]),
        .dat_out_ready_o(model_dat_out_ready[r]),
        .dat_out_i      (region_dat_out[r])
    );
  end

  cha_tb_memory u_memory (
      .clk       (clk),
      .rst_n     (rst_n),
      .ar_valid_i(axi_ar_valid),
      .ar_ready_o(axi_ar_ready),
      .ar_i      (axi_ar),
      .r_valid_o (axi_r_valid),
      .r_ready_i (axi_r_ready),
      .r_o       (axi_r),
      .aw_valid_i(axi_aw_valid),
      .aw_ready_o(axi_aw_ready),
      .aw_i      (axi_aw),
      .w_valid_i (axi_w_valid),
      .w_ready_o (axi_w_ready),
      .w_i       (axi_w),
      .b_valid_o (axi_b_valid),
      .b_ready_i (axi_b_ready),
      .b_o       (axi_b)
  );

  cha_tb_apb u_apb (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  cha_tb_monitor u_monitor (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_req_valid      (host_req_valid),
      .host_req_ready      (host_req_ready),
      .host_req            (host_req),
      .host_snp_valid      (host_snp_valid),
      .host_snp_ready      (host_snp_ready),
      .host_snp            (host_snp),
      .host_rsp_in_valid   (host_rsp_in_valid),
      .host_rsp_in_ready   (host_rsp_in_ready),
      .host_rsp_in         (host_rsp_in),
      .host_rsp_out_valid  (host_rsp_out_valid),
      .host_rsp_out_ready  (host_rsp_out_ready),
      .host_rsp_out        (host_rsp_out),
      .host_dat_in_valid   (host_dat_in_valid),
      .host_dat_in_ready   (host_dat_in_ready),
      .host_dat_in         (host_dat_in),
      .host_dat_out_valid  (host_dat_out_valid),
      .host_dat_out_ready  (host_dat_out_ready),
      .host_dat_out        (host_dat_out),
      .region_req_valid    (region_req_valid),
      .region_req          (region_req),
      .region_credit       (region_credit),
      .region_epoch        (region_epoch),
      .region_snp_valid    (region_snp_valid),
      .region_snp_ready    (region_snp_ready),
      .region_snp          (region_snp),
      .region_rsp_in_valid (region_rsp_in_valid),
      .region_rsp_in_ready (region_rsp_in_ready),
      .region_rsp_in       (region_rsp_in),
      .region_rsp_out_valid(region_rsp_out_valid),
      .region_rsp_out_ready(region_rsp_out_ready),
      .region_rsp_out      (region_rsp_out),
      .region_dat_in_valid (region_dat_in_valid),
      .region_dat_in_ready (region_dat_in_ready),
      .region_dat_in       (region_dat_in),
      .region_dat_out_valid(region_dat_out_valid),
      .region_dat_out_ready(region_dat_out_ready),
      .region_dat_out      (region_dat_out),
      .axi_ar_valid        (axi_ar_valid),
      .axi_ar              (axi_ar),
      .axi_ar_ready        (axi_ar_ready),
      .axi_r_valid         (axi_r_valid),
      .axi_r_ready         (axi_r_ready),
      .axi_aw_valid        (axi_aw_valid),
      .axi_w_valid         (axi_w_valid),
      .axi_b_ready         (axi_b_ready)
  );

  // Clock and cycle count; the count moves on the falling edge so every rising edge sees one value
  initial clk = 1'b0;
  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  always @(negedge clk) cycle++;

  // Nothing may leave the home while it is in reset
  always @(posedge clk) begin
    if (!rst_n && !test_done && cycle > 2) begin
      if ((host_req_ready || host_snp_valid || host_rsp_out_valid || host_dat_out_valid ||
           (|region_credit) || (|region_snp_valid) || (|region_rsp_out_valid) ||
           (|region_dat_out_valid) || axi_ar_valid || axi_aw_valid || axi_w_valid) !== 1'b0)
        fail("a port is open while rst_n is low");
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers

  task automatic tick(int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  function automatic cha_line_t fresh_line();
    next_fresh_index++;
    return line_at(next_fresh_index);
  endfunction

  function automatic line_list_t make_pool(int unsigned count, longint unsigned base_index,
                                           int unsigned span);
    bit used[longint unsigned];
    longint unsigned index;
    line_list_t pool;
    while (pool.size() < count) begin
      index = base_index + urange(0, span - 1);
      if (used.exists(index)) continue;
      used[index] = 1;
      pool.push_back(line_at(index));
    end
    return pool;
  endfunction

  // Reset the home and its neighbours together
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1;
    repeat (cycles) @(negedge clk);
    ref_model.clear();
    ref_model.sync_shadow_to_memory();
    for (int r = 0; r < NUM_REGIONS; r++) begin
      u_monitor.set_region_active(r, 0);
      region_epoch_expected[r] = 0;
    end
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  task automatic wait_filter_clear();
    tick(SF_SETS + 4);
  endtask

  task automatic start();
    apply_reset(10);
    wait_filter_clear();
  endtask

  function automatic bit all_idle();
    string what;
    if (!host.idle()) return 0;
    for (int r = 0; r < NUM_REGIONS; r++) if (!region[r].idle()) return 0;
    return ref_model.open_items(what) == 0;
  endfunction

  task automatic wait_idle(string label, int unsigned limit = IDLE_LIMIT);
    int unsigned waited;
    string what;
    int unsigned open;
    waited = 0;
    while (!all_idle() && waited < limit && error_count == 0) begin
      tick();
      waited++;
    end
    if (!all_idle() && error_count == 0) begin
      open = ref_model.open_items(what);
      fail($sformatf(
           "hang at %s: not idle after %0d cycles; host outstanding %0d, %0d items open at the ports (%s)",
           label,
           limit,
           host.outstanding,
           open,
           what
           ));
    end
  endtask

  task automatic host_do(cha_opcode_e opcode, cha_line_t line);
    string why;
    if (!host.issue(opcode, line, why))
      fail($sformatf(
           "test step: host %s line 0x%0h refused: %s (testbench)", opcode.name(), line, why));
  endtask

  task automatic region_do(int unsigned r, cha_opcode_e opcode, cha_line_t line);
    string why;
    if (!region[r].issue(opcode, line, why))
      fail(
          $sformatf(
          "test step: region %0d %s line 0x%0h refused: %s (testbench)", r, opcode.name(), line, why
          ));
  endtask

  task automatic wait_host_state(cha_line_t line, host_state_e state);
    int unsigned waited;
    waited = 0;
    while ((host.state_of(
        line
    ) != state || host.busy(
        line
    )) && waited < IDLE_LIMIT && error_count == 0) begin
      tick();
      waited++;
    end
    if (host.state_of(line) != state && error_count == 0)
      fail($sformatf("hang: host line 0x%0h not %s after %0d cycles", line, state.name(), waited));
  endtask

  task automatic wait_region_state(int unsigned r, cha_line_t line, region_line_state_e state);
    int unsigned waited;
    waited = 0;
    while ((region[r].state_of(
        line
    ) != state || region[r].busy(
        line
    )) && waited < IDLE_LIMIT && error_count == 0) begin
      tick();
      waited++;
    end
    if (region[r].state_of(line) != state && error_count == 0)
      fail($sformatf(
           "hang: region %0d line 0x%0h not %s after %0d cycles", r, line, state.name(), waited));
  endtask

  // Window 0 over every line, window 1 off, then enable
  task automatic enable_region(int unsigned r);
    u_apb.set_window(r, 0, 1, '0, '1);
    u_apb.set_window(r, 1, 0, '0, '0);
    region_epoch_expected[r] = (region_epoch_expected[r] + 1) % 4;
    u_monitor.set_region_active(r, 1);
    u_apb.enable_region(r, region_epoch_expected[r]);
  endtask

  task automatic enable_region_window(int unsigned r, cha_line_t base, cha_line_t limit);
    u_apb.set_window(r, 0, 1, base, limit);
    u_apb.set_window(r, 1, 0, '0, '0);
    region_epoch_expected[r] = (region_epoch_expected[r] + 1) % 4;
    u_monitor.set_region_active(r, 1);
    u_apb.enable_region(r, region_epoch_expected[r]);
  endtask

  function automatic void quiet_knobs();
    host.random_on = 0;
    host.snp_ready_pct = 100;
    host.rsp_ready_pct = 100;
    host.dat_ready_pct = 100;
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.delay_min[k] = 0;
      host.delay_max[k] = 0;
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].random_on = 0;
      region[r].snp_ready_pct = 100;
      region[r].rsp_ready_pct = 100;
      region[r].dat_ready_pct = 100;
      for (int k = 0; k < NUM_KINDS; k++) begin
        region[r].delay_min[k] = 0;
        region[r].delay_max[k] = 0;
      end
    end
    u_memory.ar_ready_pct = 100;
    u_memory.aw_ready_pct = 100;
    u_memory.w_ready_pct = 100;
    u_memory.r_gap_pct = 0;
    u_memory.b_gap_pct = 0;
    u_memory.read_jitter = 0;
    u_memory.interleave = 0;
  endfunction

  // Random backpressure and answer delays on every channel
  function automatic void noisy_knobs();
    host.snp_ready_pct = 70;
    host.rsp_ready_pct = 70;
    host.dat_ready_pct = 70;
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.delay_min[k] = 0;
      host.delay_max[k] = 12;
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].snp_ready_pct = 70;
      region[r].rsp_ready_pct = 70;
      region[r].dat_ready_pct = 70;
      for (int k = 0; k < NUM_KINDS; k++) begin
        region[r].delay_min[k] = 0;
        region[r].delay_max[k] = 12;
      end
    end
    u_memory.ar_ready_pct = 70;
    u_memory.aw_ready_pct = 70;
    u_memory.w_ready_pct = 70;
    u_memory.r_gap_pct = 20;
    u_memory.b_gap_pct = 20;
    u_memory.read_jitter = 40;
    u_memory.interleave = 1;
  endfunction

  // Posted writes leave the home some cycles after their data arrived, so wait for quiet
  task automatic wait_memory_quiet(string label);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < MEMORY_QUIET && waited < IDLE_LIMIT) begin
      tick();
      waited++;
      quiet = (u_memory.idle() && !axi_aw_valid && !axi_w_valid && !axi_ar_valid) ? quiet + 1 : 0;
    end
    if (quiet < MEMORY_QUIET) fail($sformatf("memory writes still pending after %s", label));
  endtask

  // Wait for region r to fail; the failed bit must be the only enabled interrupt
  task automatic watch_failure(int unsigned r, int unsigned limit,
                               output longint unsigned failed_at);
    int unsigned waited;
    waited = 0;
    failed_at = 0;
    while (irq !== 1'b1 && waited < limit && error_count == 0) begin
      tick();
      waited++;
    end
    if (irq !== 1'b1) begin
      fail($sformatf("region %0d did not fail within %0d cycles", r, limit));
      return;
    end
    failed_at = cycle;
    note($sformatf("region %0d failed: interrupt at cycle %0d", r, failed_at));
    ref_model.region_failed(r, failed_at - 3);
    u_monitor.set_region_active(r, 0);

    // Outputs of a failed region go idle within 2 cycles and stay idle
    tick(2);
    for (int i = 0; i < 50 && error_count == 0; i++) begin
      if (region_snp_valid[r] || region_rsp_out_valid[r] || region_dat_out_valid[r] ||
          region_credit[r])
        fail($sformatf(
             "region %0d output still active %0d cycles after it failed: snoop %0d response %0d data %0d credit %0d",
             r,
             i + 2,
             region_snp_valid[r],
             region_rsp_out_valid[r],
             region_dat_out_valid[r],
             region_credit[r]
             ));
      tick();
    end
  endtask

  // Check a line's poison bits in memory word by word
  function automatic void expect_memory_poison(cha_line_t line, line_poison_t want, string what);
    if (mem_read_poison(line) !== want)
      fail($sformatf(
           "%s: memory poison of line 0x%0h is %b, expected %b",
           what,
           line,
           mem_read_poison(
               line
           ),
           want
           ));
  endfunction

  // Give back every line, let memory settle, and compare it with the shadow
  task automatic flush_and_compare();
    string what;
    int unsigned mismatches;
    int unsigned held;
    host.random_on = 0;
    for (int r = 0; r < NUM_REGIONS; r++) region[r].random_on = 0;
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.set_hold(answer_kind_e'(k), 0);
      for (int r = 0; r < NUM_REGIONS; r++) region[r].set_hold(answer_kind_e'(k), 0);
    end
    wait_idle("the start of the flush");
    for (int round = 0; round < 16 && error_count == 0; round++) begin
      void'(host.flush());
      for (int r = 0; r < NUM_REGIONS; r++) void'(region[r].flush());
      wait_idle("the flush");
      held = host.held_lines();
      for (int r = 0; r < NUM_REGIONS; r++) held += region[r].held_lines();
      if (held == 0) break;
    end
    if (held != 0 && error_count == 0)
      fail($sformatf("%0d lines still held after the flush", held));
    wait_memory_quiet("the flush");
    mismatches = ref_model.compare_memory(what);
    if (mismatches != 0)
      fail($sformatf(
           "memory differs from the shadow after the flush in %0d words, first %s", mismatches, what
           ));
    note($sformatf(
         "flush done: %0d requests, %0d grants and %0d bytes checked, %0d shadow writes",
         ref_model.requests,
         ref_model.grants_checked,
         ref_model.bytes_checked,
         ref_model.shadow_writes
         ));
    $display(
        "MEASURE %s reads_checked %0d grants, %0d words differ from the shadow (target every read matches)",
        test_name, ref_model.grants_checked, ref_model.words_mismatched);
  endtask

  function automatic void measure(string name, real value, string unit, string target);
    $display("MEASURE %s %s %0.3f %s (target %s)", test_name, name, value, unit, target);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  // A host request held from the first cycle after reset is taken only after the filter clear
  task automatic test_reset_first_cycle();
    cha_line_t line;
    logic [APB_DATA_W-1:0] id;
    longint unsigned accepted_at;
    longint unsigned released;
    longint unsigned start_count;
    cha_req_t stray;
    int unsigned waited;
    apply_reset(10);
    released = cycle;
    line = fresh_line();
    start_count = host_accepts;
    host_do(OP_READ_SHARED, line);
    u_apb.read(12'h000, id);
    if (id !== ID_VALUE) fail($sformatf("ID read in the first cycles after reset is 0x%08h", id));
    waited = 0;
    while (host_accepts == start_count && waited < 2 * SF_SETS) begin
      tick();
      waited++;
    end
    tick();
    accepted_at = u_monitor.first_host_accept_edge;
    if (host_accepts == start_count) fail("the held host request was never taken");
    else if (accepted_at <= SF_SETS)
      fail($sformatf(
           "host request taken at rising edge %0d after reset, before the filter clear", accepted_at
           ));
    note($sformatf(
         "held host request taken at rising edge %0d after reset (first allowed %0d)",
         accepted_at,
         SF_SETS + 1
         ));
    wait_idle("the first request");

    // A region request while isolated is dropped and counted
    stray = '0;
    stray.opcode = OP_READ_OWN;
    stray.addr = addr_of(fresh_line());
    g_region[0].u_region.send_forced(stray);
    tick(20);
    u_apb.read_expect(12'h134, 32'hffffffff, 32'h1, "region 0 DROP_ISOLATED");
    flush_and_compare();
  endtask

  // Each host opcode once
  task automatic test_host_basic();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    cha_line_t d;
    start();
    a = fresh_line();
    b = fresh_line();
    c = fresh_line();
    d = fresh_line();
    note("read-shared, clean-unique, store, writeback");
    host_do(OP_READ_SHARED, a);
    wait_host_state(a, HOST_S);
    host_do(OP_CLEAN_UNIQUE, a);
    wait_host_state(a, HOST_E);
    void'(host.store(a));
    host_do(OP_WRITEBACK, a);
    wait_idle("writeback");
    note("read-unique and evict");
    host_do(OP_READ_UNIQUE, b);
    wait_host_state(b, HOST_E);
    host_do(OP_EVICT, b);
    note("read-shared and evict");
    host_do(OP_READ_SHARED, c);
    wait_host_state(c, HOST_S);
    host_do(OP_EVICT, c);
    note("read-unique, store, writeback, read back");
    host_do(OP_READ_UNIQUE, d);
    wait_host_state(d, HOST_E);
    void'(host.store(d));
    host_do(OP_WRITEBACK, d);
    wait_idle("second writeback");
    host_do(OP_READ_SHARED, d);
    host_do(OP_READ_SHARED, a);
    wait_idle("read back");
    if (host.error_answers != 0) fail("host got error answers to legal requests");
    flush_and_compare();
  endtask

  // Each region opcode once after an APB enable
  task automatic test_region_basic();
    cha_line_t a;
    cha_line_t b;
    cha_line_t c;
    start();
    enable_region(0);
    a = fresh_line();
    b = fresh_line();
    c = fresh_line();
    region[0].partial_wb_pct = 100;
    note("read-own, store, partial writeback");
    region_do(0, OP_READ_OWN, a);
    wait_region_state(0, a, OWN_CLEAN);
    void'(region[0].store(a));
    region_do(0, OP_WRITEBACK, a);
    wait_idle("region writeback");
    note("read-own and evict");
    region_do(0, OP_READ_OWN, b);
    wait_region_state(0, b, OWN_CLEAN);
    region_do(0, OP_EVICT, b);
    note("write-partial to an untracked line");
    region_do(0, OP_WRITE_PARTIAL, c);
    wait_idle("write-partial");
    note("host reads the written lines, region 0 takes one back");
    host_do(OP_READ_SHARED, a);
    host_do(OP_READ_SHARED, c);
    wait_idle("host reads");
    region_do(0, OP_READ_OWN, c);
    wait_idle("read-own of a host-present line");
    if (host.snoops_seen.exists(c) == 0) fail("read-own of a host-present line sent no snoop");
    if (region[0].error_answers != 0) fail("region 0 got error answers to legal requests");
    flush_and_compare();
  endtask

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

  // Quiesce a region that owns lines while others run, re-enable it, then wrap its epoch
  task automatic test_quiesce_reenable();
    line_list_t owned;
    line_list_t host_lines;
    longint unsigned started;
    longint unsigned drained;
    int unsigned waited;
    cha_req_t stray;
    logic [APB_DATA_W-1:0] state;
    start();
    enable_region(0);
    enable_region(1);
    noisy_knobs();
    u_apb.write(12'h024, 32'h1);

    note("region 0 takes 300 lines and dirties half of them");
    owned = make_pool(300, 'h900, 2048);
    foreach (owned[i]) begin
      region_do(0, OP_READ_OWN, owned[i]);
      while (region[0].req_q.size() > 4) tick();
    end
    wait_idle("region 0 reads");
    foreach (owned[i]) if (i % 2 == 0) void'(region[0].store(owned[i]));

    note("host and region 1 run random traffic, the host also on 16 of region 0's lines");
    host_lines = make_pool(48, 'h2000, 512);
    for (int i = 0; i < 16; i++) host_lines.push_back(owned[i]);
    host.pool = host_lines;
    host.issue_pct = 30;
    host.random_on = 1;
    region[1].pool = make_pool(48, 'h2800, 512);
    region[1].issue_pct = 30;
    region[1].random_on = 1;
    tick(500);

    note("quiesce region 0 with two requests sent on its held credits");
    @(negedge clk);
    region_do(0, OP_READ_OWN, fresh_line());
    region_do(0, OP_WRITE_PARTIAL, owned[20]);
    u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
    started = cycle;
    waited  = 0;
    while (irq !== 1'b1 && waited < 40000 && error_count == 0) begin
      tick();
      waited++;
    end
    drained = cycle - started;
    if (irq !== 1'b1) fail($sformatf("region 0 not isolated %0d cycles after quiesce", waited));
    note($sformatf("region 0 isolated %0d cycles after the quiesce write", drained));
    u_monitor.set_region_active(0, 0);
    u_apb.read(u_apb.region_reg(0, 12'h000), state);
    if (state[1:0] != REGION_ISOLATED || state[5:4] != region_epoch_expected[0])
      fail($sformatf(
           "region 0 STATE 0x%0h after quiesce, expected isolated with epoch %0d",
           state,
           region_epoch_expected[0]
           ));
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 still holds %0d lines after its quiesce", region[0].held_lines()));
    if (!region[0].idle()) fail("region 0 has requests unanswered after its quiesce");
    u_apb.write(12'h020, 32'h1);

    note("re-enable region 0 with a new window and run it again");
    enable_region_window(0, line_at('h900), line_at('hfff));
    region[0].pool = make_pool(48, 'h900, 256);
    region[0].issue_pct = 30;
    region[0].random_on = 1;
    tick(3000);
    host.random_on = 0;
    for (int r = 0; r < NUM_REGIONS; r++) region[r].random_on = 0;
    wait_idle("traffic after re-enable");
    void'(region[0].flush());
    wait_idle("region 0 flush");

    note("three more quiesce and enable rounds: the fifth enable wraps the epoch to 1");
    for (int round = 0; round < 3 && error_count == 0; round++) begin
      u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
      waited = 0;
      while (irq !== 1'b1 && waited < 40000 && error_count == 0) begin
        tick();
        waited++;
      end
      if (irq !== 1'b1) fail($sformatf("region 0 not isolated in round %0d", round));
      u_monitor.set_region_active(0, 0);
      u_apb.write(12'h020, 32'h1);
      enable_region(0);
    end
    if (region_epoch_expected[0] != 1) fail("epoch bookkeeping did not wrap to 1 (testbench)");

    note("a request carrying the epoch before the wrap is dropped");
    stray = '0;
    stray.opcode = OP_READ_OWN;
    stray.txn_id = 8'd220;
    stray.addr = addr_of(line_at('h950));
    stray.epoch = 2'd0;
    @(negedge clk);
    g_region[0].u_region.send_forced(stray);
    tick(50);
    u_apb.read_expect(u_apb.region_reg(0, 12'h030), '1, 32'h1, "region 0 DROP_STALE");
    region_do(0, OP_READ_OWN, line_at('h951));
    wait_idle("read-own after the wrap");
    quiet_knobs();
    flush_and_compare();
  endtask

  // Fill region 0 with dirty lines spread evenly over the filter sets
  task automatic fill_region(int unsigned r, longint unsigned base_index, int unsigned count);
    for (int i = 0; i < count && error_count == 0; i++) begin
      region_do(r, OP_READ_OWN, line_at(base_index + i));
      while (region[r].req_q.size() > 4) tick();
    end
    wait_idle("region fill", 100000);
    for (int i = 0; i < count; i++) void'(region[r].store(line_at(base_index + i)));
  endtask

  // Quiesce region r and return the cycles from the CMD write to the quiesce-done bit
  task automatic quiesce_and_time(int unsigned r, output longint unsigned cycles);
    longint unsigned started;
    int unsigned waited;
    u_apb.write(12'h024, 32'h1 << r);
    tick(3);
    @(negedge clk);
    u_apb.write(u_apb.region_reg(r, 12'h004), 32'h1);
    started = cycle - 1;
    waited  = 0;
    while (irq !== 1'b1 && waited < 60000 && error_count == 0) begin
      tick();
      waited++;
    end
    if (irq !== 1'b1)
      fail($sformatf("region %0d not isolated %0d cycles after quiesce", r, waited));
    cycles = cycle - started;
    u_monitor.set_region_active(r, 0);
    u_apb.write(12'h020, 32'h1 << r);
    u_apb.write(12'h024, 32'h0);
  endtask

  // A region owning 2,048 dirty lines drains within 6,000 cycles
  task automatic test_drain();
    localparam int unsigned LINES = 2048;
    localparam longint unsigned TARGET = 6000;
    longint unsigned cycles;
    start();
    quiet_knobs();
    enable_region(0);
    note("region 0 takes 2,048 lines, four in every filter set, and dirties them all");
    fill_region(0, 'h10000, LINES);
    note($sformatf("region 0 holds %0d lines", region[0].held_lines()));
    quiesce_and_time(0, cycles);
    measure("drain_2048_lines", real'(cycles), "cycles", "within 6,000 cycles");
    if (cycles > TARGET) fail($sformatf("2,048 owned lines drained in %0d cycles", cycles));
    if (region[0].held_lines() != 0)
      fail($sformatf("region 0 still holds %0d lines after the drain", region[0].held_lines()));
    flush_and_compare();
  endtask

  // Throughput workload of one region: read-own and writeback alternating, on its own lines
  bit workload_wb_next[NUM_REGIONS];

  function automatic void workload_step(int unsigned r, line_list_t lines);
    string why;
    bit issued;
    for (int tries = 0; tries < 2 && region[r].req_q.size() < 2; tries++) begin
      issued = 0;
      foreach (lines[i]) begin
        if (issued || region[r].busy(lines[i])) continue;
        if (workload_wb_next[r] && region[r].state_of(lines[i]) != OWN_I) begin
          void'(region[r].store(lines[i]));
          issued = region[r].issue(OP_WRITEBACK, lines[i], why);
        end else if (!workload_wb_next[r] && region[r].state_of(lines[i]) == OWN_I) begin
          issued = region[r].issue(OP_READ_OWN, lines[i], why);
        end
      end
      workload_wb_next[r] = !workload_wb_next[r];
    end
  endfunction

  // Other regions keep at least 60% of their unloaded throughput during a drain
  task automatic test_drain_loaded();
    localparam int unsigned LINES = 2048;
    localparam int unsigned WORK_LINES = 128;
    localparam int unsigned UNLOADED_CYCLES = 6000;
    localparam real TARGET = 0.60;
    line_list_t work[NUM_REGIONS];
    longint unsigned done_before[NUM_REGIONS];
    real unloaded[NUM_REGIONS];
    real loaded[NUM_REGIONS];
    real ratio;
    longint unsigned started;
    longint unsigned drain_cycles;
    int unsigned waited;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    note("region 0 takes 2,048 lines and dirties them all");
    fill_region(0, 'h10000, LINES);
    for (int r = 1; r < NUM_REGIONS; r++)
      for (int i = 0; i < WORK_LINES; i++) work[r].push_back(line_at('h20000 + 'h1000 * r + i));

    note("unloaded: regions 1 to 3 run their workload for 6,000 cycles");
    for (int i = 0; i < 500; i++) begin
      for (int r = 1; r < NUM_REGIONS; r++) workload_step(r, work[r]);
      tick();
    end
    for (int r = 1; r < NUM_REGIONS; r++) done_before[r] = region[r].completed;
    for (int i = 0; i < UNLOADED_CYCLES; i++) begin
      for (int r = 1; r < NUM_REGIONS; r++) workload_step(r, work[r]);
      tick();
    end
    for (int r = 1; r < NUM_REGIONS; r++)
      unloaded[r] = 1000.0 * real'(region[r].completed - done_before[r]) / real'(UNLOADED_CYCLES);

    note("loaded: the same workload while region 0 drains");
    u_apb.write(12'h024, 32'h1);
    tick(3);
    for (int r = 1; r < NUM_REGIONS; r++) done_before[r] = region[r].completed;
    @(negedge clk);
    u_apb.write(u_apb.region_reg(0, 12'h004), 32'h1);
    started = cycle - 1;
    waited  = 0;
    while (irq !== 1'b1 && waited < 60000 && error_count == 0) begin
      for (int r = 1; r < NUM_REGIONS; r++) workload_step(r, work[r]);
      tick();
      waited++;
    end
    drain_cycles = cycle - started;
    if (irq !== 1'b1) fail("region 0 not isolated during the loaded drain");
    u_monitor.set_region_active(0, 0);
    u_apb.write(12'h020, 32'h1);
    u_apb.write(12'h024, 32'h0);
    // The drain target is measured unloaded by the drain test; here the figure is reported only
    measure("drain_2048_lines_loaded", real'(drain_cycles), "cycles", "information only");
    for (int r = 1; r < NUM_REGIONS; r++) begin
      loaded[r] = 1000.0 * real'(region[r].completed - done_before[r]) / real'(drain_cycles);
      ratio = (unloaded[r] > 0.0) ? loaded[r] / unloaded[r] : 0.0;
      note($sformatf(
           "region %0d: %0.1f requests per 1,000 cycles unloaded, %0.1f during the drain",
           r,
           unloaded[r],
           loaded[r]
           ));
      measure($sformatf("region%0d_throughput_during_drain", r), 100.0 * ratio, "% of unloaded",
              "at least 60%");
      if (ratio < TARGET)
        fail($sformatf(
             "region %0d kept %0.1f%% of its throughput during the drain", r, 100.0 * ratio));
    end
    flush_and_compare();
  endtask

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

  // Wait for the interrupt with only the wanted status bit enabled
  task automatic wait_irq(logic [APB_DATA_W-1:0] bit_mask, int unsigned limit, string what,
                          output bit seen);
    int unsigned waited;
    u_apb.write(12'h024, bit_mask);
    tick(3);
    waited = 0;
    while (irq !== 1'b1 && waited < limit && error_count == 0) begin
      tick();
      waited++;
    end
    seen = irq === 1'b1;
    if (!seen) fail($sformatf("%s did not happen within %0d cycles", what, limit));
    u_apb.write(12'h020, bit_mask);
    u_apb.write(12'h024, 32'h0);
  endtask

  // A quiescing region spends a held credit on a set the walk has passed; the line must be
  // recalled before the region is isolated
  task automatic test_quiesce_credit_behind_walk();
    cha_line_t line;
    bit seen;
    logic [APB_DATA_W-1:0] state;
    start();
    quiet_knobs();
    enable_region(0);
    enable_region(1);
    line = line_at('h50000 + 5);
    if (region[1].credits != REGION_CREDITS) fail("region 1 does not hold all its credits");

    note("quiesce region 1 while it is idle, then read-own a line of set 5 after 40 cycles");
    u_apb.write(u_apb.region_reg(1, 12'h004), 32'h1);
    tick(40);
    region_do(1, OP_READ_OWN, line);
    wait_region_state(1, line, OWN_CLEAN);
    void'(region[1].store(line));
    note($sformatf("region 1 owns line 0x%0h dirty, set %0d", line, line_set(line)));
    wait_irq(32'h1 << 1, 40000, "the quiesce of region 1", seen);
    u_monitor.set_region_active(1, 0);
    u_apb.read(u_apb.region_reg(1, 12'h000), state);
    if (state[1:0] != REGION_ISOLATED)
      fail($sformatf("region 1 STATE 0x%0h after quiesce done, expected isolated", state));
    if (region[1].held_lines() != 0)
      fail($sformatf(
           "region 1 isolated while it still owns line 0x%0h (%s)",
           line,
           region[1].state_of(
               line
           ).name()
           ));

    note("reload region 1, re-enable it and read the line from the host");
    region[1].reset();
    ref_model.forget_region(1);
    enable_region(1);
    host_do(OP_READ_SHARED, line);
    wait_idle("host read after the reload");
    flush_and_compare();
  endtask

  // A completion queued for a region that does not accept it must never reach the
  // accelerator loaded after a quiesce or a failure
  task automatic test_reload_stale_response();
    cha_line_t first;
    cha_line_t second;
    cha_line_t third;
    cha_line_t fourth;
    bit seen;
    logic [APB_DATA_W-1:0] state;
    longint unsigned failed_at;
    start();
    quiet_knobs();
    enable_region(1);
    fourth = fresh_line();
    first  = fresh_line();
    second = fresh_line();
    third  = fresh_line();

    note("quiesce: region 1 holds its response ready low with an evict completion queued");
    region_do(1, OP_READ_OWN, first);
    wait_region_state(1, first, OWN_CLEAN);
    region[1].rsp_ready_pct = 0;
    region_do(1, OP_EVICT, first);
    tick(30);
    u_apb.write(u_apb.region_reg(1, 12'h004), 32'h1);
    tick(1500);
    u_apb.read(u_apb.region_reg(1, 12'h000), state);
    if (state[1:0] != REGION_QUIESCING)
      fail($sformatf(
           "region 1 STATE 0x%0h with a completion still queued, expected quiescing", state));
    region[1].rsp_ready_pct = 100;
    wait_irq(32'h1 << 1, 40000, "the quiesce of region 1", seen);
    u_monitor.set_region_active(1, 0);
    if (!region[1].idle()) fail("region 1 isolated before its evict completion arrived");

    note("the reloaded accelerator reuses the evict's txn_id for a writeback");
    region[1].reset();
    ref_model.forget_region(1);
    enable_region(1);
    region_do(1, OP_READ_OWN, second);
    wait_region_state(1, second, OWN_CLEAN);
    void'(region[1].store(second));
    region_do(1, OP_WRITEBACK, second);
    wait_idle("writeback of the reloaded region");

    note("failure: the same queued completion, then a recall of another line times out");
    u_apb.write(12'h010, 32'd300);
    region[1].restart_ids();
    region_do(1, OP_READ_OWN, first);
    region_do(1, OP_READ_OWN, fourth);
    wait_region_state(1, first, OWN_CLEAN);
    wait_region_state(1, fourth, OWN_CLEAN);
    region[1].rsp_ready_pct = 0;
    region_do(1, OP_EVICT, first);
    tick(30);
    region[1].hang = 1;
    ref_model.set_hung(1, 1);
    u_apb.write(12'h024, 32'h1 << 5);
    host_do(OP_READ_UNIQUE, fourth);
    watch_failure(1, 5000, failed_at);
    region[1].hang = 0;
    ref_model.set_hung(1, 0);
    u_apb.write(12'h020, 32'h1 << 5);
    wait_irq(32'h1 << 9, 40000, "the scrub of region 1", seen);
    region[1].reset();
    region[1].rsp_ready_pct = 100;
    enable_region(1);
    region_do(1, OP_READ_OWN, third);
    wait_region_state(1, third, OWN_CLEAN);
    void'(region[1].store(third));
    region_do(1, OP_WRITEBACK, third);
    wait_idle("writeback after the failure");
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

  // Answers and data that no transaction expects are taken, dropped, counted and logged
  task automatic test_unexpected_messages();
    logic [APB_DATA_W-1:0] status;
    start();
    quiet_knobs();
    enable_region(0);

    note("acknowledge from region 0 for an idle tracker");
    ref_model.unexpected_allowed = 1;
    region[0].push_rsp(RSP_ACK, 8'd7, KIND_ACK);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd1, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, 0, 7, '0, 1, "acknowledge for an idle tracker");

    note("snoop answer from the host with no snoop open");
    ref_model.unexpected_allowed = 1;
    host.push_rsp(RSP_SNP_ACK, 8'd9, KIND_SNOOP);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd2, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, HOST_PORT, 9, '0, 1, "snoop answer with no snoop open");

    note("a completion opcode sent by region 0");
    ref_model.unexpected_allowed = 1;
    region[0].push_rsp(RSP_COMP, 8'd3, KIND_ACK);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd3, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_RSP, 0, 3, '0, 1, "completion opcode from a requester");

    note("two data beats from region 0 for a tracker that asked for none");
    ref_model.unexpected_allowed = 2;
    region[0].push_line(8'd12, random_line(), '0, '1, KIND_DATA);
    tick(30);
    u_apb.read_expect(12'h044, '1, 32'd5, "DROP_UNEXPECTED");
    expect_log(ERR_UNEXP_DATA, 0, 12, '0, 1, "data beat for no data request");
    u_apb.read(12'h030, status);
    if (status[7:0] != 0) expect_log(ERR_UNEXP_DATA, 0, 12, '0, 1, "second unexpected beat");
    if (ref_model.unexpected_allowed != 0)
      fail("an unexpected message did not reach the home (testbench)");

    note("ordinary traffic afterwards");
    host.pool = make_pool(32, 'h5000, 256);
    region[0].pool = make_pool(32, 'h5000, 256);
    host.random_on = 1;
    region[0].random_on = 1;
    tick(3000);
    flush_and_compare();
  endtask

  // Random traffic with RPOISON and RRESP errors injected on memory reads
  task automatic test_mem_errors_random();
    start();
    enable_region(0);
    enable_region(1);
    noisy_knobs();
    u_memory.rpoison_pct = 3;
    u_memory.rresp_error_pct = 1;
    host.pool = make_pool(64, 'h700, 256);
    host.issue_pct = 40;
    host.random_on = 1;
    for (int r = 0; r < 2; r++) begin
      region[r].pool = host.pool;
      region[r].issue_pct = 40;
      region[r].random_on = 1;
    end
    for (int chunk = 0; chunk < 10 && error_count == 0; chunk++) begin
      tick(1000);
      note($sformatf(
           "%0d grants checked, %0d memory reads", ref_model.grants_checked, u_memory.reads_accepted
           ));
    end
    u_memory.rpoison_pct = 0;
    u_memory.rresp_error_pct = 0;
    quiet_knobs();
    flush_and_compare();
  endtask

  // Ingress rate: a host burst, then a burst from all five sources
  task automatic test_ingress_rate();
    // Bursts fit the general trackers, since the target holds while one is free
    localparam int unsigned BURST = NUM_GENERAL;
    localparam int unsigned REGION_SHARE = 6;
    localparam int unsigned HOST_SHARE = NUM_GENERAL - NUM_REGIONS * REGION_SHARE;
    longint unsigned first;
    longint unsigned last;
    longint unsigned start_count;
    longint unsigned presented;
    int unsigned total;
    real rate;
    start();
    quiet_knobs();

    note("host burst of read misses to different lines");
    start_count = host_accepts;
    @(negedge clk);
    for (int i = 0; i < BURST; i++) host_do(OP_READ_SHARED, fresh_line());
    watch_host_burst(start_count, BURST, first, last);
    rate = real'(BURST) / real'(last - first + 1);
    note($sformatf("%0d host requests taken from cycle %0d to %0d", BURST, first, last));
    measure("ingress_host_burst", rate, "requests/cycle", "1 request per cycle");
    if (rate < INGRESS_TARGET)
      fail($sformatf("host burst taken at %0.3f requests per cycle", rate));
    wait_idle("the host burst");

    // Every region sends 6 requests while the host presents a longer burst; the host's
    // last request is then the last one taken, so its handshake closes the count
    note($sformatf(
         "burst from all five sources: %0d per region, %0d from the host", REGION_SHARE, HOST_SHARE
         ));
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    tick(20);
    start_count = host_accepts;
    @(negedge clk);
    for (int r = 0; r < NUM_REGIONS; r++)
      for (int i = 0; i < REGION_SHARE; i++) region_do(r, OP_READ_OWN, fresh_line());
    for (int i = 0; i < HOST_SHARE; i++) host_do(OP_READ_SHARED, fresh_line());
    @(posedge clk);
    presented = cycle + 1;
    watch_host_burst(start_count, HOST_SHARE, first, last);
    total = NUM_REGIONS * REGION_SHARE + HOST_SHARE;
    rate  = real'(total) / real'(last - presented + 1);
    note($sformatf(
         "%0d requests presented from cycle %0d, last host request taken at cycle %0d",
         total,
         presented,
         last
         ));
    measure("ingress_five_sources", rate, "requests/cycle", "1 request per cycle");
    if (rate < INGRESS_TARGET)
      fail($sformatf("five-source burst taken at %0.3f requests per cycle", rate));
    wait_idle("the five-source burst");
    flush_and_compare();
  endtask

  // R-channel occupancy from the first R beat to the last
  task automatic run_r_stream(bit with_writes, int unsigned reads, output real busy);
    cha_line_t granted[$];
    cha_line_t wb_lines[$];
    int unsigned issued;
    int unsigned wb_issued;
    int unsigned completed_reads;
    longint unsigned first_beat;
    longint unsigned last_beat;
    longint unsigned beats_before;
    longint unsigned beats;
    int unsigned r_next;
    cha_line_t line;
    issued = 0;
    wb_issued = 0;
    completed_reads = 0;
    r_first_beat = 0;
    r_last_beat = 0;
    beats_before = r_beats;
    r_next = 0;
    while ((issued < reads || !all_idle()) && error_count == 0 && cycle < 350000) begin
      // Reads from every port to lines nobody holds
      if (issued < reads && host.req_q.size() < 4) begin
        line = fresh_line();
        host_do(with_writes ? OP_READ_UNIQUE : OP_READ_SHARED, line);
        granted.push_back(line);
        issued++;
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (issued < reads && region[r].req_q.size() < 2 && region[r].outstanding < 8) begin
          region_do(r, OP_READ_OWN, fresh_line());
          issued++;
        end
      end

      // Write back every second line the host got Unique
      if (with_writes) begin
        while (granted.size() != 0 && host.state_of(
            granted[0]
        ) == HOST_E) begin
          line = granted.pop_front();
          completed_reads++;
          if (completed_reads % 2 == 0) begin
            void'(host.store(line));
            wb_lines.push_back(line);
          end
        end
        if (wb_lines.size() != 0 && host.req_q.size() < 6) begin
          host_do(OP_WRITEBACK, wb_lines.pop_front());
          wb_issued++;
        end
      end
      tick();
    end
    first_beat = r_first_beat;
    last_beat = r_last_beat;
    beats = r_beats - beats_before;
    busy = real'(beats) / real'(last_beat - first_beat + 1);
    note($sformatf(
         "%0d reads and %0d writebacks, %0d R beats from cycle %0d to %0d",
         issued,
         wb_issued,
         beats,
         first_beat,
         last_beat
         ));
  endtask

  task automatic test_r_busy(bit with_writes);
    real busy;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);
    run_r_stream(with_writes, 2000, busy);
    measure(with_writes ? "r_busy_mixed" : "r_busy_read", 100.0 * busy, "% of cycles",
            "at least 90%");
    if (busy < R_BUSY_TARGET)
      fail($sformatf("R channel busy %0.1f%% of cycles, below 90%%", 100.0 * busy));
    flush_and_compare();
  endtask

  // R-channel occupancy with the filter full in the sets used, so every miss makes a victim
  function automatic cha_line_t full_set_line(int unsigned k);
    localparam int unsigned FULL_SETS = 32;
    return line_at('h40000 + 100 + (k % FULL_SETS) + (k / FULL_SETS) * SF_SETS);
  endfunction

  task automatic test_r_busy_full_filter();
    localparam int unsigned PREFILL = 32 * SF_WAYS;
    localparam int unsigned READS = 2000;
    int unsigned next;
    int unsigned issued;
    longint unsigned beats_before;
    real busy;
    start();
    quiet_knobs();
    for (int r = 0; r < NUM_REGIONS; r++) enable_region(r);

    note("regions fill 32 filter sets with 16 owned lines each");
    for (next = 0; next < PREFILL && error_count == 0; next++) begin
      region_do(next % NUM_REGIONS, OP_READ_OWN, full_set_line(next));
      while (region[next%NUM_REGIONS].req_q.size() > 4) tick();
    end
    wait_idle("the filter fill", 100000);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].delay_min[KIND_SNOOP] = 20;
      region[r].delay_max[KIND_SNOOP] = 20;
    end

    note("2,000 read misses from every port into the full sets, recall answers after 20 cycles");
    issued = 0;
    r_first_beat = 0;
    r_last_beat = 0;
    beats_before = r_beats;
    while ((issued < READS || !all_idle()) && error_count == 0 && cycle < 350000) begin
      if (issued < READS && host.req_q.size() < 4) begin
        host_do(OP_READ_SHARED, full_set_line(next++));
        issued++;
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (issued < READS && region[r].req_q.size() < 2 && region[r].outstanding < 8) begin
          region_do(r, OP_READ_OWN, full_set_line(next++));
          issued++;
        end
      end
      tick();
    end
    busy = real'(r_beats - beats_before) / real'(r_last_beat - r_first_beat + 1);
    note($sformatf(
         "%0d reads, %0d R beats from cycle %0d to %0d, %0d host snoops",
         issued,
         r_beats - beats_before,
         r_first_beat,
         r_last_beat,
         host.snoops_seen.size()
         ));
    measure("r_busy_full_filter", 100.0 * busy, "% of cycles", "at least 90%");
    if (busy < R_BUSY_TARGET)
      fail($sformatf(
           "R channel busy %0.1f%% of cycles with the filter full, below 90%%", 100.0 * busy));
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].delay_min[KIND_SNOOP] = 0;
      region[r].delay_max[KIND_SNOOP] = 0;
    end
    flush_and_compare();
  endtask

  // Unconflicted misses on an idle home: request taken to ARVALID
  task automatic test_miss_to_ar();
    cha_line_t lines[$];
    cha_line_t burst[$];
    longint unsigned distance;
    longint unsigned worst;
    longint unsigned total;
    start();
    quiet_knobs();
    for (int i = 0; i < 32 && error_count == 0; i++) begin
      lines.push_back(fresh_line());
      host_do(OP_READ_SHARED, lines[$]);
      wait_idle("a single miss");
      tick(20);
    end
    worst = 0;
    total = 0;
    foreach (lines[i]) begin
      if (!ar_first_valid.exists(lines[i]) || !host_accept_cycle.exists(lines[i])) begin
        fail($sformatf("miss to line 0x%0h was not seen on AR", lines[i]));
        continue;
      end
      distance = ar_first_valid[lines[i]] - host_accept_cycle[lines[i]];
      total += distance;
      if (distance > worst) worst = distance;
    end
    measure("miss_to_ar_worst", real'(worst), "cycles", "within 8 cycles");
    measure("miss_to_ar_mean", real'(total) / real'(lines.size()), "cycles", "within 8 cycles");
    if (worst > MISS_TO_AR_TARGET)
      fail($sformatf("an unconflicted miss reached AR after %0d cycles", worst));

    // For information: the same figure under a back-to-back burst
    for (int i = 0; i < 32; i++) begin
      burst.push_back(fresh_line());
      host_do(OP_READ_SHARED, burst[$]);
    end
    wait_idle("the burst");
    worst = 0;
    foreach (burst[i]) begin
      if (!ar_first_valid.exists(burst[i])) continue;
      distance = ar_first_valid[burst[i]] - host_accept_cycle[burst[i]];
      if (distance > worst) worst = distance;
    end
    measure("miss_to_ar_burst_worst", real'(worst), "cycles", "information only");
    flush_and_compare();
  endtask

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
    localparam int unsigned BURST = NUM_GENERAL - NUM_REGIONS;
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

  // Reset in mid-traffic with the neighbours reset too, then traffic again
  task automatic test_reset_mid_traffic();
    start();
    enable_region(0);
    noisy_knobs();
    host.pool = make_pool(64, 'h400, 256);
    region[0].pool = host.pool;
    host.issue_pct = 50;
    region[0].issue_pct = 50;
    host.random_on = 1;
    region[0].random_on = 1;
    tick(3000);
    note($sformatf(
         "reset with %0d host and %0d region requests outstanding",
         host.outstanding,
         region[0].outstanding
         ));
    apply_reset(20);
    wait_filter_clear();
    enable_region(0);
    tick(4000);
    quiet_knobs();
    flush_and_compare();
  endtask

  task automatic expect_log(cha_err_e code, int unsigned port, int unsigned txn_id,
                            logic [ADDR_W-1:0] addr, bit request_record, string what);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    u_apb.read(12'h030, status);
    u_apb.read(12'h034, info);
    u_apb.read(12'h038, addr_lo);
    u_apb.read(12'h03c, addr_hi);
    if (status[7:0] == 0 || !info[31]) begin
      fail($sformatf("%s: no error log record", what));
      return;
    end
    if (info[3:0] != code)
      fail($sformatf("%s: log code %0d, expected %s", what, info[3:0], code.name()));
    if (request_record && (info[6:4] != port || info[23:16] != txn_id[7:0]))
      fail($sformatf(
           "%s: log port %0d txn_id %0d, expected port %0d txn_id %0d",
           what,
           info[6:4],
           info[23:16],
           port,
           txn_id
           ));
    if ({addr_hi[15:0], addr_lo[31:OFFSET_W]} != addr[ADDR_W-1:OFFSET_W])
      fail($sformatf("%s: log address 0x%0h, expected 0x%0h", what, {addr_hi[15:0], addr_lo}, addr
           ));
    u_apb.write(12'h040, 32'h1);
  endtask

  task automatic error_case(int unsigned port, cha_opcode_e opcode, logic [ADDR_W-1:0] addr,
                            cha_err_e code, string what);
    int unsigned id;
    if (port == HOST_PORT) begin
      host.issue_raw(opcode, addr);
      id = host.req_q[$].txn_id;
    end else begin
      region[port].issue_raw(opcode, addr);
      id = region[port].req_q[$].txn_id;
    end
    wait_idle(what);
    expect_log(code, port, id, addr, 1, what);
  endtask

  // Window, instance and opcode errors, registers, and memory errors
  task automatic test_errors();
    cha_line_t base;
    cha_line_t limit;
    cha_line_t window_line;
    cha_line_t outside_line;
    cha_line_t poisoned;
    cha_line_t failing;
    logic [ADDR_W-1:0] wrong;
    logic [APB_DATA_W-1:0] value;
    cha_line_t touched[$];
    cha_req_t stray;
    longint unsigned pulses;
    start();
    quiet_knobs();

    note("registers");
    u_apb.read_expect(12'h000, '1, ID_VALUE, "ID");
    u_apb.read_expect(12'h004, '1, {12'h0, 8'(NUM_VICTIMS), 8'(NUM_TRACKERS), 4'(NUM_REGIONS)},
                      "CONFIG");
    u_apb.read_expect(12'h010, 32'h00ffffff, 32'd4096, "TIMEOUT");
    u_apb.read_expect(12'h014, 32'h1f, WALK_MAX, "WALK_LIMIT");
    u_apb.read_expect(12'h12c, 32'hf, REGION_CREDITS, "region 0 CREDITS");
    u_apb.read(12'h0f0, value, 1);
    u_apb.write(12'h000, 32'h0, 1);
    u_apb.read_expect(12'h000, '1, ID_VALUE, "ID after a refused write");
    u_apb.read(12'h100 + 12'h040 * NUM_REGIONS, value, 1);
    u_apb.write(12'h024, IRQ_ERROR_LOGGED | IRQ_MEMORY_ERROR);

    base = line_at('h1000);
    limit = line_at('h10ff);
    window_line = line_at('h1010);
    outside_line = line_at('h2010);
    enable_region_window(0, base, limit);
    wrong = addr_of(line_at('h1020)) ^ (ADDR_W'(1) << OFFSET_W);

    note("host errors");
    error_case(HOST_PORT, OP_NONE, addr_of(line_at('h1001)), ERR_OPCODE, "host OP_NONE");
    error_case(HOST_PORT, OP_READ_OWN, addr_of(line_at('h1002)), ERR_OPCODE, "host OP_READ_OWN");
    error_case(HOST_PORT, OP_WRITE_PARTIAL, addr_of(line_at('h1003)), ERR_OPCODE,
               "host OP_WRITE_PARTIAL");
    error_case(HOST_PORT, cha_opcode_e'(4'h9), addr_of(line_at('h1004)), ERR_OPCODE,
               "host opcode 9");
    error_case(HOST_PORT, OP_READ_SHARED, wrong, ERR_INSTANCE, "host read-shared, wrong instance");
    error_case(HOST_PORT, OP_WRITEBACK, wrong, ERR_INSTANCE, "host writeback, wrong instance");
    error_case(HOST_PORT, OP_NONE, wrong, ERR_INSTANCE, "host OP_NONE, wrong instance");
    note("region errors");
    error_case(0, OP_READ_SHARED, addr_of(line_at('h1005)), ERR_OPCODE, "region read-shared");
    error_case(0, OP_CLEAN_UNIQUE, addr_of(line_at('h1006)), ERR_OPCODE, "region clean-unique");
    error_case(0, OP_READ_OWN, addr_of(outside_line), ERR_WINDOW,
               "region read-own outside_line windows");
    error_case(0, OP_WRITE_PARTIAL, addr_of(line_at('h2011)), ERR_WINDOW,
               "region write-partial outside_line windows");
    error_case(0, OP_WRITEBACK, addr_of(line_at('h2012)), ERR_WINDOW,
               "region writeback outside_line windows");
    error_case(0, OP_READ_OWN, wrong, ERR_INSTANCE, "region read-own, wrong instance");
    error_case(0, OP_READ_OWN, addr_of(line_at('h0fff)), ERR_WINDOW,
               "region read-own one line below the window");
    error_case(0, OP_READ_OWN, addr_of(line_at('h1100)), ERR_WINDOW,
               "region read-own one line above the window");
    u_apb.read_expect(12'h030, 32'hff, 32'h0, "ERRLOG_STATUS after popping every record");
    if (irq !== 1'b1) fail("irq_o low with the error-logged bit set and enabled");
    u_apb.write(12'h020, IRQ_ERROR_LOGGED);
    tick(2);
    if (irq !== 1'b0) fail("irq_o still high after clearing the error-logged bit");

    note("nothing touched: no memory access and no snoop for the refused lines");
    touched = '{
        line_at('h1001),
        line_at('h1002),
        line_at('h1003),
        line_at('h1004),
        line_at('h1005),
        line_at('h1006),
        outside_line,
        line_at('h2011),
        line_at('h2012),
        line_at('h0fff),
        line_at('h1100)
    };
    foreach (touched[i]) begin
      if (mem_reads.exists(touched[i]) || mem_writes.exists(touched[i]))
        fail($sformatf("refused request to line 0x%0h reached memory", touched[i]));
    end
    foreach (touched[i]) host_do(OP_READ_UNIQUE, touched[i]);
    wait_idle("host reads of the refused lines");
    foreach (touched[i]) begin
      for (int r = 0; r < NUM_REGIONS; r++)
      if (region[r].snoops_seen.exists(touched[i]))
        fail($sformatf("line 0x%0h refused to region %0d was recalled later", touched[i], r));
    end
    note("a legal region request window_line the window still works");
    region_do(0, OP_READ_OWN, window_line);
    wait_idle("region read-own in the window");
    if (region[0].state_of(window_line) != OWN_CLEAN) fail("legal region read-own was not granted");

    note("stale epoch and isolated region: dropped, counted and logged, no credit returned");
    stray = '0;
    stray.opcode = OP_READ_OWN;
    stray.txn_id = 8'd200;
    stray.addr = addr_of(line_at('h1030));
    stray.epoch = region_epoch_expected[0] ^ 2'b10;
    pulses = credit_pulses;
    @(negedge clk);
    g_region[0].u_region.send_forced(stray);
    tick(50);
    if (credit_pulses != pulses) fail("a credit came back for a request with a stale epoch");
    u_apb.read_expect(12'h130, '1, 32'h1, "region 0 DROP_STALE");
    expect_log(ERR_STALE_EPOCH, 0, 200, stray.addr, 1, "stale epoch");
    stray.txn_id = 8'd201;
    stray.epoch  = '0;
    @(negedge clk);
    g_region[1].u_region.send_forced(stray);
    tick(50);
    u_apb.read_expect(12'h174, '1, 32'h1, "region 1 DROP_ISOLATED");
    expect_log(ERR_ISOLATED, 1, 201, stray.addr, 1, "isolated region");
    if (mem_reads.exists(line_at('h1030))) fail("a dropped request reached memory");

    note("memory errors: RPOISON and RRESP");
    poisoned = fresh_line();
    failing = fresh_line();
    u_memory.inject_poison[poisoned] = 8'h05;
    host_do(OP_READ_SHARED, poisoned);
    wait_idle("poisoned read");
    if (!host.last_grant_poison.exists(poisoned) || host.last_grant_poison[poisoned] != 8'h05)
      fail("RPOISON on words 0 and 2 did not reach the host as poison on exactly those words");
    expect_log(ERR_MEM_POISON, 0, 0, addr_of(poisoned), 0, "RPOISON");
    u_memory.inject_rresp[failing] = 1;
    host_do(OP_READ_SHARED, failing);
    wait_idle("read with RRESP error");
    if (!host.last_grant_poison.exists(failing) || host.last_grant_poison[failing] != '1)
      fail("RRESP error did not deliver a fully poisoned line");
    expect_log(ERR_MEM_RRESP, 0, 0, addr_of(failing), 0, "RRESP");
    u_apb.read(12'h020, value);
    if (!value[18]) fail("IRQ_STATUS memory-error bit not set after an RRESP error");
    flush_and_compare();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases from dv/tests/cases

  function automatic longint unsigned parse_number(string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") return text.substr(2, text.len() - 1).atohex();
    return text.atoi();
  endfunction

  // Line state as the case files spell it
  function automatic string agent_state(int agent, cha_line_t line);
    if (agent == HOST_PORT) begin
      case (host.state_of(
          line
      ))
        HOST_I:  return "I";
        HOST_S:  return "S";
        HOST_E:  return "E";
        default: return "M";
      endcase
    end
    case (region[agent].state_of(
        line
    ))
      OWN_I: return "I";
      OWN_CLEAN: return "C";
      default: return "D";
    endcase
  endfunction

  // Failures inside a case are found by polling IRQ_STATUS, since a case does not say when
  bit case_running;
  bit watcher_rearm;
  logic [NUM_REGIONS-1:0] watcher_failed;

  // A failed region owes and is owed nothing; its model is reloaded empty
  task automatic handle_case_failure(int unsigned r, longint unsigned earliest);
    watcher_failed[r] = 1;
    ref_model.region_failed(r, earliest);
    ref_model.set_hung(r, 0);
    u_monitor.set_region_active(r, 0);
    region[r].fail_region();
  endtask

  task automatic failure_watcher();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] enables;
    longint unsigned seen_at;
    while (case_running && error_count == 0) begin
      // Watch the failed bits of the regions still alive through the interrupt, whose
      // rise is at most 2 cycles after the failure
      enables = '0;
      for (int r = 0; r < NUM_REGIONS; r++) if (!watcher_failed[r]) enables[4+r] = 1'b1;
      u_apb.write(12'h024, enables);
      tick(3);
      watcher_rearm = 0;
      while (case_running && !watcher_rearm && irq !== 1'b1 && error_count == 0) tick();
      if (!case_running || watcher_rearm || !rst_n) continue;
      seen_at = cycle;
      u_apb.read(12'h020, status);
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (status[4+r] && !watcher_failed[r]) begin
          note($sformatf(
               "region %0d failed by cycle %0d; its requests and holds are dropped", r, seen_at));
          handle_case_failure(r, seen_at - 3);
        end
      end
    end
  endtask

  // A request sent with its own epoch and no credit, which the home must drop
  task automatic send_stale_request(int unsigned r, cha_req_t req);
    region[r].forced_q.push_back(req);
  endtask

  // Register offsets by the names of the register map; region registers as rN.NAME
  function automatic int register_address(string name);
    int region;
    string field;
    case (name)
      "ID": return 'h000;
      "CONFIG": return 'h004;
      "TIMEOUT": return 'h010;
      "WALK_LIMIT": return 'h014;
      "IRQ_STATUS": return 'h020;
      "IRQ_ENABLE": return 'h024;
      "ERRLOG_STATUS": return 'h030;
      "ERRLOG_INFO": return 'h034;
      "ERRLOG_ADDR_LO": return 'h038;
      "ERRLOG_ADDR_HI": return 'h03c;
      "DROP_UNEXPECTED": return 'h044;
      default: ;
    endcase
    if (name.len() < 4 || name.getc(0) != "r" || name.getc(2) != ".") return -1;
    region = int'(name.getc(1)) - int'("0");
    if (region < 0 || region >= NUM_REGIONS) return -1;
    field = name.substr(3, name.len() - 1);
    case (field)
      "STATE": return 'h100 + 'h40 * region;
      "WIN_ENABLE": return 'h128 + 'h40 * region;
      "CREDITS": return 'h12c + 'h40 * region;
      "DROP_STALE": return 'h130 + 'h40 * region;
      "DROP_ISOLATED": return 'h134 + 'h40 * region;
      default: return -1;
    endcase
  endfunction

  // Poll a region's STATE until it reads the named state; isolation or failure ends what
  // the reference model expects of the region
  task automatic wait_region_state_named(int unsigned r, string name, int line_number);
    cha_region_state_e want;
    logic [APB_DATA_W-1:0] state;
    int unsigned waited;
    case (name)
      "isolated": want = REGION_ISOLATED;
      "active": want = REGION_ACTIVE;
      "quiescing": want = REGION_QUIESCING;
      "failed": want = REGION_FAILED;
      default: begin
        fail($sformatf("case line %0d: unknown region state %s", line_number, name));
        return;
      end
    endcase
    waited = 0;
    u_apb.read(u_apb.region_reg(r, 12'h000), state);
    while (state[1:0] != want && waited < IDLE_LIMIT && error_count == 0) begin
      tick(4);
      waited += 8;
      u_apb.read(u_apb.region_reg(r, 12'h000), state);
    end
    if (state[1:0] != want) begin
      fail($sformatf(
           "case line %0d: hang, region %0d not %s after %0d cycles", line_number, r, name, waited
           ));
      return;
    end
    if (want == REGION_FAILED && !watcher_failed[r]) handle_case_failure(r, 0);
    if (want == REGION_ISOLATED || want == REGION_FAILED) u_monitor.set_region_active(r, 0);
  endtask

  // Agent number of a case-file word: regions by number, the host as HOST_PORT, else -1
  function automatic int parse_agent(string word);
    int number;
    if (word == "host") return HOST_PORT;
    if (word.len() != 2 || word.getc(0) != "r") return -1;
    number = int'(word.getc(1)) - int'("0");
    if (number < 0 || number >= NUM_REGIONS) return -1;
    return number;
  endfunction

  function automatic bit agent_busy(int agent, cha_line_t line);
    if (agent == HOST_PORT) return host.busy(line);
    return region[agent].busy(line);
  endfunction

  task automatic run_case(string name);
    int unsigned commands;
    cha_req_t stray;
    logic [APB_DATA_W-1:0] value;
    string dirs[$];
    string path;
    string text;
    string words[8];
    int count;
    int fd;
    int line_number;
    cha_line_t names[string];
    int agent;
    int unsigned waited;
    string why;
    bit ok;
    answer_kind_e kind;
    cha_opcode_e opcode;
    if ($value$plusargs("case_dir=%s", path)) dirs.push_back(path);
    dirs.push_back("dv/tests/cases");
    dirs.push_back("../dv/tests/cases");
    dirs.push_back("../../dv/tests/cases");
    dirs.push_back("../../../dv/tests/cases");
    fd = 0;
    foreach (dirs[i]) begin
      if (fd == 0) begin
        path = {dirs[i], "/", name, ".case"};
        fd   = $fopen(path, "r");
      end
    end
    if (fd == 0) begin
      fail($sformatf("case file %s.case not found", name));
      return;
    end
    note($sformatf("running case %s", path));
    start();
    quiet_knobs();
    case_running   = 1;
    watcher_failed = '0;
    fork
      failure_watcher();
    join_none
    line_number = 0;
    commands = 0;
    while (!$feof(
        fd
    ) && error_count == 0) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      line_number++;
      for (int i = 0; i < text.len(); i++) begin
        if (text.getc(i) == "#") begin
          text = text.substr(0, i - 1);
          break;
        end
      end
      foreach (words[i]) words[i] = "";
      count = $sscanf(
          text,
          "%s %s %s %s %s %s %s %s",
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7]
      );

      // Count the words found; some simulators return -1 once the line runs out of words
      count = 0;
      foreach (words[i]) if (words[i] != "") count = i + 1;
      if (count == 0) continue;
      commands++;
      why   = "";
      agent = parse_agent(words[0]);
      if (words[0] == "line") begin
        names[words[1]] = line_at(parse_number(words[2]));
      end else if (words[0] == "enable") begin
        for (int i = 1; i < count; i++) begin
          // A re-enabled region is watched again, from a cleared failed bit
          agent = words[i].atoi();
          if (agent < NUM_REGIONS && watcher_failed[agent]) begin
            u_apb.write(12'h020, 32'h1 << (4 + agent));
            watcher_failed[agent] = 0;
            watcher_rearm = 1;
          end
          // A region enabled after a failure is a new accelerator: nothing held, nothing queued
          if (agent < NUM_REGIONS && region[agent].failed) begin
            region[agent].reset();
            for (int k = 0; k < NUM_KINDS; k++) region[agent].hold[k] = 0;
          end
          enable_region(agent);
        end
      end else if (words[0] == "wait") begin
        tick(words[1].atoi());
      end else if (words[0] == "wait_idle") begin
        wait_idle($sformatf("case line %0d", line_number));
      end else if (words[0] == "reset") begin
        watcher_failed = '0;
        apply_reset(10);
        wait_filter_clear();
        watcher_rearm = 1;
      end else if (words[0] == "timeout") begin
        u_apb.write(12'h010, words[1].atoi());
      end else if (words[0] == "walk_limit") begin
        u_apb.write(12'h014, words[1].atoi());
      end else if (words[0] == "read_reg" || words[0] == "expect_reg") begin
        if (register_address(words[1]) < 0) why = $sformatf("unknown register %s", words[1]);
        else begin
          u_apb.read(12'(register_address(words[1])), value);
          note($sformatf("case line %0d: %s reads 0x%08h", line_number, words[1], value));
          if (words[0] == "expect_reg" && value != 32'(parse_number(words[2])))
            fail($sformatf(
                 "case line %0d: %s reads 0x%08h, expected 0x%08h",
                 line_number,
                 words[1],
                 value,
                 32'(parse_number(
                     words[2]
                 ))
                 ));
        end
      end else if (words[0] == "quiesce") begin
        agent = words[1].atoi();
        if (words[1].len() == 0 || agent >= NUM_REGIONS) why = "bad region";
        else u_apb.write(u_apb.region_reg(agent, 12'h004), 32'h1);
      end else if (words[0] == "wait_region") begin
        agent = words[1].atoi();
        if (words[1].len() == 0 || agent >= NUM_REGIONS) why = "bad region";
        else wait_region_state_named(agent, words[2], line_number);
      end else if (words[0] == "mem") begin
        if (words[1] == "read_latency") u_memory.read_latency = words[2].atoi();
        else if (words[1] == "write_latency") u_memory.write_latency = words[2].atoi();
        else if (words[1] == "rresp_error" && names.exists(words[2]))
          u_memory.inject_rresp_beats[names[words[2]]] = BEATS'(1) << words[3].atoi();
        else if (words[1] == "bresp_error" && names.exists(words[2]))
          u_memory.inject_bresp[names[words[2]]] = 1;
        else why = "unknown memory knob or line";
      end else if (words[0] == "wait_snoop" || words[0] == "wait_state") begin
        agent = parse_agent(words[1]);
        if (agent < 0 || !names.exists(words[2])) why = "bad agent or line";
        else begin
          waited = 0;
          ok = 0;
          while (!ok && waited < IDLE_LIMIT && error_count == 0) begin
            if (words[0] == "wait_snoop") begin
              ok = (agent == HOST_PORT) ? host.snoops_seen.exists(names[words[2]]) :
                  region[agent].snoops_seen.exists(names[words[2]]);
            end else begin
              ok = !agent_busy(agent, names[words[2]]) &&
                  agent_state(agent, names[words[2]]) == words[3];
            end
            if (!ok) begin
              tick();
              waited++;
            end
          end
          if (!ok && error_count == 0)
            fail($sformatf(
                 "case line %0d: hang, %s not reached after %0d cycles",
                 line_number,
                 words[0],
                 waited
                 ));
        end
      end else if (agent >= 0) begin
        kind = KIND_SNOOP;
        if (words[2] == "data") kind = KIND_DATA;
        else if (words[2] == "ack") kind = KIND_ACK;
        if ((words[1] == "hold" || words[1] == "release") && words[2] == "response") begin
          if (agent == HOST_PORT) host.rsp_ready_pct = (words[1] == "hold") ? 0 : 100;
          else region[agent].rsp_ready_pct = (words[1] == "hold") ? 0 : 100;
        end else if (words[1] == "stall" || words[1] == "unstall") begin
          if (words[2] != "snoop") why = "only snoops can be stalled";
          else if (agent == HOST_PORT) host.snp_ready_pct = (words[1] == "stall") ? 0 : 100;
          else region[agent].snp_ready_pct = (words[1] == "stall") ? 0 : 100;
        end else if (words[1] == "hold" || words[1] == "release") begin
          if (agent == HOST_PORT) host.set_hold(kind, words[1] == "hold");
          else begin
            // A region holding answers may time out, so a grant of its line may come lost
            region[agent].set_hold(kind, words[1] == "hold");
            ref_model.set_hung(agent,
                               region[agent].hold[KIND_SNOOP] ||
                                          region[agent].hold[KIND_DATA] ||
                                          region[agent].hold[KIND_ACK]);
          end
        end else if (words[1] == "stale") begin
          if (agent == HOST_PORT) why = "only regions carry an epoch";
          else if (words[2] == "req") begin
            if (!names.exists(words[3])) why = $sformatf("line %s not named", words[3]);
            else begin
              stray = '0;
              stray.opcode = OP_READ_OWN;
              stray.txn_id = 8'd250;
              stray.addr = addr_of(names[words[3]]);
              stray.epoch = cha_epoch_t'(words[4].atoi());
              send_stale_request(agent, stray);
            end
          end else if (words[2] == "rsp")
            region[agent].push_stale_rsp(cha_epoch_t'(words[3].atoi()));
          else if (words[2] == "dat") region[agent].push_stale_dat(cha_epoch_t'(words[3].atoi()));
          else why = "stale needs req, rsp or dat";
        end else if (words[1] == "delay") begin
          if (agent == HOST_PORT) begin
            host.delay_min[kind] = words[3].atoi();
            host.delay_max[kind] = words[3].atoi();
          end else begin
            region[agent].delay_min[kind] = words[3].atoi();
            region[agent].delay_max[kind] = words[3].atoi();
          end
        end else if (!names.exists(words[2])) begin
          why = $sformatf("line %s not named", words[2]);
        end else if (words[1] == "store") begin
          ok = (agent == HOST_PORT) ? host.store(names[words[2]]) :
              region[agent].store(names[words[2]]);
          if (!ok) why = "store to a line not held Unique or Owned";
        end else begin
          opcode = OP_NONE;
          if (words[1] == "rs") opcode = OP_READ_SHARED;
          else if (words[1] == "ru") opcode = OP_READ_UNIQUE;
          else if (words[1] == "cu") opcode = OP_CLEAN_UNIQUE;
          else if (words[1] == "wb") opcode = OP_WRITEBACK;
          else if (words[1] == "ev") opcode = OP_EVICT;
          else if (words[1] == "ro") opcode = OP_READ_OWN;
          else if (words[1] == "wp") opcode = OP_WRITE_PARTIAL;
          if (opcode == OP_NONE) why = $sformatf("unknown command %s", words[1]);
          else if (agent == HOST_PORT) void'(host.issue(opcode, names[words[2]], why));
          else void'(region[agent].issue(opcode, names[words[2]], why));
        end
      end else begin
        why = $sformatf("unknown command %s", words[0]);
      end
      if (why != "") fail($sformatf("case %s line %0d: %s", name, line_number, why));
    end
    $fclose(fd);
    case_running = 0;
    tick(8);
    if (commands == 0) fail($sformatf("case file %s holds no command", path));
    note($sformatf("%0d case commands run", commands));
    flush_and_compare();
  endtask

  // ---------------------------------------------------------------------------
  // Test selection, watchdog and verdict

  task automatic run_test();
    case (test_name)
      "reset_first_cycle": test_reset_first_cycle();
      "host_basic": test_host_basic();
      "region_basic": test_region_basic();
      "mixed_random": test_mixed_random();
      "ingress_rate": test_ingress_rate();
      "r_busy_read": test_r_busy(0);
      "r_busy_mixed": test_r_busy(1);
      "r_busy_full_filter": test_r_busy_full_filter();
      "miss_to_ar": test_miss_to_ar();
      "write_partial_order": test_write_partial_order();
      "tracker_reuse": test_tracker_reuse();
      "raw_order": test_raw_order();
      "conflicted_no_lookup": test_conflicted_no_lookup();
      "reset_mid_traffic": test_reset_mid_traffic();
      "errors": test_errors();
      "hot_lines": test_hot_lines();
      "unexpected_messages": test_unexpected_messages();
      "mixed_random_all_regions": test_mixed_random_all_regions();
      "quiesce_credit_behind_walk": test_quiesce_credit_behind_walk();
      "reload_stale_response": test_reload_stale_response();
      "fail_before_data": test_fail_before_data();
      "poison_partial_write": test_poison_partial_write();
      "drain": test_drain();
      "drain_loaded": test_drain_loaded();
      "region_failure": test_region_failure();
      "quiesce_reenable": test_quiesce_reenable();
      "filter_overflow": test_filter_overflow();
      "mem_errors_random": test_mem_errors_random();
      default: begin
        if (test_name.len() > 5 && test_name.substr(0, 4) == "case_")
          run_case(test_name.substr(5, test_name.len() - 1));
        else fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  task automatic watchdog();
    longint unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = WATCHDOG_CYCLES;
    while (cycle < limit && error_count == 0) tick();
    if (error_count == 0) fail($sformatf("watchdog: test still running after %0d cycles", limit));
    else tick(STOP_AFTER_ERROR);
  endtask

  initial begin
    int unsigned strap;
    rst_n = 1'b0;
    test_done = 0;
    next_fresh_index = 'h100000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "host_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_random(seed);
    if (!$value$plusargs("instance=%d", strap)) strap = seed % 4;
    instance_id_strap = INSTANCE_W'(strap);
    instance_id = instance_id_strap;
    build();
    for (int r = 0; r < NUM_REGIONS; r++) region_epoch_expected[r] = 0;
    $display("TEST %s starting: seed %0d, instance %0d", test_name, seed, instance_id);
    fork
      run_test();
      watchdog();
    join_any
    test_done = 1;
    if (error_count == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED: %s", test_name, first_error);
      $error("TEST %s FAILED", test_name);
    end
    $finish;
  end

endmodule
