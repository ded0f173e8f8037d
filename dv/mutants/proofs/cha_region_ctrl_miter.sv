// Region control miter for the proof harnesses

module cha_region_ctrl_miter
  import cha_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic        [NUM_REGIONS-1:0]      reg_rcm_quiesce_i,
    input logic        [NUM_REGIONS-1:0]      reg_rcm_enable_i,
    input cha_window_t [NUM_REGIONS-1:0][1:0] reg_rcm_window_i,
    input logic        [NUM_REGIONS-1:0]      ing_rcm_idle_i,
    input logic        [NUM_REGIONS-1:0]      rsp_rcm_idle_i,
    input logic        [NUM_REGIONS-1:0]      snp_rcm_expire_i,
    input logic        [NUM_REGIONS-1:0]      walk_rcm_done_i,
    input logic        [NUM_REGIONS-1:0]      gold_busy_i,
    input logic        [NUM_REGIONS-1:0]      fault_busy_i,
    input logic        [NUM_REGIONS-1:0]      gold_idle_i,
    input logic        [NUM_REGIONS-1:0]      fault_idle_i
);

  // Two copies of region control, alike but for the busy and idle inputs
  cha_region_state_e [NUM_REGIONS-1:0]      gold_state;
  cha_epoch_t        [NUM_REGIONS-1:0]      gold_epoch;
  cha_window_t       [NUM_REGIONS-1:0][1:0] gold_window;
  logic              [NUM_REGIONS-1:0]      gold_refill;
  logic              [NUM_REGIONS-1:0]      gold_failed;
  logic              [NUM_REGIONS-1:0]      gold_fail_pulse;
  logic              [NUM_REGIONS-1:0]      gold_join;
  logic              [NUM_REGIONS-1:0]      gold_scrub;
  logic              [NUM_REGIONS-1:0]      gold_handoff;
  logic              [NUM_REGIONS-1:0]      gold_quiesce_done;
  logic              [NUM_REGIONS-1:0]      gold_reg_failed;
  cha_region_state_e [NUM_REGIONS-1:0]      fault_state;
  cha_epoch_t        [NUM_REGIONS-1:0]      fault_epoch;
  cha_window_t       [NUM_REGIONS-1:0][1:0] fault_window;
  logic              [NUM_REGIONS-1:0]      fault_refill;
  logic              [NUM_REGIONS-1:0]      fault_failed;
  logic              [NUM_REGIONS-1:0]      fault_fail_pulse;
  logic              [NUM_REGIONS-1:0]      fault_join;
  logic              [NUM_REGIONS-1:0]      fault_scrub;
  logic              [NUM_REGIONS-1:0]      fault_handoff;
  logic              [NUM_REGIONS-1:0]      fault_quiesce_done;
  logic              [NUM_REGIONS-1:0]      fault_reg_failed;

  cha_region_ctrl u_gold (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_rcm_quiesce_i     (reg_rcm_quiesce_i),
      .reg_rcm_enable_i      (reg_rcm_enable_i),
      .reg_rcm_window_i      (reg_rcm_window_i),
      .ing_rcm_idle_i        (ing_rcm_idle_i),
      .trk_rcm_busy_i        (gold_busy_i),
      .snp_rcm_idle_i        (gold_idle_i),
      .rsp_rcm_idle_i        (rsp_rcm_idle_i),
      .snp_rcm_expire_i      (snp_rcm_expire_i),
      .walk_rcm_done_i       (walk_rcm_done_i),
      .rcm_state_o           (gold_state),
      .rcm_epoch_o           (gold_epoch),
      .rcm_window_o          (gold_window),
      .rcm_credit_refill_o   (gold_refill),
      .rcm_failed_o          (gold_failed),
      .rcm_fail_pulse_o      (gold_fail_pulse),
      .rcm_walk_join_o       (gold_join),
      .rcm_walk_scrub_o      (gold_scrub),
      .rcm_walk_handoff_o    (gold_handoff),
      .rcm_reg_quiesce_done_o(gold_quiesce_done),
      .rcm_reg_failed_o      (gold_reg_failed)
  );

  cha_region_ctrl u_fault (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_rcm_quiesce_i     (reg_rcm_quiesce_i),
      .reg_rcm_enable_i      (reg_rcm_enable_i),
      .reg_rcm_window_i      (reg_rcm_window_i),
      .ing_rcm_idle_i        (ing_rcm_idle_i),
      .trk_rcm_busy_i        (fault_busy_i),
      .snp_rcm_idle_i        (fault_idle_i),
      .rsp_rcm_idle_i        (rsp_rcm_idle_i),
      .snp_rcm_expire_i      (snp_rcm_expire_i),
      .walk_rcm_done_i       (walk_rcm_done_i),
      .rcm_state_o           (fault_state),
      .rcm_epoch_o           (fault_epoch),
      .rcm_window_o          (fault_window),
      .rcm_credit_refill_o   (fault_refill),
      .rcm_failed_o          (fault_failed),
      .rcm_fail_pulse_o      (fault_fail_pulse),
      .rcm_walk_join_o       (fault_join),
      .rcm_walk_scrub_o      (fault_scrub),
      .rcm_walk_handoff_o    (fault_handoff),
      .rcm_reg_quiesce_done_o(fault_quiesce_done),
      .rcm_reg_failed_o      (fault_reg_failed)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Every output alike
  always_comb begin
    if (started_q) begin
      assert ({gold_state, gold_epoch, gold_window, gold_refill, gold_failed, gold_fail_pulse,
               gold_join, gold_scrub, gold_handoff, gold_quiesce_done, gold_reg_failed}
          == {fault_state, fault_epoch, fault_window, fault_refill, fault_failed, fault_fail_pulse,
              fault_join, fault_scrub, fault_handoff, fault_quiesce_done, fault_reg_failed});
    end
  end

endmodule
