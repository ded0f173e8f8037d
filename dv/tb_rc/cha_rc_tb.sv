// Region cache top-level testbench

module cha_rc_tb;

  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_tb_pkg::*;

  localparam real CLK_PERIOD_NS = 3.0;
  localparam int unsigned RESET_CYCLES = 10;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic fab_clk;
  logic fab_rst_n;
  real fab_ratio = 1.0;
  bit fab_clk_run = 1;
  longint unsigned watchdog_limit = 200000;

  // Packed home ports at the cache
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
  logic irq;

  cha_rc_acc_if u_acc_if (
      .clk  (fab_clk),
      .rst_n(fab_rst_n)
  );

  cha_rc_apb_if u_apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  virtual cha_rc_home_if home_vif[RC_HOMES];

  for (genvar h = 0; h < RC_HOMES; h++) begin : g_home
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

  cha_rc_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fab_clk             (fab_clk),
      .fab_rst_n           (fab_rst_n),
      .acc_req_valid_i     (u_acc_if.req_valid),
      .acc_req_ready_o     (u_acc_if.req_ready),
      .acc_req_i           (u_acc_if.req),
      .acc_rsp_valid_o     (u_acc_if.rsp_valid),
      .acc_rsp_ready_i     (u_acc_if.rsp_ready),
      .acc_rsp_o           (u_acc_if.rsp),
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
      .apb_psel_i          (u_apb_if.psel),
      .apb_penable_i       (u_apb_if.penable),
      .apb_pwrite_i        (u_apb_if.pwrite),
      .apb_paddr_i         (u_apb_if.paddr),
      .apb_pwdata_i        (u_apb_if.pwdata),
      .apb_pstrb_i         (u_apb_if.pstrb),
      .apb_pprot_i         (u_apb_if.pprot),
      .apb_prdata_o        (u_apb_if.prdata),
      .apb_pready_o        (u_apb_if.pready),
      .apb_pslverr_o       (u_apb_if.pslverr),
      .irq_o               (irq)
  );

  // Home clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  end

  // Count cycles on the falling edge, so every model reads one value at a rising edge
  always @(negedge clk) cycle++;

  // Fabric clock at its ratio with a seeded phase; a test may stop it
  real fab_phase = 0.0;

  initial begin
    fab_clk = 1'b0;
    #(fab_phase + 0.1);
    forever begin
      #(CLK_PERIOD_NS / (2.0 * fab_ratio));
      if (fab_clk_run) fab_clk = ~fab_clk;
    end
  end

  // Models
  string test_name;
  int unsigned seed;
  cha_rc_ref_model ref_model;
  cha_rc_scoreboard scoreboard;
  cha_rc_acc_agent agent;
  cha_rc_home_model homes[RC_HOMES];
  cha_rc_apb_driver apb;

  // Watchdog in home cycles
  always @(posedge clk)
    if (cycle > watchdog_limit)
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_limit);

  `include "cha_rc_tb_steps.svh"
  `include "cha_rc_tb_tests_mutants.svh"
  `include "cha_rc_tb_tests.svh"
  `include "cha_rc_tb_tests_model.svh"
  `include "cha_rc_tb_tests_coverage.svh"

  // Both resets fall just after time zero, so the design sees an asserting edge whatever state it
  // starts in
  initial begin
    rst_n = 1'b1;
    fab_rst_n = 1'b1;
    #0.005;
    rst_n = 1'b0;
    fab_rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rc_random_r100";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    run_seed = seed;
    fab_phase = real'(mix64(seed) % 1000) / 1000.0 * CLK_PERIOD_NS;
    #0.01;
    ref_model = new(seed);
    scoreboard = new(ref_model);
    agent = new(u_acc_if, scoreboard, seed);
    apb = new(u_apb_if);
    for (int h = 0; h < RC_HOMES; h++) homes[h] = new(h, home_vif[h], ref_model, seed);
    $display("TEST %s seed %0d: starting", test_name, seed);
    fork
      agent.run();
      begin
        for (int h = 0; h < RC_HOMES; h++) begin
          automatic int home = h;
          fork
            homes[home].run();
          join_none
        end
      end
    join_none
    run_test(test_name);
    finish_test();
  end

endmodule
