// Region cache joined to the home agent

module cha_sys_tb;

  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_sys_tb_pkg::*;

  localparam real CLK_PERIOD_NS = 3.0;
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned IDLE_LIMIT = 40000;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic fab_clk;
  logic fab_rst_n;
  real fab_ratio = 0.9;
  real fab_phase = 0.0;
  bit fab_clk_run = 1;
  longint unsigned watchdog_limit = 400000;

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

  // Region ports of the home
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

  // Home ports of the cache
  logic [RC_HOMES-1:0] home_req_valid;
  cha_req_t [RC_HOMES-1:0] home_req;
  logic [RC_HOMES-1:0] home_credit;
  logic [RC_HOMES-1:0][EPOCH_W-1:0] home_epoch;
  logic [RC_HOMES-1:0] home_snp_valid;
  logic [RC_HOMES-1:0] home_snp_ready;
  cha_snp_t [RC_HOMES-1:0] home_snp;
  logic [RC_HOMES-1:0] home_rsp_in_valid;
  logic [RC_HOMES-1:0] home_rsp_in_ready;
  cha_rsp_t [RC_HOMES-1:0] home_rsp_in;
  logic [RC_HOMES-1:0] home_rsp_out_valid;
  logic [RC_HOMES-1:0] home_rsp_out_ready;
  cha_rsp_t [RC_HOMES-1:0] home_rsp_out;
  logic [RC_HOMES-1:0] home_dat_in_valid;
  logic [RC_HOMES-1:0] home_dat_in_ready;
  cha_dat_t [RC_HOMES-1:0] home_dat_in;
  logic [RC_HOMES-1:0] home_dat_out_valid;
  logic [RC_HOMES-1:0] home_dat_out_ready;
  cha_dat_t [RC_HOMES-1:0] home_dat_out;

  // Accelerator port
  logic acc_req_valid;
  logic acc_req_ready;
  cha_rc_acc_req_t acc_req;
  logic acc_rsp_valid;
  logic acc_rsp_ready;
  cha_rc_acc_rsp_t acc_rsp;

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

  // Home registers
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
  logic home_irq;
  logic cache_irq;

  // Region port 0 of the home is the cache's home port 0
  assign region_req_valid[0] = home_req_valid[0];
  assign region_req[0] = home_req[0];
  assign home_credit[0] = region_credit[0];
  assign home_epoch[0] = region_epoch[0];
  assign home_snp_valid[0] = region_snp_valid[0];
  assign region_snp_ready[0] = home_snp_ready[0];
  assign home_snp[0] = region_snp[0];
  assign home_rsp_in_valid[0] = region_rsp_out_valid[0];
  assign region_rsp_out_ready[0] = home_rsp_in_ready[0];
  assign home_rsp_in[0] = region_rsp_out[0];
  assign region_rsp_in_valid[0] = home_rsp_out_valid[0];
  assign home_rsp_out_ready[0] = region_rsp_in_ready[0];
  assign region_rsp_in[0] = home_rsp_out[0];
  assign home_dat_in_valid[0] = region_dat_out_valid[0];
  assign region_dat_out_ready[0] = home_dat_in_ready[0];
  assign home_dat_in[0] = region_dat_out[0];
  assign region_dat_in_valid[0] = home_dat_out_valid[0];
  assign home_dat_out_ready[0] = region_dat_in_ready[0];
  assign region_dat_in[0] = home_dat_out[0];

  // The home's other region ports stay isolated and idle
  for (genvar r = 1; r < NUM_REGIONS; r++) begin : g_idle_region
    assign region_req_valid[r] = 1'b0;
    assign region_req[r] = '0;
    assign region_snp_ready[r] = 1'b1;
    assign region_rsp_in_valid[r] = 1'b0;
    assign region_rsp_in[r] = '0;
    assign region_rsp_out_ready[r] = 1'b1;
    assign region_dat_in_valid[r] = 1'b0;
    assign region_dat_in[r] = '0;
    assign region_dat_out_ready[r] = 1'b1;
  end

  // The cache's other home ports go to behavioural homes
  virtual cha_rc_home_if home_vif[RC_HOMES];

  for (genvar h = 1; h < RC_HOMES; h++) begin : g_model_home
    cha_rc_home_if u_home_if (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign u_home_if.req_valid = home_req_valid[h];
    assign u_home_if.req = home_req[h];
    assign home_credit[h] = u_home_if.credit;
    assign home_epoch[h] = u_home_if.epoch;
    assign home_snp_valid[h] = u_home_if.snp_valid;
    assign u_home_if.snp_ready = home_snp_ready[h];
    assign home_snp[h] = u_home_if.snp;
    assign home_rsp_in_valid[h] = u_home_if.rsp_in_valid;
    assign u_home_if.rsp_in_ready = home_rsp_in_ready[h];
    assign home_rsp_in[h] = u_home_if.rsp_in;
    assign u_home_if.rsp_out_valid = home_rsp_out_valid[h];
    assign home_rsp_out_ready[h] = u_home_if.rsp_out_ready;
    assign u_home_if.rsp_out = home_rsp_out[h];
    assign home_dat_in_valid[h] = u_home_if.dat_in_valid;
    assign u_home_if.dat_in_ready = home_dat_in_ready[h];
    assign home_dat_in[h] = u_home_if.dat_in;
    assign u_home_if.dat_out_valid = home_dat_out_valid[h];
    assign home_dat_out_ready[h] = u_home_if.dat_out_ready;
    assign u_home_if.dat_out = home_dat_out[h];

    initial home_vif[h] = u_home_if;
  end

  cha_rc_apb_if u_cache_apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Home agent, instance 0
  cha_top u_home (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .instance_id_i         (INSTANCE_W'(0)),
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
      .irq_o                 (home_irq)
  );

  // Region cache
  cha_rc_top u_cache (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fab_clk             (fab_clk),
      .fab_rst_n           (fab_rst_n),
      .acc_req_valid_i     (acc_req_valid),
      .acc_req_ready_o     (acc_req_ready),
      .acc_req_i           (acc_req),
      .acc_rsp_valid_o     (acc_rsp_valid),
      .acc_rsp_ready_i     (acc_rsp_ready),
      .acc_rsp_o           (acc_rsp),
      .home_req_valid_o    (home_req_valid),
      .home_req_o          (home_req),
      .home_credit_i       (home_credit),
      .home_epoch_i        (home_epoch),
      .home_snp_valid_i    (home_snp_valid),
      .home_snp_ready_o    (home_snp_ready),
      .home_snp_i          (home_snp),
      .home_rsp_in_valid_i (home_rsp_in_valid),
      .home_rsp_in_ready_o (home_rsp_in_ready),
      .home_rsp_in_i       (home_rsp_in),
      .home_rsp_out_valid_o(home_rsp_out_valid),
      .home_rsp_out_ready_i(home_rsp_out_ready),
      .home_rsp_out_o      (home_rsp_out),
      .home_dat_in_valid_i (home_dat_in_valid),
      .home_dat_in_ready_o (home_dat_in_ready),
      .home_dat_in_i       (home_dat_in),
      .home_dat_out_valid_o(home_dat_out_valid),
      .home_dat_out_ready_i(home_dat_out_ready),
      .home_dat_out_o      (home_dat_out),
      .apb_psel_i          (u_cache_apb_if.psel),
      .apb_penable_i       (u_cache_apb_if.penable),
      .apb_pwrite_i        (u_cache_apb_if.pwrite),
      .apb_paddr_i         (u_cache_apb_if.paddr),
      .apb_pwdata_i        (u_cache_apb_if.pwdata),
      .apb_pstrb_i         (u_cache_apb_if.pstrb),
      .apb_pprot_i         (u_cache_apb_if.pprot),
      .apb_prdata_o        (u_cache_apb_if.prdata),
      .apb_pready_o        (u_cache_apb_if.pready),
      .apb_pslverr_o       (u_cache_apb_if.pslverr),
      .irq_o               (cache_irq)
  );

  // Neighbours from the home's testbench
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

  cha_tb_apb u_home_apb (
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

  // Accelerator on the fabric clock
  cha_sys_tb_acc u_acc (
      .fab_clk    (fab_clk),
      .fab_rst_n  (fab_rst_n),
      .req_valid_o(acc_req_valid),
      .req_ready_i(acc_req_ready),
      .req_o      (acc_req),
      .rsp_valid_i(acc_rsp_valid),
      .rsp_ready_o(acc_rsp_ready),
      .rsp_i      (acc_rsp)
  );

  // Home clock; the cycle counts move on the falling edge so every rising edge sees one value
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  end

  always @(negedge clk) begin
    cycle++;
    cha_tb_pkg::cycle++;
    cha_rc_tb_pkg::cycle++;
  end

  // Fabric clock at the test's ratio with a seeded phase; a test may stop it
  initial begin
    fab_clk = 1'b0;
    #0.02;
    #(fab_phase + 0.1);
    forever begin
      #(CLK_PERIOD_NS / (2.0 * fab_ratio));
      if (fab_clk_run) fab_clk = ~fab_clk;
    end
  end

  // Port 0 events: recalls, answers with data and credit pulses
  longint unsigned recalls_seen;
  longint unsigned recall_data_seen;
  longint unsigned credit_pulses;
  longint unsigned grants_seen;
  longint unsigned acks_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (region_dat_out_valid[0] && region_dat_out_ready[0] && region_dat_out[0].beat == 1'b1
          && !region_dat_out[0].error && region_dat_out[0].grant == GRANT_OWNED)
        grants_seen++;
      if (region_rsp_in_valid[0] && region_rsp_in_ready[0] && region_rsp_in[0].opcode == RSP_ACK)
        acks_seen++;
      if (region_snp_valid[0] && region_snp_ready[0]) recalls_seen++;
      if (region_rsp_in_valid[0] && region_rsp_in_ready[0]
          && region_rsp_in[0].opcode == RSP_SNP_ACK_DATA)
        recall_data_seen++;
      if (region_credit[0]) credit_pulses++;
    end
  end

  // Host reads: note the committed value when the home takes a read, check its grant at the end
  always @(posedge clk) begin
    if (rst_n) begin
      if (host_req_valid && host_req_ready)
        host_read_taken(host_req.txn_id, host_req.addr[ADDR_W-1:OFFSET_W]);
      if (host_dat_out_valid && host_dat_out_ready) check_host_beat(host_dat_out);
    end
  end

  function automatic void check_host_beat(cha_dat_t dat);
    int unsigned id;
    id = dat.txn_id;
    if (dat.error) begin
      fail($sformatf("host read line 0x%0h: error answer", host_read_line[id]));
      return;
    end
    host_read_value[id].data[DATA_W*dat.beat+:DATA_W] = dat.data;
    host_read_value[id].poison[BEAT_WORDS*dat.beat+:BEAT_WORDS] = dat.poison;
    host_read_beats[id][dat.beat] = 1'b1;
    if (host_read_beats[id] == '1) host_read_check(id);
  endfunction

  // Models and test control
  string test_name;
  int unsigned seed;
  cha_rc_tb_pkg::cha_rc_ref_model rc_ref_model;
  cha_rc_tb_pkg::cha_rc_home_model homes[RC_HOMES];
  cha_rc_tb_pkg::cha_rc_apb_driver cache_apb;

  // Cycle watchdog
  always @(posedge clk)
    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog: still running after %0d cycles", watchdog_limit));
      report_verdict();
    end

  `include "cha_sys_tb_tests.svh"

  initial begin
    rst_n = 1'b1;
    fab_rst_n = 1'b1;
    #0.005;
    rst_n = 1'b0;
    fab_rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sys_share";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_random(seed);
    cha_tb_pkg::seed_random(seed);
    cha_tb_pkg::instance_id = '0;
    cha_tb_pkg::build();
    cha_rc_tb_pkg::run_seed = seed;
    fab_phase = real'(urange(0, 999)) / 1000.0 * CLK_PERIOD_NS;
    #0.01;
    rc_ref_model = new(seed);
    rc_scoreboard = new(rc_ref_model);
    cache_apb = new(u_cache_apb_if);
    for (int h = 1; h < RC_HOMES; h++) homes[h] = new(h, home_vif[h], rc_ref_model, seed);
    $display("TEST %s seed %0d: starting", test_name, seed);
    for (int h = 1; h < RC_HOMES; h++) begin
      automatic int home = h;
      fork
        homes[home].run();
      join_none
    end
    run_test(test_name);
    report_verdict();
  end

endmodule
