// Region control checker

module cha_region_ctrl_checker
  import cha_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic              [NUM_REGIONS-1:0]      reg_rcm_quiesce_i,
    input logic              [NUM_REGIONS-1:0]      reg_rcm_enable_i,
    input cha_window_t       [NUM_REGIONS-1:0][1:0] reg_rcm_window_i,
    input logic              [NUM_REGIONS-1:0]      ing_rcm_idle_i,
    input logic              [NUM_REGIONS-1:0]      trk_rcm_busy_i,
    input logic              [NUM_REGIONS-1:0]      snp_rcm_idle_i,
    input logic              [NUM_REGIONS-1:0]      rsp_rcm_idle_i,
    input logic              [NUM_REGIONS-1:0]      snp_rcm_expire_i,
    input logic              [NUM_REGIONS-1:0]      walk_rcm_done_i,
    input cha_region_state_e [NUM_REGIONS-1:0]      rcm_state_o,
    input cha_epoch_t        [NUM_REGIONS-1:0]      rcm_epoch_o,
    input cha_window_t       [NUM_REGIONS-1:0][1:0] rcm_window_o,
    input logic              [NUM_REGIONS-1:0]      rcm_credit_refill_o,
    input logic              [NUM_REGIONS-1:0]      rcm_failed_o,
    input logic              [NUM_REGIONS-1:0]      rcm_fail_pulse_o,
    input logic              [NUM_REGIONS-1:0]      rcm_walk_join_o,
    input logic              [NUM_REGIONS-1:0]      rcm_walk_scrub_o,
    input logic              [NUM_REGIONS-1:0]      rcm_walk_handoff_o,
    input logic              [NUM_REGIONS-1:0]      rcm_reg_quiesce_done_o,
    input logic              [NUM_REGIONS-1:0]      rcm_reg_failed_o,
    input logic              [NUM_REGIONS-1:0]      region_live
);

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    cha_region_state_e state;
    cha_region_state_e state_past;

    assign state = rcm_state_o[region];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_past <= REGION_ISOLATED;
      end else begin
        state_past <= state;
      end
    end

    // Legal state changes
    a_from_isolated :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_past == REGION_ISOLATED) |->
        (state == REGION_ISOLATED) || (state == REGION_ACTIVE));

    a_from_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_past == REGION_ACTIVE) |-> (state != REGION_ISOLATED));

    a_from_quiescing :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_past == REGION_QUIESCING) |-> (state != REGION_ACTIVE));

    a_from_failed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_past == REGION_FAILED) |->
        (state == REGION_FAILED) || (state == REGION_ACTIVE));

    // Enable and isolation move to the next epoch, enable refills credits and latches the windows
    a_epoch_at_enable :
    assert property (@(posedge clk) disable iff (!rst_n) (rcm_epoch_o[region] != $past(
        rcm_epoch_o[region]
    )) |-> (rcm_epoch_o[region] == $past(
        rcm_epoch_o[region]
    ) + 1'b1) && (((state == REGION_ACTIVE) && (state_past != REGION_ACTIVE)) ||
                  ((state == REGION_ISOLATED) && (state_past == REGION_QUIESCING))));

    a_epoch_at_isolation :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_past == REGION_QUIESCING) && (state == REGION_ISOLATED) |->
        (rcm_epoch_o[region] == $past(
        rcm_epoch_o[region]
    ) + 1'b1));

    a_epoch_kept_failed :
    assert property (@(posedge clk) disable iff (!rst_n) (state == REGION_FAILED) |-> $stable(
        rcm_epoch_o[region]
    ));

    a_refill_at_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_credit_refill_o[region] |->
        (state == REGION_ACTIVE) && (rcm_epoch_o[region] != $past(
        rcm_epoch_o[region]
    )));

    a_enable_refills :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state == REGION_ACTIVE) && (state_past != REGION_ACTIVE)
      && (state_past != REGION_QUIESCING) |-> rcm_credit_refill_o[region]);

    a_window_at_enable :
    assert property (@(posedge clk) disable iff (!rst_n) !rcm_credit_refill_o[region] |-> $stable(
        rcm_window_o[region]
    ));

    // Failure closes the gate in the expiry cycle
    a_fail_now :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp_rcm_expire_i[region] && region_live[region] |->
        (state == REGION_FAILED) && rcm_failed_o[region] && rcm_fail_pulse_o[region]
        && rcm_reg_failed_o[region] && rcm_walk_join_o[region] && rcm_walk_scrub_o[region]);

    a_fail_pulse_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_fail_pulse_o[region] |-> snp_rcm_expire_i[region] && region_live[region]);

    a_failed_level :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_failed_o[region] == (state == REGION_FAILED));

    // Quiesce completes only when every unit is done with the region
    a_isolate_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_past == REGION_QUIESCING) && (state == REGION_ISOLATED) |->
        $past(
        walk_rcm_done_i[region] && !trk_rcm_busy_i[region] && snp_rcm_idle_i[region]
        && rsp_rcm_idle_i[region] && ing_rcm_idle_i[region]
    ));

    a_done_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_reg_quiesce_done_o[region] |->
        (state == REGION_QUIESCING) || (state == REGION_FAILED));

    a_done_isolates :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_reg_quiesce_done_o[region] && (state == REGION_QUIESCING) |=>
        (state == REGION_ISOLATED));

    a_isolation_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state == REGION_QUIESCING) ##1 (state == REGION_ISOLATED) |->
        $past(
        rcm_reg_quiesce_done_o[region]
    ));

    a_join_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_walk_join_o[region] |->
        (state == REGION_QUIESCING) || (state == REGION_FAILED));

    a_join_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_walk_join_o[region] && (state == REGION_QUIESCING) |->
        ing_rcm_idle_i[region] && !trk_rcm_busy_i[region]);

    // Hand-offs are taken only while quiescing, from the cycle after the join
    a_handoff_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_walk_handoff_o[region] |-> (state == REGION_QUIESCING) || snp_rcm_expire_i[region]);

    a_handoff_after_join :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        rcm_walk_handoff_o[region]
    ) |-> $past(
        rcm_walk_join_o[region]
    ));

    a_handoff_until_isolated :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_walk_handoff_o[region] && rcm_reg_quiesce_done_o[region] |=> !rcm_walk_handoff_o[region]);

    // Commands act in the states that take them
    a_quiesce_acts :
    assert property (@(posedge clk) disable iff (!rst_n)
      reg_rcm_quiesce_i[region] && (state == REGION_ACTIVE) |=> (state != REGION_ACTIVE));

    a_enable_acts :
    assert property (@(posedge clk) disable iff (!rst_n)
      reg_rcm_enable_i[region] && (state == REGION_ISOLATED) |=> (state == REGION_ACTIVE));

    a_window_latched :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_credit_refill_o[region] |-> (rcm_window_o[region] == $past(
        reg_rcm_window_i[region]
    )));

    c_quiesce_done :
    cover property (@(posedge clk) disable iff (!rst_n)
      rcm_reg_quiesce_done_o[region] && (state == REGION_QUIESCING));

    c_scrub_done :
    cover property (@(posedge clk) disable iff (!rst_n)
      rcm_reg_quiesce_done_o[region] && (state == REGION_FAILED));

    c_epoch_wrap :
    cover property (@(posedge clk) disable iff (!rst_n) (rcm_epoch_o[region] == '0) && ($past(
        rcm_epoch_o[region]
    ) == '1));
  end

endmodule

bind cha_region_ctrl cha_region_ctrl_checker u_cha_region_ctrl_checker (.*);
