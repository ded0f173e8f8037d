// Region control with the original and the faulty snoop idle

module cha_m04_region_miter
  import cha_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic        [NUM_REGIONS-1:0]      reg_rcm_quiesce_i,
    input logic        [NUM_REGIONS-1:0]      reg_rcm_enable_i,
    input cha_window_t [NUM_REGIONS-1:0][1:0] reg_rcm_window_i,
    input logic        [NUM_REGIONS-1:0]      ing_rcm_idle_i,
    input logic        [NUM_REGIONS-1:0]      trk_rcm_busy_i,
    input logic        [NUM_REGIONS-1:0]      rsp_rcm_idle_i,
    input logic        [NUM_REGIONS-1:0]      snp_rcm_expire_i,
    input logic        [NUM_REGIONS-1:0]      walk_rcm_done_i,
    input logic        [NUM_REGIONS-1:0]      snp_queue_valid_i,
    input logic        [NUM_REGIONS-1:0]      snp_recall_any_i
);

  // Idle of the snoop engine, both forms, over the engine's own terms
  logic [NUM_REGIONS-1:0] gold_idle;
  logic [NUM_REGIONS-1:0] fault_idle;
  logic [NUM_REGIONS-1:0] queue_valid;

  assign queue_valid = snp_queue_valid_i;

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_idle
    logic recall_any;

    assign recall_any = snp_recall_any_i[region];
    assign gold_idle[region] = @OLD_VALUE@;
    assign fault_idle[region] = @NEW_VALUE@;
  end

  // Region control twice, alike but for the idle input
  cha_region_ctrl_miter u_miter (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_rcm_quiesce_i(reg_rcm_quiesce_i),
      .reg_rcm_enable_i (reg_rcm_enable_i),
      .reg_rcm_window_i (reg_rcm_window_i),
      .ing_rcm_idle_i   (ing_rcm_idle_i),
      .rsp_rcm_idle_i   (rsp_rcm_idle_i),
      .snp_rcm_expire_i (snp_rcm_expire_i),
      .walk_rcm_done_i  (walk_rcm_done_i),
      .gold_busy_i      (trk_rcm_busy_i),
      .fault_busy_i     (trk_rcm_busy_i),
      .gold_idle_i      (gold_idle),
      .fault_idle_i     (fault_idle)
  );

  // The tracker is busy for every region with a recall queued or outstanding. Without the
  // ASSUME_GUARANTEE define the proof is expected to fail, which shows the assumption is needed.
  always_comb begin
`ifdef ASSUME_GUARANTEE
    assume (&(trk_rcm_busy_i | gold_idle));
`endif
  end

endmodule
