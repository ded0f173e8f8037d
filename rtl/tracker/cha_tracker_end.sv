// Tracker ends and wakes

module cha_tracker_end
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Entry state
  input cha_trk_entry_t [NUM_TRACKERS-1:0] entry_i,
  input logic           [NUM_TRACKERS-1:0] snoops_done_i,
  input logic           [NUM_TRACKERS-1:0] reads_done_i,

  // Allocation FIFO wake from the filter
  input logic     sf_trk_wake_valid_q_i,
  input cha_trk_t sf_trk_wake_trk_q_i,

  // Ends and wakes by entry
  output logic [NUM_TRACKERS-1:0] end_grant_o,
  output logic [NUM_TRACKERS-1:0] list_wake_o,
  output logic [NUM_TRACKERS-1:0] wake_hit_o,

  // Walk and victim slot reports
  output logic        trk_walk_spawn_done_o,
  output logic        trk_sf_vic_free_valid_q_o,
  output cha_victim_t trk_sf_vic_free_slot_q_o
);

  localparam int unsigned TRK_IDX_W = (NUM_TRACKERS > 1) ? $clog2(NUM_TRACKERS) : 1;

  logic        [NUM_TRACKERS-1:0] end_ready;
  logic        [NUM_TRACKERS-1:0] end_grant;
  logic        [NUM_TRACKERS-1:0] walk_vec;
  logic        [NUM_TRACKERS-1:0] victim_vec;
  logic        [NUM_TRACKERS-1:0] walk_end_gnt;
  logic        [   TRK_IDX_W-1:0] walk_end_idx_unused;
  logic                           walk_end_valid;
  logic        [NUM_TRACKERS-1:0] victim_end_gnt;
  logic        [   TRK_IDX_W-1:0] victim_end_idx_unused;
  logic                           victim_end_valid;
  cha_victim_t                    victim_end_slot;
  logic                           walk_done_q;
  logic                           victim_free_valid_q;
  cha_victim_t                    victim_free_slot_q;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      walk_vec[entry]   = entry_i[entry].walk;
      victim_vec[entry] = entry_i[entry].victim;
      wake_hit_o[entry] = sf_trk_wake_valid_q_i && (sf_trk_wake_trk_q_i == cha_trk_t'(entry));
    end
  end

  // An entry ends once nothing is pending, outstanding or owed
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      end_ready[entry] = entry_i[entry].valid && !entry_i[entry].done &&
                         (entry_i[entry].decided || entry_i[entry].error) && snoops_done_i[entry] &&
                         reads_done_i[entry] && !entry_i[entry].datareq_pend && !entry_i[entry].data_pend &&
                         !entry_i[entry].comp_pend && !entry_i[entry].data_wait && !entry_i[entry].write_pend &&
                         !entry_i[entry].write_out && !entry_i[entry].ack_wait && !entry_i[entry].lookup_busy &&
                         !entry_i[entry].lookup_pend && !entry_i[entry].evict_pend &&
                         !entry_i[entry].evict_busy &&
                         !entry_i[entry].victim_search && !entry_i[entry].victim_wait;
    end
  end

  // One walk end and one victim end a cycle, because each reports on a single pulse
  cha_rr_arb #(
    .N(NUM_TRACKERS)
  ) u_walk_end_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (end_ready & walk_vec),
    .advance_i  (1'b1),
    .gnt_o      (walk_end_gnt),
    .gnt_idx_o  (walk_end_idx_unused),
    .gnt_valid_o(walk_end_valid)
  );

  cha_rr_arb #(
    .N(NUM_TRACKERS)
  ) u_victim_end_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (end_ready & victim_vec),
    .advance_i  (1'b1),
    .gnt_o      (victim_end_gnt),
    .gnt_idx_o  (victim_end_idx_unused),
    .gnt_valid_o(victim_end_valid)
  );

  // Slot of the granted victim, as an AND-OR over the one-hot grant
  always_comb begin
    victim_end_slot = '0;
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      victim_end_slot = victim_end_slot | ({VICTIM_W{victim_end_gnt[entry]}} &
                                           entry_i[entry].victim_slot);
    end
  end

  assign end_grant   = (end_ready & ~walk_vec & ~victim_vec) | walk_end_gnt | victim_end_gnt;

  assign end_grant_o = end_grant;

  // Wake the successor of every entry that ends
  always_comb begin
    list_wake_o = '0;
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (entry_i[entry].done && entry_i[entry].listed && !entry_i[entry].tail) begin
        list_wake_o[entry_i[entry].next] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done_q <= 1'b0;
      victim_free_valid_q <= 1'b0;
      victim_free_slot_q <= '0;
    end else begin
      walk_done_q <= walk_end_valid;
      victim_free_valid_q <= victim_end_valid;
      if (victim_end_valid) begin
        victim_free_slot_q <= victim_end_slot;
      end
    end
  end

  assign trk_walk_spawn_done_o = walk_done_q;
  assign trk_sf_vic_free_valid_q_o = victim_free_valid_q;
  assign trk_sf_vic_free_slot_q_o = victim_free_slot_q;

endmodule
