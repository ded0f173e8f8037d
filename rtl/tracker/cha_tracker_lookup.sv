// Tracker lookup scheduling

module cha_tracker_lookup
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Entry state and record
  input cha_trk_entry_t [NUM_TRACKERS-1:0] entry_i,
  input cha_line_t      [NUM_TRACKERS-1:0] line_i,
  input cha_port_t      [NUM_TRACKERS-1:0] port_i,
  input cha_opcode_e    [NUM_TRACKERS-1:0] opcode_i,
  input cha_region_t    [NUM_TRACKERS-1:0] walk_region_i,

  // Requester failure, registered and current, by entry
  input logic [NUM_TRACKERS-1:0] requester_failed_q_i,
  input logic [NUM_TRACKERS-1:0] requester_failed_i,

  // Insertion of this cycle
  input logic                           insert_lookup_i,
  input logic        [NUM_TRACKERS-1:0] insert_onehot_i,
  input cha_trk_t                       alloc_idx_i,
  input logic                           walk_fire_i,
  input cha_line_t                      insert_line_i,
  input cha_port_t                      insert_port_i,
  input cha_opcode_e                    insert_opcode_i,
  input cha_region_t                    insert_region_i,

  // Lookup to the snoop filter
  output logic                           trk_sf_lkp_valid_c3_o,
  output cha_lookup_t                    trk_sf_lkp_c3_o,
  input  logic                           sf_trk_lkp_ready_c3_i,
  output logic        [NUM_TRACKERS-1:0] lookup_load_o,
  output logic                           lookup_load_new_o
);

  localparam int unsigned TRK_IDX_W = (NUM_TRACKERS > 1) ? $clog2(NUM_TRACKERS) : 1;

  logic                           lookup_valid_q;
  cha_lookup_t                    lookup_q;
  logic                           lookup_room;
  logic        [NUM_TRACKERS-1:0] lookup_pend_vec;
  logic        [NUM_TRACKERS-1:0] lookup_gnt;
  logic        [   TRK_IDX_W-1:0] lookup_gnt_idx;
  logic                           lookup_gnt_valid;
  logic                           lookup_load_pend;
  logic                           lookup_block;
  logic                           lookup_load_new;
  logic        [NUM_TRACKERS-1:0] lookup_load;
  cha_trk_t                       lookup_pick;

  // Send no lookup of an undecided request once its region has failed; it is dropped
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      lookup_pend_vec[entry] = entry_i[entry].lookup_pend &&
                               !(!entry_i[entry].decided && !entry_i[entry].walk &&
                                 (entry_i[entry].orphan || requester_failed_q_i[entry]));
    end
  end

  // Hold back a pick whose region fails in this very cycle
  assign lookup_block = !entry_i[lookup_pick].decided && !entry_i[lookup_pick].walk &&
                        requester_failed_i[lookup_pick];
  assign lookup_room = !lookup_valid_q || sf_trk_lkp_ready_c3_i;
  assign lookup_load_pend = lookup_room && lookup_gnt_valid && !lookup_block;
  assign lookup_load_new = lookup_room && !lookup_gnt_valid && insert_lookup_i;
  assign lookup_pick = cha_trk_t'(lookup_gnt_idx);

  cha_rr_arb #(
    .N(NUM_TRACKERS)
  ) u_lookup_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (lookup_pend_vec),
    .advance_i  (lookup_room),
    .gnt_o      (lookup_gnt),
    .gnt_idx_o  (lookup_gnt_idx),
    .gnt_valid_o(lookup_gnt_valid)
  );

  always_comb begin
    lookup_load = '0;
    if (lookup_load_pend) lookup_load = lookup_gnt;
    if (lookup_load_new) lookup_load = insert_onehot_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_room) begin
      lookup_valid_q <= lookup_load_pend || lookup_load_new;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_load_pend) begin
      lookup_q.trk <= lookup_pick;
      lookup_q.kind <= entry_i[lookup_pick].walk ? LKP_WALK :
                       entry_i[lookup_pick].replay ? LKP_REPLAY : LKP_NEW;
      lookup_q.opcode <= entry_i[lookup_pick].evict_busy ? OP_EVICT : opcode_i[lookup_pick];
      lookup_q.port <= port_i[lookup_pick];
      lookup_q.walk_region <= walk_region_i[lookup_pick];
      lookup_q.line <= line_i[lookup_pick];
    end else if (lookup_load_new) begin
      lookup_q.trk <= alloc_idx_i;
      lookup_q.kind <= walk_fire_i ? LKP_WALK : LKP_NEW;
      lookup_q.opcode <= insert_opcode_i;
      lookup_q.port <= insert_port_i;
      lookup_q.walk_region <= insert_region_i;
      lookup_q.line <= insert_line_i;
    end
  end

  assign trk_sf_lkp_valid_c3_o = lookup_valid_q;
  assign trk_sf_lkp_c3_o = lookup_q;
  assign lookup_load_o = lookup_load;
  assign lookup_load_new_o = lookup_load_new;

endmodule
