// Cross-unit invariants of cha_top

module cha_invariant_checker
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker entries
    input cha_trk_entry_t [NUM_TRACKERS-1:0] entry_q,

    // Snoop engine
    input logic      [NUM_TRACKERS-1:0] out_valid_q,
    input cha_port_t [NUM_TRACKERS-1:0] out_port_q,
    input logic      [NUM_TRACKERS-1:0] snp_trk_done,
    input logic      [NUM_TRACKERS-1:0] snp_trk_lost,

    // Snoop filter clear
    input logic clear_active_q,
    input logic init_done_q,

    // Region control
    input cha_region_state_e [NUM_REGIONS-1:0] region_state_q,
    input logic              [NUM_REGIONS-1:0] rcm_credit_refill
);

  localparam cha_trk_entry_t ENTRY_IDLE = '0;

  // Filter clear runs once, then the filter is ready for good
  a_filter_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_q != clear_active_q);

  // Credits return only to an active region
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    a_refill_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rcm_credit_refill[region] || region_state_q[region] == REGION_ACTIVE);
  end

  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_trk
    // A free entry holds no state
    a_entry_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_q[trk].valid || entry_q[trk] == ENTRY_IDLE);

    // A snoop or read is either waiting to issue or issued, never both
    // A write may wait behind one that is out, as a poisoned copy after a failure does.
    a_entry_snoop_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(entry_q[trk].snoop_pend && entry_q[trk].snoop_out));
    a_entry_read_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(entry_q[trk].read_pend && entry_q[trk].read_out));

    // A waiting entry is on its line's list
    a_entry_wait_listed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !entry_q[trk].waiting || entry_q[trk].listed);

    // An outstanding snoop belongs to a tracker that waits for it, on the same port
    a_snoop_tracked :
    assert property (@(posedge clk) disable iff (!rst_n)
        !out_valid_q[trk] || entry_q[trk].valid && entry_q[trk].snoop_out
        && out_port_q[trk] == entry_q[trk].snoop_port);

    // A tracker that waits for a snoop has it outstanding or its end on the way
    a_snoop_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !entry_q[trk].snoop_out || out_valid_q[trk] || snp_trk_done[trk] || snp_trk_lost[trk]);

    // A snoop ends once, as done or as lost, for a tracker that waits for it
    a_snoop_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(snp_trk_done[trk] || snp_trk_lost[trk])
        || entry_q[trk].snoop_out && !(snp_trk_done[trk] && snp_trk_lost[trk])
        && !out_valid_q[trk]);
  end

endmodule

bind cha_top cha_invariant_checker u_cha_invariant_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .entry_q          (u_tracker.entry_q),
    .out_valid_q      (u_snoop_engine.out_valid_q),
    .out_port_q       (u_snoop_engine.out_port_q),
    .snp_trk_done     (snp_trk_done),
    .snp_trk_lost     (snp_trk_lost),
    .clear_active_q   (u_snoop_filter.clear_active_q),
    .init_done_q      (u_snoop_filter.init_done_q),
    .region_state_q   (u_region_ctrl.rcm_state_o),
    .rcm_credit_refill(rcm_credit_refill)
);
