// Filter walk checker

module cha_sf_walk_checker
  import cha_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic       [ NUM_REGIONS-1:0]                              rcm_walk_join_i,
    input logic       [ NUM_REGIONS-1:0]                              rcm_walk_handoff_i,
    input logic                                                       sf_walk_own_valid_c6_i,
    input cha_spawn_t                                                 sf_walk_own_c6_i,
    input logic                                                       walk_sf_rd_valid_o,
    input cha_set_t                                                   walk_sf_rd_set_o,
    input logic                                                       sf_walk_rd_ready_i,
    input logic                                                       sf_walk_row_valid_i,
    input logic                                                       walk_trk_spawn_valid_o,
    input cha_spawn_t                                                 walk_trk_spawn_o,
    input logic                                                       trk_walk_spawn_ready_i,
    input logic                                                       trk_walk_spawn_done_i,
    input logic       [ NUM_REGIONS-1:0]                              walk_rcm_done_o,
    input logic                                                       row_push_ready,
    input logic       [WALK_LIMIT_W-1:0]                              inflight_q,
    input logic       [WALK_LIMIT_W-1:0]                              limit,
    input logic       [ NUM_REGIONS-1:0]                              member_q,
    input logic       [ NUM_REGIONS-1:0]                              owed_q,
    input logic                                                       handoff_push,
    input logic                                                       handoff_push_ready,
    input logic                                                       handoff_load,
    input cha_spawn_t                                                 handoff_head,
    input logic       [ NUM_REGIONS-1:0][$clog2(HANDOFF_DEPTH+1)-1:0] handoff_count_q,
    input logic                                                       barrier,
    input logic                                                       sf_walk_contend_c3_i,
    input logic                                                       paced,
    input logic                                                       walk_slot_q,
    input logic                                                       read_wait_q,
    input logic                                                       read_fire,
    input logic                                                       spawn_load,
    input logic                                                       spawn_want
);

  // Set read handshake
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_sf_rd_valid_o && !sf_walk_rd_ready_i |=>
      walk_sf_rd_valid_o && $stable(
      walk_sf_rd_set_o
  ));

  // Every returned row has room
  a_row_room :
  assert property (@(posedge clk) disable iff (!rst_n) sf_walk_row_valid_i |-> row_push_ready);

  // Spawn handshake
  a_spawn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_trk_spawn_valid_o && !trk_walk_spawn_ready_i |=>
      walk_trk_spawn_valid_o && $stable(
      walk_trk_spawn_o
  ));

  a_spawn_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_trk_spawn_valid_o |-> member_q[walk_trk_spawn_o.region] || owed_q[walk_trk_spawn_o.region]);

  // Hand-offs: never refused, at most one per credit of a region, spawned as they were taken
  a_handoff_room :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_push |-> handoff_push_ready);

  a_handoff_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    sf_walk_own_valid_c6_i && rcm_walk_handoff_i[sf_walk_own_c6_i.region] |-> handoff_push);

  a_handoff_spawned :
  assert property (@(posedge clk) disable iff (!rst_n)
    handoff_load |=> walk_trk_spawn_valid_o && (walk_trk_spawn_o == $past(
      handoff_head
  )));

  a_handoff_not_in_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_load |-> !barrier);

  // Walk transactions in flight
  a_inflight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= limit);

  a_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(limit) >= 1) && (int'(limit) <= int'(WALK_MAX)));

  a_done_has_spawn :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_walk_spawn_done_i |-> (inflight_q != '0));

  // A region is done only between passes
  a_done_not_member :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_rcm_done_o & member_q) == '0);

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    a_handoff_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(handoff_count_q[region]) <= int'(REGION_CREDITS));

    // Done waits for every hand-off of the region to be spawned and to end
    a_done_after_handoffs :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_rcm_done_o[region] |-> (handoff_count_q[region] == '0) && !owed_q[region]);

    c_handoff :
    cover property (@(posedge clk) disable iff (!rst_n)
      handoff_push && (sf_walk_own_c6_i.region == cha_region_t'(region)));

    c_handoff_after_pass :
    cover property (@(posedge clk) disable iff (!rst_n)
      handoff_push && (sf_walk_own_c6_i.region == cha_region_t'(region)) && !member_q[region]);

    a_join_clears_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcm_walk_join_i[region] |=> member_q[region] && !walk_rcm_done_o[region]);

    c_pass_done :
    cover property (@(posedge clk) disable iff (!rst_n)
      member_q[region] ##1 walk_rcm_done_o[region]);
  end

  // Pacing: one set read or spawn at a time, never two cycles running
  a_pace_on_contend :
  assert property (@(posedge clk) disable iff (!rst_n) sf_walk_contend_c3_i |-> paced);

  a_pace_one :
  assert property (@(posedge clk) disable iff (!rst_n) paced |-> !(read_fire && spawn_load));

  a_pace_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    paced && walk_slot_q |-> !spawn_load && (!read_fire || read_wait_q));

  // A paced walk with work and room starts a read or spawn one cycle after a gap
  a_pace_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    paced && !walk_slot_q && spawn_want |-> spawn_load || walk_sf_rd_valid_o);

  c_paced_spawn :
  cover property (@(posedge clk) disable iff (!rst_n) paced && spawn_load);

  c_paced_read_held :
  cover property (@(posedge clk) disable iff (!rst_n) paced && read_wait_q && read_fire);

  c_two_walkers :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(member_q) > 1);

  c_limit_reached :
  cover property (@(posedge clk) disable iff (!rst_n) (inflight_q == limit) && walk_trk_spawn_valid_o);

endmodule

bind cha_sf_walk cha_sf_walk_checker u_cha_sf_walk_checker (.*);
