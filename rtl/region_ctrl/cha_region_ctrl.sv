// Region state machines

module cha_region_ctrl
  import cha_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic              [NUM_REGIONS-1:0]      reg_rcm_quiesce_i,
    input  logic              [NUM_REGIONS-1:0]      reg_rcm_enable_i,
    input  cha_window_t       [NUM_REGIONS-1:0][1:0] reg_rcm_window_i,
    input  logic              [NUM_REGIONS-1:0]      ing_rcm_idle_i,
    input  logic              [NUM_REGIONS-1:0]      trk_rcm_busy_i,
    input  logic              [NUM_REGIONS-1:0]      snp_rcm_idle_i,
    input  logic              [NUM_REGIONS-1:0]      rsp_rcm_idle_i,
    input  logic              [NUM_REGIONS-1:0]      snp_rcm_expire_i,
    input  logic              [NUM_REGIONS-1:0]      walk_rcm_done_i,
    output cha_region_state_e [NUM_REGIONS-1:0]      rcm_state_o,
    output cha_epoch_t        [NUM_REGIONS-1:0]      rcm_epoch_o,
    output cha_window_t       [NUM_REGIONS-1:0][1:0] rcm_window_o,
    output logic              [NUM_REGIONS-1:0]      rcm_credit_refill_o,
    output logic              [NUM_REGIONS-1:0]      rcm_failed_o,
    output logic              [NUM_REGIONS-1:0]      rcm_fail_pulse_o,
    output logic              [NUM_REGIONS-1:0]      rcm_walk_join_o,
    output logic              [NUM_REGIONS-1:0]      rcm_walk_scrub_o,
    output logic              [NUM_REGIONS-1:0]      rcm_walk_handoff_o,
    output logic              [NUM_REGIONS-1:0]      rcm_reg_quiesce_done_o,
    output logic              [NUM_REGIONS-1:0]      rcm_reg_failed_o
);

  logic [NUM_REGIONS-1:0] region_live;

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    cha_region_state_e state_q;
    cha_region_state_e state_d;
    cha_epoch_t epoch_q;
    cha_window_t [1:0] window_q;
    logic joined_q;
    logic joined_d;
    logic scrub_done_q;
    logic scrub_done_d;
    logic refill_q;
    logic pass_done;
    logic isolate;
    logic expire;
    logic drained;
    logic enable_ok;
    logic walk_join;

    // Fail in the expiry cycle so that the gate closes at once
    assign region_live[region] = (state_q == REGION_ACTIVE) || (state_q == REGION_QUIESCING);
    assign expire = snp_rcm_expire_i[region] && region_live[region];
    assign drained = walk_rcm_done_i[region] && !trk_rcm_busy_i[region] && snp_rcm_idle_i[region]
        && rsp_rcm_idle_i[region] && ing_rcm_idle_i[region];
    assign enable_ok = reg_rcm_enable_i[region]
        && ((state_q == REGION_ISOLATED) || ((state_q == REGION_FAILED) && scrub_done_q));

    // Sequence the quiesce and the scrub
    // A quiescing region keeps the credits it holds, so a read-own can arrive after the walk
    // has passed its set. The walk joins once none of the region's requests is left, and from
    // then on every line the region wins is handed to the walk for its own recall.
    always_comb begin
      state_d = state_q;
      joined_d = joined_q;
      scrub_done_d = scrub_done_q;
      pass_done = 1'b0;
      isolate = 1'b0;
      walk_join = 1'b0;
      unique case (state_q)
        REGION_ISOLATED: begin
          if (enable_ok) state_d = REGION_ACTIVE;
        end
        REGION_ACTIVE: begin
          if (expire) begin
            state_d = REGION_FAILED;
            scrub_done_d = 1'b0;
            walk_join = 1'b1;
          end else if (reg_rcm_quiesce_i[region]) begin
            state_d  = REGION_QUIESCING;
            joined_d = 1'b0;
          end
        end
        REGION_QUIESCING: begin
          if (expire) begin
            state_d = REGION_FAILED;
            scrub_done_d = 1'b0;
            walk_join = 1'b1;
          end else if (!joined_q) begin
            if (ing_rcm_idle_i[region] && !trk_rcm_busy_i[region]) begin
              joined_d  = 1'b1;
              walk_join = 1'b1;
            end
          end else if (drained) begin
            state_d   = REGION_ISOLATED;
            pass_done = 1'b1;
            isolate   = 1'b1;
          end
        end
        REGION_FAILED: begin
          if (enable_ok) begin
            state_d = REGION_ACTIVE;
          end else if (!scrub_done_q && drained) begin
            scrub_done_d = 1'b1;
            pass_done = 1'b1;
          end
        end
        default: state_d = REGION_ISOLATED;
      endcase
    end

    // State registers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= REGION_ISOLATED;
        joined_q <= 1'b0;
        scrub_done_q <= 1'b0;
        refill_q <= 1'b0;
      end else begin
        state_q <= state_d;
        joined_q <= joined_d;
        scrub_done_q <= scrub_done_d;
        refill_q <= enable_ok;
      end
    end

    // Move the epoch on at enable and at isolation
    // The change at isolation zeroes the credits that the region still holds, because the
    // region sees nothing else of the isolation at its port.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q <= '0;
      end else if (enable_ok || isolate) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end

    // Latch the windows at enable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q <= '0;
      end else if (enable_ok) begin
        window_q <= reg_rcm_window_i[region];
      end
    end

    // Outputs
    assign rcm_state_o[region] = expire ? REGION_FAILED : state_q;
    assign rcm_epoch_o[region] = epoch_q;
    assign rcm_window_o[region] = window_q;
    assign rcm_credit_refill_o[region] = refill_q;
    assign rcm_failed_o[region] = (state_q == REGION_FAILED) || expire;
    assign rcm_fail_pulse_o[region] = expire;
    assign rcm_walk_join_o[region] = walk_join;
    assign rcm_walk_scrub_o[region] = (state_q == REGION_FAILED) || expire;
    assign rcm_walk_handoff_o[region] = (state_q == REGION_QUIESCING) && joined_q;
    // Report the end of a pass in the cycle before isolation, or while failed for a scrub
    assign rcm_reg_quiesce_done_o[region] = pass_done;
    assign rcm_reg_failed_o[region] = expire;
  end

endmodule
