// Tracker entry with the original and the faulty decision activity

module cha_m36_entry_miter
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic insert_i,
    input logic insert_error_i,
    input logic insert_walk_i,
    input logic insert_wait_i,
    input logic insert_lookup_i,
    input logic insert_lookup_busy_i,
    input cha_opcode_e insert_opcode_i,
    input logic read_own_i,
    input logic writeback_i,
    input logic append_i,
    input cha_trk_t append_next_i,
    input logic victim_alloc_i,
    input logic victim_snoop_i,
    input cha_port_t victim_port_i,
    input cha_victim_t victim_slot_i,
    input logic owner_clear_i,
    input cha_victim_t owner_clear_slot_i,
    input cha_port_t owner_clear_port_i,
    input logic search_done_i,
    input logic search_found_i,
    input cha_trk_t search_idx_i,
    input logic victim_release_i,
    input logic lookup_load_i,
    input logic list_wake_i,
    input logic wake_i,
    input logic free_valid_i,
    input cha_victim_t free_slot_i,
    input logic decision_i,
    input cha_decision_t decision_rec_i,
    input logic read_inject_taken_i,
    input logic snoop_take_i,
    input logic snoop_done_i,
    input logic snoop_dirty_i,
    input logic snoop_lost_i,
    input logic read_load_i,
    input logic read_done_i,
    input logic response_take_i,
    input cha_rsp_kind_e response_kind_i,
    input logic data_sent_i,
    input logic datareq_sent_i,
    input logic beat_i,
    input logic [BEAT_W-1:0] beat_num_i,
    input logic write_load_i,
    input logic write_done_i,
    input logic ack_i,
    input logic requester_failed_i,
    input logic requester_grace_over_i,
    input logic snoop_target_failed_i,
    input logic end_i
);

  cha_trk_entry_t gold_entry;
  cha_trk_entry_t fault_entry;

  cha_m36_entry_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .insert_i(insert_i),
      .insert_error_i(insert_error_i),
      .insert_walk_i(insert_walk_i),
      .insert_wait_i(insert_wait_i),
      .insert_lookup_i(insert_lookup_i),
      .insert_lookup_busy_i(insert_lookup_busy_i),
      .insert_opcode_i(insert_opcode_i),
      .read_own_i(read_own_i),
      .writeback_i(writeback_i),
      .append_i(append_i),
      .append_next_i(append_next_i),
      .victim_alloc_i(victim_alloc_i),
      .victim_snoop_i(victim_snoop_i),
      .victim_port_i(victim_port_i),
      .victim_slot_i(victim_slot_i),
      .owner_clear_i(owner_clear_i),
      .owner_clear_slot_i(owner_clear_slot_i),
      .owner_clear_port_i(owner_clear_port_i),
      .search_done_i(search_done_i),
      .search_found_i(search_found_i),
      .search_idx_i(search_idx_i),
      .victim_release_i(victim_release_i),
      .lookup_load_i(lookup_load_i),
      .list_wake_i(list_wake_i),
      .wake_i(wake_i),
      .free_valid_i(free_valid_i),
      .free_slot_i(free_slot_i),
      .decision_i(decision_i),
      .decision_rec_i(decision_rec_i),
      .read_inject_taken_i(read_inject_taken_i),
      .snoop_take_i(snoop_take_i),
      .snoop_done_i(snoop_done_i),
      .snoop_dirty_i(snoop_dirty_i),
      .snoop_lost_i(snoop_lost_i),
      .read_load_i(read_load_i),
      .read_done_i(read_done_i),
      .response_take_i(response_take_i),
      .response_kind_i(response_kind_i),
      .data_sent_i(data_sent_i),
      .datareq_sent_i(datareq_sent_i),
      .beat_i(beat_i),
      .beat_num_i(beat_num_i),
      .write_load_i(write_load_i),
      .write_done_i(write_done_i),
      .ack_i(ack_i),
      .requester_failed_i(requester_failed_i),
      .requester_grace_over_i(requester_grace_over_i),
      .snoop_target_failed_i(snoop_target_failed_i),
      .end_i(end_i),
      .entry_o(gold_entry)
  );

  cha_m36_entry_fault u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .insert_i(insert_i),
      .insert_error_i(insert_error_i),
      .insert_walk_i(insert_walk_i),
      .insert_wait_i(insert_wait_i),
      .insert_lookup_i(insert_lookup_i),
      .insert_lookup_busy_i(insert_lookup_busy_i),
      .insert_opcode_i(insert_opcode_i),
      .read_own_i(read_own_i),
      .writeback_i(writeback_i),
      .append_i(append_i),
      .append_next_i(append_next_i),
      .victim_alloc_i(victim_alloc_i),
      .victim_snoop_i(victim_snoop_i),
      .victim_port_i(victim_port_i),
      .victim_slot_i(victim_slot_i),
      .owner_clear_i(owner_clear_i),
      .owner_clear_slot_i(owner_clear_slot_i),
      .owner_clear_port_i(owner_clear_port_i),
      .search_done_i(search_done_i),
      .search_found_i(search_found_i),
      .search_idx_i(search_idx_i),
      .victim_release_i(victim_release_i),
      .lookup_load_i(lookup_load_i),
      .list_wake_i(list_wake_i),
      .wake_i(wake_i),
      .free_valid_i(free_valid_i),
      .free_slot_i(free_slot_i),
      .decision_i(decision_i),
      .decision_rec_i(decision_rec_i),
      .read_inject_taken_i(read_inject_taken_i),
      .snoop_take_i(snoop_take_i),
      .snoop_done_i(snoop_done_i),
      .snoop_dirty_i(snoop_dirty_i),
      .snoop_lost_i(snoop_lost_i),
      .read_load_i(read_load_i),
      .read_done_i(read_done_i),
      .response_take_i(response_take_i),
      .response_kind_i(response_kind_i),
      .data_sent_i(data_sent_i),
      .datareq_sent_i(datareq_sent_i),
      .beat_i(beat_i),
      .beat_num_i(beat_num_i),
      .write_load_i(write_load_i),
      .write_done_i(write_done_i),
      .ack_i(ack_i),
      .requester_failed_i(requester_failed_i),
      .requester_grace_over_i(requester_grace_over_i),
      .snoop_target_failed_i(snoop_target_failed_i),
      .end_i(end_i),
      .entry_o(fault_entry)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // A decision for an entry other than a walk that snoops the host or recalls a region also
  // carries another action, a park or an allocation wait. Without the ASSUME_GUARANTEE define
  // the proof is expected to fail, which shows the assumption is needed.
  logic decision_other;

  assign decision_other = decision_rec_i.park || decision_rec_i.alloc_wait
      || decision_rec_i.read_mem || decision_rec_i.data_request || decision_rec_i.send_data
      || decision_rec_i.send_comp || decision_rec_i.write_mem || decision_rec_i.wait_ack;

  always_comb begin
`ifdef ASSUME_GUARANTEE
    if (decision_i && !gold_entry.walk && (decision_rec_i.snoop_host || decision_rec_i.recall)) begin
      assume (decision_other);
    end
`endif
  end

  // The entry state alike
  always_comb begin
    if (started_q) assert (gold_entry == fault_entry);
  end

endmodule
