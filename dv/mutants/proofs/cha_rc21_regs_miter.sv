// Register block with the original and the faulty PSLVERR flop

module cha_rc21_regs_miter
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               apb_psel_i,
    input logic                                               apb_penable_i,
    input logic                                               apb_pwrite_i,
    input logic            [  APB_ADDR_W-1:0]                 apb_paddr_i,
    input logic            [  APB_DATA_W-1:0]                 apb_pwdata_i,
    input logic            [APB_DATA_W/8-1:0]                 apb_pstrb_i,
    input logic            [             2:0]                 apb_pprot_i,
    input logic                                               cdc_regs_port_ready_i,
    input logic                                               cdc_regs_reset_hold_i,
    input logic                                               cdc_regs_fab_in_reset_i,
    input logic            [   RC_REQS_W-1:0]                 cdc_regs_reqs_i,
    input logic            [    RC_HOMES-1:0]                 home_abort_i,
    input logic            [    RC_HOMES-1:0]                 pipe_regs_abort_busy_i,
    input logic            [    RC_HOMES-1:0][   EPOCH_W-1:0] home_regs_epoch_i,
    input logic            [    RC_HOMES-1:0][RC_LINES_W-1:0] pipe_regs_lines_valid_i,
    input cha_rc_events_t                                     pipe_regs_events_i,
    input cha_rc_events_t                                     wb_regs_events_i,
    input logic            [RC_ERR_LANES-1:0]                 err_valid_i,
    input cha_rc_err_rec_t [RC_ERR_LANES-1:0]                 err_rec_i,
    input logic            [    RC_HOMES-1:0]                 home_regs_err_lost_i
);

  logic [  APB_DATA_W-1:0] gold_prdata;
  logic                    gold_pready;
  logic                    gold_pslverr;
  logic                    gold_irq;
  logic                    gold_fab_enable;
  logic                    gold_timeout_tick;
  logic [    RC_HOMES-1:0] gold_home_abort;
  logic [  APB_DATA_W-1:0] fault_prdata;
  logic                    fault_pready;
  logic                    fault_pslverr;
  logic                    fault_irq;
  logic                    fault_fab_enable;
  logic                    fault_timeout_tick;
  logic [    RC_HOMES-1:0] fault_home_abort;

  cha_rc_regs u_gold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel_i             (apb_psel_i),
      .apb_penable_i          (apb_penable_i),
      .apb_pwrite_i           (apb_pwrite_i),
      .apb_paddr_i            (apb_paddr_i),
      .apb_pwdata_i           (apb_pwdata_i),
      .apb_pstrb_i            (apb_pstrb_i),
      .apb_pprot_i            (apb_pprot_i),
      .apb_prdata_o           (gold_prdata),
      .apb_pready_o           (gold_pready),
      .apb_pslverr_o          (gold_pslverr),
      .irq_o                  (gold_irq),
      .regs_cdc_fab_enable_o  (gold_fab_enable),
      .cdc_regs_port_ready_i  (cdc_regs_port_ready_i),
      .cdc_regs_reset_hold_i  (cdc_regs_reset_hold_i),
      .cdc_regs_fab_in_reset_i(cdc_regs_fab_in_reset_i),
      .cdc_regs_reqs_i        (cdc_regs_reqs_i),
      .regs_all_timeout_tick_o(gold_timeout_tick),
      .regs_home_abort_o      (gold_home_abort),
      .home_abort_i           (home_abort_i),
      .pipe_regs_abort_busy_i (pipe_regs_abort_busy_i),
      .home_regs_epoch_i      (home_regs_epoch_i),
      .pipe_regs_lines_valid_i(pipe_regs_lines_valid_i),
      .pipe_regs_events_i     (pipe_regs_events_i),
      .wb_regs_events_i       (wb_regs_events_i),
      .err_valid_i            (err_valid_i),
      .err_rec_i              (err_rec_i),
      .home_regs_err_lost_i   (home_regs_err_lost_i)
  );

  cha_rc_regs_fault u_fault (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel_i             (apb_psel_i),
      .apb_penable_i          (apb_penable_i),
      .apb_pwrite_i           (apb_pwrite_i),
      .apb_paddr_i            (apb_paddr_i),
      .apb_pwdata_i           (apb_pwdata_i),
      .apb_pstrb_i            (apb_pstrb_i),
      .apb_pprot_i            (apb_pprot_i),
      .apb_prdata_o           (fault_prdata),
      .apb_pready_o           (fault_pready),
      .apb_pslverr_o          (fault_pslverr),
      .irq_o                  (fault_irq),
      .regs_cdc_fab_enable_o  (fault_fab_enable),
      .cdc_regs_port_ready_i  (cdc_regs_port_ready_i),
      .cdc_regs_reset_hold_i  (cdc_regs_reset_hold_i),
      .cdc_regs_fab_in_reset_i(cdc_regs_fab_in_reset_i),
      .cdc_regs_reqs_i        (cdc_regs_reqs_i),
      .regs_all_timeout_tick_o(fault_timeout_tick),
      .regs_home_abort_o      (fault_home_abort),
      .home_abort_i           (home_abort_i),
      .pipe_regs_abort_busy_i (pipe_regs_abort_busy_i),
      .home_regs_epoch_i      (home_regs_epoch_i),
      .pipe_regs_lines_valid_i(pipe_regs_lines_valid_i),
      .pipe_regs_events_i     (pipe_regs_events_i),
      .wb_regs_events_i       (wb_regs_events_i),
      .err_valid_i            (err_valid_i),
      .err_rec_i              (err_rec_i),
      .home_regs_err_lost_i   (home_regs_err_lost_i)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Start the error log's unreset records alike
  // The two copies stand for one chip, so registers without a reset power up the same in both.
  always_comb begin
    if (!started_q) begin
      assume (u_gold.u_error_log.arrive_rec_q == u_fault.u_error_log.arrive_rec_q);
      assume (u_gold.u_error_log.record_q == u_fault.u_error_log.record_q);
    end
  end

  // Track a setup phase out of reset
  logic access;
  logic setup_q = 1'b0;

  assign access = apb_psel_i && apb_penable_i;

  always_ff @(posedge clk) begin
    setup_q <= rst_n && apb_psel_i && !apb_penable_i;
  end

  // Follow every access phase on a setup phase, both out of reset
  // APB4 begins every transfer with a setup phase, and the requester shares rst_n, so a reset
  // leaves the bus idle. Without the ASSUME_APB define the proof is expected to fail.
  always_comb begin
`ifdef ASSUME_APB
    if (started_q && access) assume (rst_n && setup_q);
`endif
  end

  // Compare the outputs
  always_comb begin
    if (started_q) begin
      assert (gold_prdata == fault_prdata);
      assert (gold_pready == fault_pready);
      assert (gold_pslverr == fault_pslverr);
      assert (gold_irq == fault_irq);
      assert (gold_fab_enable == fault_fab_enable);
      assert (gold_timeout_tick == fault_timeout_tick);
      assert (gold_home_abort == fault_home_abort);
    end
  end

  // Hold every other register alike
  always_comb begin
    if (started_q) begin
      assert (u_gold.prdata_q == u_fault.prdata_q);
      assert (u_gold.fab_enable_q == u_fault.fab_enable_q);
      assert (u_gold.miss_timeout_q == u_fault.miss_timeout_q);
      assert (u_gold.tick_count_q == u_fault.tick_count_q);
      assert (u_gold.tick_q == u_fault.tick_q);
      assert (u_gold.home_abort_q == u_fault.home_abort_q);
      assert (u_gold.abort_busy_q == u_fault.abort_busy_q);
      assert (u_gold.irq_status_q == u_fault.irq_status_q);
      assert (u_gold.irq_enable_q == u_fault.irq_enable_q);
      assert (u_gold.irq_q == u_fault.irq_q);
      assert (u_gold.increment_q == u_fault.increment_q);
      assert (u_gold.clear_q == u_fault.clear_q);
      assert (u_gold.counter_q == u_fault.counter_q);
      assert (u_gold.pop_armed_q == u_fault.pop_armed_q);
      assert (u_gold.u_error_log.arrive_valid_q == u_fault.u_error_log.arrive_valid_q);
      assert (u_gold.u_error_log.arrive_rec_q == u_fault.u_error_log.arrive_rec_q);
      assert (u_gold.u_error_log.rank_q == u_fault.u_error_log.rank_q);
      assert (u_gold.u_error_log.arrive_count_q == u_fault.u_error_log.arrive_count_q);
      assert (u_gold.u_error_log.record_q == u_fault.u_error_log.record_q);
      assert (u_gold.u_error_log.tail_q == u_fault.u_error_log.tail_q);
      assert (u_gold.u_error_log.head_q == u_fault.u_error_log.head_q);
      assert (u_gold.u_error_log.count_q == u_fault.u_error_log.count_q);
      assert (u_gold.u_error_log.lost_count_q == u_fault.u_error_log.lost_count_q);
      assert (u_gold.u_error_log.lost_in_q == u_fault.u_error_log.lost_in_q);
    end
  end

  // Hold the error flop alike after a setup phase, while out of reset
  always_comb begin
    if (started_q && rst_n && setup_q) assert (u_gold.pslverr_q == u_fault.pslverr_q);
  end

  // Reach accesses that read the error flop, with and without an error, and one after a
  // second reset
  logic reset_again_q = 1'b0;

  always_ff @(posedge clk) begin
    if (started_q && !rst_n) reset_again_q <= 1'b1;
  end

  always_comb begin
    if (started_q && rst_n && access) begin
      cover (u_gold.pslverr_q);
      cover (!u_gold.pslverr_q);
      cover (reset_again_q);
    end
  end

endmodule
