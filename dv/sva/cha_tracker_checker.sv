// Transaction tracker checker

// Ports take whole records of which only some fields are checked, and the
// disable condition samples the reset that the design uses asynchronously.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module cha_tracker_checker
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
  input logic                                           clk,
  input logic                                           rst_n,
  input logic                                           ing_trk_req_valid_c2_i,
  input logic                                           trk_ing_req_ready_c2_o,
  input cha_trk_t                                       trk_ing_alloc_idx_c2_o,
  input logic             [           NUM_TRACKERS-1:0] trk_ing_no_requester_o,
  input logic                                           trk_walk_spawn_ready_o,
  input logic                                           trk_sf_lkp_valid_c3_o,
  input cha_lookup_t                                    trk_sf_lkp_c3_o,
  input logic                                           sf_trk_lkp_ready_c3_i,
  input logic                                           sf_trk_dec_valid_c6_i,
  input cha_decision_t                                  sf_trk_dec_c6_i,
  input logic                                           sf_trk_vic_valid_c6_i,
  input cha_victim_rec_t                                sf_trk_vic_c6_i,
  input logic                                           trk_sf_vic_free_valid_q_o,
  input logic                                           trk_snp_cmd_valid_o,
  input cha_snp_cmd_t                                   trk_snp_cmd_o,
  input logic             [              NUM_PORTS-1:0] snp_trk_port_ready_i,
  input logic             [           NUM_TRACKERS-1:0] snp_trk_done_i,
  input logic             [           NUM_TRACKERS-1:0] snp_trk_lost_i,
  input logic                                           trk_mem_rd_valid_o,
  input cha_mem_rd_t                                    trk_mem_rd_o,
  input logic                                           mem_trk_rd_ready_i,
  input logic                                           mem_trk_rd_done_valid_i,
  input cha_mem_rd_done_t                               mem_trk_rd_done_i,
  input logic                                           trk_mem_wr_valid_o,
  input cha_mem_wr_t                                    trk_mem_wr_o,
  input logic                                           mem_trk_wr_ready_i,
  input logic                                           mem_trk_wr_done_valid_i,
  input cha_trk_t                                       mem_trk_wr_done_slot_i,
  input logic                                           trk_rsp_cmd_valid_o,
  input cha_rsp_cmd_t                                   trk_rsp_cmd_o,
  input logic             [              NUM_PORTS-1:0] rsp_trk_port_ready_i,
  input logic             [           NUM_TRACKERS-1:0] rsp_trk_datareq_sent_q_i,
  input logic                                           trk_walk_spawn_done_o,
  input cha_trk_entry_t   [           NUM_TRACKERS-1:0] entry_q,
  input cha_line_t        [           NUM_TRACKERS-1:0] line_q,
  input logic                                           alloc_ok_q,
  input cha_trk_t                                       alloc_idx_q,
  input logic                                           victim_ok_q,
  input cha_trk_t                                       victim_idx_q,
  input logic                                           insert_error,
  input logic                                           walk_fire,
  input logic             [           NUM_TRACKERS-1:0] insert_onehot,
  input logic             [           NUM_TRACKERS-1:0] end_grant,
  input logic                                           victim_start,
  input cha_victim_rec_t                                victim_start_rec,
  input logic                                           victim_queue_push,
  input logic             [$clog2(NUM_VICTIMS + 1)-1:0] victim_queue_count,
  input logic             [            NUM_VICTIMS-1:0] victim_queue_valid,
  input cha_victim_rec_t  [            NUM_VICTIMS-1:0] victim_queue_rec,
  input logic                                           owner_clear_q,
  input cha_victim_t                                    owner_clear_slot_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Line list shape: one head and one tail per line
  logic                           two_heads;
  logic                           two_tails;
  logic                           any_free;
  logic        [NUM_TRACKERS-1:0] read_issued_q;
  logic                           read_fire;
  logic                           walk_done_seen;
  int unsigned                    requests_held;
  int unsigned                    victims_held;
  logic        [ NUM_VICTIMS-1:0] slot_started;
  logic        [ NUM_VICTIMS-1:0] slot_queued;

  always_comb begin
    two_heads = 1'b0;
    two_tails = 1'b0;
    any_free = 1'b0;
    walk_done_seen = 1'b0;
    requests_held = 0;
    victims_held = 0;
    slot_started = '0;
    slot_queued = '0;
    for (int unsigned first = 0; first < NUM_TRACKERS; first++) begin
      any_free       = any_free || !entry_q[first].valid;
      walk_done_seen = walk_done_seen || (entry_q[first].done && entry_q[first].walk);
      if (entry_q[first].valid && !entry_q[first].victim) requests_held++;
      if (entry_q[first].valid && entry_q[first].victim) begin
        victims_held++;
        slot_started[entry_q[first].victim_slot] = 1'b1;
      end
      for (int unsigned second = first + 1; second < NUM_TRACKERS; second++) begin
        if (entry_q[first].valid && entry_q[second].valid && entry_q[first].listed &&
            entry_q[second].listed && (line_q[first] == line_q[second])) begin
          if (!entry_q[first].waiting && !entry_q[second].waiting) two_heads = 1'b1;
          if (entry_q[first].tail && entry_q[second].tail) two_tails = 1'b1;
        end
      end
    end
    for (int unsigned position = 0; position < NUM_VICTIMS; position++) begin
      if (victim_queue_valid[position]) slot_queued[victim_queue_rec[position].slot] = 1'b1;
    end
  end

  one_head_per_line :
  assert property (!two_heads);
  one_tail_per_line :
  assert property (!two_tails);

  // A request or walk transaction never takes a reserved entry
  request_limit :
  assert property (requests_held <= REQUEST_LIMIT);

  // Picks name free entries, and never the same one
  alloc_target_free :
  assert property (alloc_ok_q |-> !entry_q[alloc_idx_q].valid);
  victim_target_free :
  assert property (victim_ok_q |-> !entry_q[victim_idx_q].valid);
  picks_differ :
  assert property (alloc_ok_q && victim_ok_q |-> alloc_idx_q != victim_idx_q);
  ready_needs_free :
  assert property (trk_ing_req_ready_c2_o || trk_walk_spawn_ready_o |-> any_free);
  one_insertion :
  assert property (!(trk_ing_req_ready_c2_o && trk_walk_spawn_ready_o));

  // A queued victim gets a freed entry first: a request pick beside a waiting victim
  // comes with a victim pick
  victim_first :
  assert property (alloc_ok_q && (victim_queue_count != '0) |-> victim_ok_q);

  // The victim-start queue never overflows, and a slot is started or queued once
  victim_queue_room :
  assert property (victim_queue_push |-> victim_queue_count < ($clog2(
    NUM_VICTIMS + 1
  ))'(NUM_VICTIMS));
  victim_queue_count_valid :
  assert property (32'(victim_queue_count) == 32'($countones(victim_queue_valid)));
  victim_slot_once :
  assert property ((slot_started & slot_queued) == '0);
  victim_entries_bounded :
  assert property (victims_held <= NUM_VICTIMS);

  // A request handed over takes the entry reported to the ingress, and walk and victim
  // starts are reported as entries without a requester
  alloc_index_reported :
  assert property (ing_trk_req_valid_c2_i && trk_ing_req_ready_c2_o && (insert_onehot != '0) |->
                   insert_onehot[trk_ing_alloc_idx_c2_o] && !trk_ing_no_requester_o[trk_ing_alloc_idx_c2_o]);
  no_requester_starts :
  assert property (trk_ing_no_requester_o ==
                   ((walk_fire ? insert_onehot : '0) | (victim_start ? (NUM_TRACKERS'(1) << victim_idx_q) : '0)));
  request_txn_id_kept :
  assert property (ing_trk_req_valid_c2_i && trk_ing_req_ready_c2_o && (insert_onehot != '0) |=>
                   entry_q[$past(
    trk_ing_alloc_idx_c2_o
  )].valid && !entry_q[$past(
    trk_ing_alloc_idx_c2_o
  )].victim && !entry_q[$past(
    trk_ing_alloc_idx_c2_o
  )].walk);

  // Covers of the victim-start queue
  victim_queue_used :
  cover property (victim_queue_count != '0);
  victim_queue_reserve_exceeded :
  cover property (32'(victim_queue_count) >= NUM_VICTIMS - VICTIM_RESERVE);

  logic request_ending;
  logic victim_ending;

  always_comb begin
    request_ending = 1'b0;
    victim_ending  = 1'b0;
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (end_grant[entry] && !entry_q[entry].victim) request_ending = 1'b1;
      if (end_grant[entry] && entry_q[entry].victim) victim_ending = 1'b1;
    end
  end

  victim_queue_two_ends :
  cover property ((victim_queue_count != '0) && request_ending && victim_ending);

  // Shadow of issued memory reads by tracker number
  assign read_fire = trk_mem_rd_valid_o && mem_trk_rd_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (read_fire && (trk_mem_rd_o.trk == cha_trk_t'(entry))) begin
          read_issued_q[entry] <= 1'b1;
        end else if (mem_trk_rd_done_valid_i && (mem_trk_rd_done_i.trk == cha_trk_t'(entry))) begin
          read_issued_q[entry] <= 1'b0;
        end
      end
    end
  end

  read_id_not_reused :
  assert property (read_fire |-> !read_issued_q[trk_mem_rd_o.trk]);
  read_from_valid_entry :
  assert property (read_fire |-> entry_q[trk_mem_rd_o.trk].valid &&
                                          (trk_mem_rd_o.line == line_q[trk_mem_rd_o.trk]));
  read_done_expected :
  assert property (mem_trk_rd_done_valid_i |-> read_issued_q[mem_trk_rd_done_i.trk]);

  // Shadow of memory writes handed to the memory interface, by slot, until their copy is done
  logic [NUM_TRACKERS-1:0] write_issued_q;
  logic                    write_fire;

  assign write_fire = trk_mem_wr_valid_o && mem_trk_wr_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_issued_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (write_fire && (trk_mem_wr_o.slot == cha_trk_t'(entry))) begin
          write_issued_q[entry] <= 1'b1;
        end else if (mem_trk_wr_done_valid_i && (mem_trk_wr_done_slot_i == cha_trk_t'(entry))) begin
          write_issued_q[entry] <= 1'b0;
        end
      end
    end
  end

  // At most one memory write outstanding per entry
  write_one_outstanding :
  assert property (write_fire |-> !write_issued_q[trk_mem_wr_o.slot]);
  write_done_issued :
  assert property (mem_trk_wr_done_valid_i |-> write_issued_q[mem_trk_wr_done_slot_i]);

  for (genvar entry = 0; entry < NUM_TRACKERS; entry++) begin : g_entry
    // The evict lookup of a failed requester starts only after its write is done
    evict_after_write :
    assert property (entry_q[entry].evict_busy |->
                                        !entry_q[entry].write_pend && !entry_q[entry].write_out &&
                                        !write_issued_q[entry]);

    // No entry ends with anything outstanding
    end_read_answered :
    assert property (entry_q[entry].done |->
                                        !read_issued_q[entry] && !entry_q[entry].read_out &&
                                        !entry_q[entry].read_pend);
    end_snoop_answered :
    assert property (entry_q[entry].done |->
                                         !entry_q[entry].snoop_out && !entry_q[entry].snoop_pend);
    end_write_done :
    assert property (entry_q[entry].done |->
                                     !entry_q[entry].write_out && !entry_q[entry].write_pend);
    end_no_lookup :
    assert property (entry_q[entry].done |->
                                    !entry_q[entry].lookup_busy && !entry_q[entry].lookup_pend);
    done_one_cycle :
    assert property (entry_q[entry].done |=> !entry_q[entry].valid);

    // Answers only for entries that wait for them
    datareq_sent_expected :
    assert property (rsp_trk_datareq_sent_q_i[entry] |->
                     entry_q[entry].valid && entry_q[entry].data_wait &&
                     !entry_q[entry].datareq_sent);
    snoop_answer_expected :
    assert property (snp_trk_done_i[entry] || snp_trk_lost_i[entry] |->
                                            entry_q[entry].valid && entry_q[entry].snoop_out);
    write_done_expected :
    assert property (mem_trk_wr_done_valid_i &&
                                          (mem_trk_wr_done_slot_i == cha_trk_t'(entry)) |->
                                          entry_q[entry].valid && entry_q[entry].write_out);

    // Waiters never look up
    waiter_no_lookup :
    assert property (entry_q[entry].waiting |->
                                       !entry_q[entry].lookup_pend && !entry_q[entry].lookup_busy);
    parked_on_held_slot :
    assert property (entry_q[entry].parked |->
                     slot_started[entry_q[entry].park_slot] || slot_queued[entry_q[entry].park_slot]);
    parked_idle :
    assert property (entry_q[entry].parked || entry_q[entry].alloc_wait |->
                                  !entry_q[entry].lookup_pend && !entry_q[entry].lookup_busy &&
                                  (!entry_q[entry].decided || entry_q[entry].evict_busy));
  end

  // Decisions and victims land on entries in the right state
  decision_expected :
  assert property (sf_trk_dec_valid_c6_i |->
                                       !entry_q[sf_trk_dec_c6_i.trk].victim &&
                                       entry_q[sf_trk_dec_c6_i.trk].valid &&
                                       entry_q[sf_trk_dec_c6_i.trk].lookup_busy);
  decision_one_snoop :
  assert property (sf_trk_dec_valid_c6_i |->
                                       !(sf_trk_dec_c6_i.snoop_host && sf_trk_dec_c6_i.recall));
  owner_clear_held_slot :
  assert property (owner_clear_q |->
                   slot_started[owner_clear_slot_q] || slot_queued[owner_clear_slot_q]);
  victim_slot_free :
  assert property (sf_trk_vic_valid_c6_i |->
                   !slot_started[sf_trk_vic_c6_i.slot] && !slot_queued[sf_trk_vic_c6_i.slot]);
  lookup_from_head :
  assert property (trk_sf_lkp_valid_c3_o |->
                                     entry_q[trk_sf_lkp_c3_o.trk].valid &&
                                     entry_q[trk_sf_lkp_c3_o.trk].lookup_busy &&
                                     !entry_q[trk_sf_lkp_c3_o.trk].waiting &&
                                     (trk_sf_lkp_c3_o.line == line_q[trk_sf_lkp_c3_o.trk]));

  // Handshakes held until taken
  lookup_stable :
  assert property (trk_sf_lkp_valid_c3_o && !sf_trk_lkp_ready_c3_i |=>
                                  trk_sf_lkp_valid_c3_o && $stable(
    trk_sf_lkp_c3_o
  ));
  read_stable :
  assert property (trk_mem_rd_valid_o && !mem_trk_rd_ready_i |=> trk_mem_rd_valid_o && $stable(
    trk_mem_rd_o
  ));
  write_stable :
  assert property (trk_mem_wr_valid_o && !mem_trk_wr_ready_i |=> trk_mem_wr_valid_o && $stable(
    trk_mem_wr_o
  ));
  snoop_port_ready :
  assert property (trk_snp_cmd_valid_o |->
                                     snp_trk_port_ready_i[trk_snp_cmd_o.port] &&
                                     entry_q[trk_snp_cmd_o.trk].snoop_pend);
  response_port_ready :
  assert property (trk_rsp_cmd_valid_o |->
                                        rsp_trk_port_ready_i[trk_rsp_cmd_o.port] &&
                                        !entry_q[trk_rsp_cmd_o.slot].victim &&
                                        entry_q[trk_rsp_cmd_o.slot].valid);
  write_from_valid_entry :
  assert property (trk_mem_wr_valid_o |->
                                           entry_q[trk_mem_wr_o.slot].valid &&
                                           entry_q[trk_mem_wr_o.slot].write_out);

  // Single pulses
  walk_done_pulse :
  assert property (trk_walk_spawn_done_o == walk_done_seen);

  // Known control outputs
  outputs_known :
  assert property (!$isunknown(
    {
      trk_ing_req_ready_c2_o,
      trk_walk_spawn_ready_o,
      trk_sf_lkp_valid_c3_o,
      trk_snp_cmd_valid_o,
      trk_mem_rd_valid_o,
      trk_mem_wr_valid_o,
      trk_rsp_cmd_valid_o,
      trk_sf_vic_free_valid_q_o,
      trk_walk_spawn_done_o
    }
  ));

endmodule

bind cha_tracker cha_tracker_checker u_cha_tracker_checker (.*);
