// Region control with the original and the faulty tracker busy vector

module cha_m09_region_miter
  import cha_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic        [NUM_REGIONS-1:0]      reg_rcm_quiesce_i,
    input logic        [NUM_REGIONS-1:0]      reg_rcm_enable_i,
    input cha_window_t [NUM_REGIONS-1:0][1:0] reg_rcm_window_i,
    input logic        [NUM_REGIONS-1:0]      ing_rcm_idle_i,
    input logic        [NUM_REGIONS-1:0]      snp_rcm_idle_i,
    input logic        [NUM_REGIONS-1:0]      rsp_rcm_idle_i,
    input logic        [NUM_REGIONS-1:0]      snp_rcm_expire_i,
    input logic        [NUM_REGIONS-1:0]      walk_rcm_done_i,
    input logic        [NUM_REGIONS-1:0]      trk_entry_busy_i,
    input logic        [NUM_REGIONS-1:0]      trk_request_i,
    input logic        [NUM_REGIONS-1:0]      trk_later_busy_i
);

  // Busy vector of the tracker, both forms. The entries set their bits first, the request in
  // the allocation register then writes its region's bit, and the decision and the victims
  // set theirs last.
  logic [NUM_REGIONS-1:0] gold_busy;
  logic [NUM_REGIONS-1:0] fault_busy;

  always_comb begin
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      gold_busy[region]  = trk_entry_busy_i[region];
      fault_busy[region] = trk_entry_busy_i[region];
      if (trk_request_i[region]) begin
        gold_busy[region]  = @OLD_VALUE@;
        fault_busy[region] = @NEW_VALUE@;
      end
      gold_busy[region]  = gold_busy[region] | trk_later_busy_i[region];
      fault_busy[region] = fault_busy[region] | trk_later_busy_i[region];
    end
  end

  // Region control twice, alike but for the busy input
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
      .gold_busy_i      (gold_busy),
      .fault_busy_i     (fault_busy),
      .gold_idle_i      (snp_rcm_idle_i),
      .fault_idle_i     (snp_rcm_idle_i)
  );

  // The ingress reports a region busy while its request sits in the allocation register.
  // Without the ASSUME_GUARANTEE define the proof is expected to fail, which shows the
  // assumption is needed.
  always_comb begin
`ifdef ASSUME_GUARANTEE
    assume ((trk_request_i & ing_rcm_idle_i) == '0);
`endif
  end

endmodule
