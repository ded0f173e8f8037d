// Snoop filter checker

module cha_snoop_filter_checker
  import cha_pkg::*;
(
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   trk_sf_lkp_valid_c3_i,
  input cha_lookup_t                            trk_sf_lkp_c3_i,
  input logic                                   sf_trk_lkp_ready_c3_o,
  input logic                                   walk_sf_rd_valid_i,
  input cha_set_t                               walk_sf_rd_set_i,
  input logic                                   sf_walk_rd_ready_o,
  input logic                                   sf_walk_row_valid_o,
  input cha_walk_row_t                          sf_walk_row_o,
  input logic                                   sf_walk_own_valid_c6_o,
  input cha_spawn_t                             sf_walk_own_c6_o,
  input logic                                   sf_trk_dec_valid_c6_o,
  input cha_decision_t                          sf_trk_dec_c6_o,
  input logic                                   sf_trk_vic_valid_c6_o,
  input cha_victim_rec_t                        sf_trk_vic_c6_o,
  input logic                                   trk_sf_vic_free_valid_q_i,
  input cha_victim_t                            trk_sf_vic_free_slot_q_i,
  input logic                                   sf_trk_wake_valid_q_o,
  input cha_trk_t                               sf_trk_wake_trk_q_o,
  input logic                                   sf_init_done_o,
  input logic                                   lkp_take,
  input logic                                   walk_take,
  input cha_set_t                               rd_set,
  input logic                                   ram_wr_en,
  input cha_set_t                               ram_wr_set,
  input logic                                   c4_bypass_q,
  input logic                                   c5_lkp_valid,
  input logic            [         SF_WAYS-1:0] hit,
  input logic                                   victim_valid,
  input cha_victim_rec_t                        victim,
  input logic                                   wait_alloc,
  input logic                                   wait_room,
  input logic            [ALLOC_FIFO_DEPTH-1:0] queue_live_q,
  input logic                                   need_slot,
  input logic                                   slot_grant,
  input logic            [     NUM_VICTIMS-1:0] slot_valid_q,
  input logic            [     NUM_VICTIMS-1:0] resv_valid_q,
  input cha_trk_t        [     NUM_VICTIMS-1:0] resv_trk_q,
  input cha_lookup_t                            c5_lkp_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic legal_lookup(cha_lookup_t lkp);
    if (lkp.opcode == OP_WALK) return 1'b1;
    if (lkp.port == cha_port_t'(HOST_PORT))
      return (lkp.opcode >= OP_READ_SHARED) && (lkp.opcode <= OP_EVICT);
    return (lkp.port < cha_port_t'(NUM_REGIONS)) && (lkp.opcode >= OP_WRITEBACK)
        && (lkp.opcode <= OP_WRITE_PARTIAL);
  endfunction

  // Every granted read-own hands its line and region to the walk, and nothing else does
  a_own_handoff :
  assert property (sf_trk_dec_valid_c6_o && (sf_trk_dec_c6_o.grant == GRANT_OWNED)
                   |-> sf_walk_own_valid_c6_o);

  a_handoff_is_read_own :
  assert property (sf_walk_own_valid_c6_o |-> sf_trk_dec_valid_c6_o
                   && (sf_trk_dec_c6_o.grant == GRANT_OWNED)
                   && (sf_walk_own_c6_o.line == $past(c5_lkp_q.line))
                   && (region_port(sf_walk_own_c6_o.region) == $past(c5_lkp_q.port)));

  // Clear after reset
  a_init_stays :
  assert property (sf_init_done_o |=> sf_init_done_o);
  a_lookup_after_init :
  assert property (sf_trk_lkp_ready_c3_o |-> sf_init_done_o);
  a_walk_after_init :
  assert property (sf_walk_rd_ready_o |-> sf_init_done_o);
  a_no_output_before_init :
  assert property (!sf_init_done_o |-> !sf_trk_dec_valid_c6_o
      && !sf_walk_row_valid_o && !sf_trk_wake_valid_q_o);

  // Requests held until taken
  a_lookup_held :
  assert property (trk_sf_lkp_valid_c3_i && !sf_trk_lkp_ready_c3_o
      |=> trk_sf_lkp_valid_c3_i && $stable(
      trk_sf_lkp_c3_i
  ));
  a_walk_held :
  assert property (walk_sf_rd_valid_i && !sf_walk_rd_ready_o |=> walk_sf_rd_valid_i && $stable(
      walk_sf_rd_set_i
  ));
  a_lookup_legal :
  assert property (lkp_take |-> legal_lookup(trk_sf_lkp_c3_i));

  // One slot a cycle, and the walk gives way every second slot
  a_one_take :
  assert property (!(lkp_take && walk_take));
  a_walk_gives_way :
  assert property (walk_take ##1 trk_sf_lkp_valid_c3_i |-> !walk_take);

  // Fixed latency
  a_decision_latency :
  assert property (lkp_take |-> ##3 sf_trk_dec_valid_c6_o && (sf_trk_dec_c6_o.trk == $past(
      trk_sf_lkp_c3_i.trk, 3
  )));
  a_decision_source :
  assert property (sf_trk_dec_valid_c6_o |-> $past(lkp_take, 3));
  a_walk_latency :
  assert property (walk_take |-> ##3 sf_walk_row_valid_o && (sf_walk_row_o.set == $past(
      walk_sf_rd_set_i, 3
  )));
  a_walk_source :
  assert property (sf_walk_row_valid_o |-> $past(walk_take, 3));

  // A read of the set being written takes the bypass
  a_bypass :
  assert property ((lkp_take || walk_take) && ram_wr_en && (ram_wr_set == rd_set) |=> c4_bypass_q);

  // Decision shape
  a_one_hit :
  assert property (c5_lkp_valid |-> $onehot0(hit));
  a_snoop_or_recall :
  assert property (sf_trk_dec_valid_c6_o
      |-> !(sf_trk_dec_c6_o.snoop_host && sf_trk_dec_c6_o.recall));
  a_park_alone :
  assert property (sf_trk_dec_valid_c6_o
      && (sf_trk_dec_c6_o.park || sf_trk_dec_c6_o.alloc_wait)
      |-> !(sf_trk_dec_c6_o.park && sf_trk_dec_c6_o.alloc_wait)
      && !sf_trk_dec_c6_o.snoop_host && !sf_trk_dec_c6_o.recall && !sf_trk_dec_c6_o.read_mem
      && !sf_trk_dec_c6_o.data_request && !sf_trk_dec_c6_o.send_data
      && !sf_trk_dec_c6_o.send_comp && !sf_trk_dec_c6_o.write_mem && !sf_trk_dec_c6_o.poison);
  a_data_or_comp :
  assert property (sf_trk_dec_valid_c6_o
      |-> !(sf_trk_dec_c6_o.send_data && sf_trk_dec_c6_o.send_comp));

  // Victims
  a_victim_with_decision :
  assert property (sf_trk_vic_valid_c6_o |-> sf_trk_dec_valid_c6_o
      && !sf_trk_dec_c6_o.park && !sf_trk_dec_c6_o.alloc_wait);
  a_victim_tracked :
  assert property (sf_trk_vic_valid_c6_o
      |-> sf_trk_vic_c6_o.owner_valid || sf_trk_vic_c6_o.host_present);
  a_victim_slot_empty :
  assert property (victim_valid |-> !slot_valid_q[victim.slot]);
  a_victim_reserved_own :
  assert property (victim_valid && resv_valid_q[victim.slot]
      |-> resv_trk_q[victim.slot] == c5_lkp_q.trk);
  a_free_valid_slot :
  assert property (trk_sf_vic_free_valid_q_i |-> slot_valid_q[trk_sf_vic_free_slot_q_i]);

  // The allocation queue fills only with entries cancelled by a region failure
  a_wait_room :
  assert property (c5_lkp_valid && need_slot && !slot_grant && !wait_room |-> queue_live_q != '1);
  c_wait_full :
  cover property (c5_lkp_valid && need_slot && !slot_grant && !wait_room);

  // A woken tracker holds a reserved slot
  // Take the state as arguments, so the assertion samples it
  function automatic logic reserved_for(cha_trk_t trk, logic [NUM_VICTIMS-1:0] valid,
                                        cha_trk_t [NUM_VICTIMS-1:0] owner);
    for (int unsigned slot = 0; slot < NUM_VICTIMS; slot++) begin
      if (valid[slot] && (owner[slot] == trk)) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_wake_reserved :
  assert property (sf_trk_wake_valid_q_o |-> reserved_for(
      sf_trk_wake_trk_q_o, resv_valid_q, resv_trk_q
  ));

  // Interesting cases
  c_victim :
  cover property (sf_trk_vic_valid_c6_o);
  c_park :
  cover property (sf_trk_dec_valid_c6_o && sf_trk_dec_c6_o.park);
  c_alloc_wait :
  cover property (sf_trk_dec_valid_c6_o && sf_trk_dec_c6_o.alloc_wait);
  c_wake :
  cover property (sf_trk_wake_valid_q_o);
  c_bypass :
  cover property (c4_bypass_q);

endmodule

bind cha_snoop_filter cha_snoop_filter_checker u_snoop_filter_checker (
    .*,
    .slot_valid_q(u_victims.slot_valid_q),
    .resv_valid_q(u_victims.resv_valid_q),
    .resv_trk_q  (u_victims.resv_trk_q),
    .queue_live_q(u_victims.queue_live_q)
);
