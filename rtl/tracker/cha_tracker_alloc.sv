// Tracker allocation and line CAM

module cha_tracker_alloc
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Requests and walk spawns
  input  logic         ing_trk_req_valid_c2_i,
  input  cha_ing_req_t ing_trk_req_c2_i,
  output logic         trk_ing_req_ready_c2_o,
  input  logic         walk_trk_spawn_valid_i,
  input  cha_spawn_t   walk_trk_spawn_i,
  output logic         trk_walk_spawn_ready_o,
  input  logic         ing_port_failed_i,

  // Victim records from the filter
  input logic            sf_trk_vic_valid_c6_i,
  input cha_victim_rec_t sf_trk_vic_c6_i,

  // Entry state
  input cha_trk_entry_t [NUM_TRACKERS-1:0] entry_i,

  // Insertion
  output logic                           alloc_ok_q_o,
  output cha_trk_t                       alloc_idx_q_o,
  output logic                           walk_fire_o,
  output logic                           insert_error_o,
  output logic                           insert_lookup_o,
  output logic                           cam_hit_o,
  output logic        [NUM_TRACKERS-1:0] cam_match_o,
  output logic        [NUM_TRACKERS-1:0] insert_onehot_o,
  output cha_line_t                      insert_line_o,
  output cha_port_t                      insert_port_o,
  output cha_opcode_e                    insert_opcode_o,
  output cha_region_t                    insert_region_o,
  output logic        [NUM_TRACKERS-1:0] victim_alloc_o,
  output cha_port_t                      victim_port_o,

  // Request record
  output cha_line_t   [NUM_TRACKERS-1:0]               line_q_o,
  output cha_port_t   [NUM_TRACKERS-1:0]               port_q_o,
  output cha_opcode_e [NUM_TRACKERS-1:0]               opcode_q_o,
  output logic        [NUM_TRACKERS-1:0][TXN_ID_W-1:0] txn_id_q_o,
  output cha_region_t [NUM_TRACKERS-1:0]               walk_region_q_o
);

  logic                                         alloc_ok_q;
  cha_trk_t                                     alloc_idx_q;
  logic                                         walk_turn_q;
  logic                                         ing_fire;
  logic                                         ing_drop;
  logic                                         walk_fire;
  logic                                         insert_fire;
  logic                                         insert_error;
  logic                                         insert_listed;
  cha_line_t                                    insert_line;
  cha_port_t                                    insert_port;
  cha_opcode_e                                  insert_opcode;
  logic        [    TXN_ID_W-1:0]               insert_txn_id;
  cha_region_t                                  insert_region;
  logic        [NUM_TRACKERS-1:0]               insert_onehot;
  logic        [NUM_TRACKERS-1:0]               cam_match;
  logic        [NUM_TRACKERS-1:0]               general_mask;
  logic        [NUM_TRACKERS-1:0]               valid_vec;
  logic        [NUM_TRACKERS-1:0]               done_vec;
  logic        [NUM_TRACKERS-1:0]               free_next;
  logic        [NUM_TRACKERS-1:0]               victim_alloc;
  cha_port_t                                    victim_port;
  cha_line_t   [NUM_TRACKERS-1:0]               line_q;
  cha_port_t   [NUM_TRACKERS-1:0]               port_q;
  cha_opcode_e [NUM_TRACKERS-1:0]               opcode_q;
  logic        [NUM_TRACKERS-1:0][TXN_ID_W-1:0] txn_id_q;
  cha_region_t [NUM_TRACKERS-1:0]               walk_region_q;
  logic                                         unused_victim_owner_valid;

  assign unused_victim_owner_valid = sf_trk_vic_c6_i.owner_valid;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      valid_vec[entry] = entry_i[entry].valid;
      done_vec[entry]  = entry_i[entry].done;
    end
  end

  assign trk_ing_req_ready_c2_o = alloc_ok_q && !walk_turn_q;
  assign trk_walk_spawn_ready_o = alloc_ok_q && walk_turn_q;
  assign ing_fire = ing_trk_req_valid_c2_i && trk_ing_req_ready_c2_o;
  assign walk_fire = walk_trk_spawn_valid_i && trk_walk_spawn_ready_o;
  assign ing_drop = ing_fire && ing_port_failed_i;
  assign insert_fire = (ing_fire && !ing_drop) || walk_fire;
  assign insert_error = ing_fire && !ing_drop && (ing_trk_req_c2_i.error != ERR_NONE);
  assign insert_listed = insert_fire && !insert_error;

  // Select the inserted record by the registered turn
  always_comb begin
    if (walk_turn_q) begin
      insert_line   = walk_trk_spawn_i.line;
      insert_port   = region_port(walk_trk_spawn_i.region);
      insert_opcode = OP_WALK;
      insert_txn_id = '0;
      insert_region = walk_trk_spawn_i.region;
    end else begin
      insert_line   = ing_trk_req_c2_i.line;
      insert_port   = ing_trk_req_c2_i.port;
      insert_opcode = ing_trk_req_c2_i.opcode;
      insert_txn_id = ing_trk_req_c2_i.txn_id;
      insert_region = '0;
    end
  end

  always_comb begin
    general_mask = '0;
    general_mask[NUM_GENERAL-1:0] = '1;
  end

  assign insert_onehot = insert_fire ? (NUM_TRACKERS'(1) << alloc_idx_q) : '0;

  // Find the tail of the line's wait list. An ending tail is left out, so the
  // insertion becomes the head instead of waiting on an entry that never wakes it.
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      cam_match[entry] = general_mask[entry] && entry_i[entry].valid && entry_i[entry].listed &&
                         entry_i[entry].tail && !entry_i[entry].done && (line_q[entry] == insert_line);
    end
  end

  // Pick the next free general entry, counting this cycle's allocation and ends
  assign free_next = general_mask & ((~valid_vec & ~insert_onehot) | done_vec);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ok_q  <= 1'b1;
      alloc_idx_q <= '0;
      walk_turn_q <= 1'b0;
    end else begin
      alloc_ok_q  <= (free_next != '0);
      alloc_idx_q <= first_set(free_next);
      walk_turn_q <= walk_trk_spawn_valid_i && !walk_fire;
    end
  end

  // Victim trackers, one per victim buffer slot
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      victim_alloc[entry] = (entry >= FIRST_VICTIM_TRK) && sf_trk_vic_valid_c6_i &&
                            (FIRST_VICTIM_TRK + 32'(sf_trk_vic_c6_i.slot) == entry);
    end
  end

  assign victim_port = sf_trk_vic_c6_i.host_present ? cha_port_t'(HOST_PORT) : region_port(
    sf_trk_vic_c6_i.owner
  );

  // Record fields
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (insert_onehot[entry]) begin
        line_q[entry] <= insert_line;
        port_q[entry] <= insert_port;
        opcode_q[entry] <= insert_opcode;
        txn_id_q[entry] <= insert_txn_id;
        walk_region_q[entry] <= insert_region;
      end else if ((entry >= FIRST_VICTIM_TRK) && sf_trk_vic_valid_c6_i &&
                   (FIRST_VICTIM_TRK + 32'(sf_trk_vic_c6_i.slot) == entry)) begin
        line_q[entry] <= sf_trk_vic_c6_i.line;
        port_q[entry] <= victim_port;
        opcode_q[entry] <= OP_NONE;
        txn_id_q[entry] <= '0;
        walk_region_q[entry] <= sf_trk_vic_c6_i.owner;
      end
    end
  end

  assign alloc_ok_q_o = alloc_ok_q;
  assign alloc_idx_q_o = alloc_idx_q;
  assign walk_fire_o = walk_fire;
  assign insert_error_o = insert_error;
  assign insert_lookup_o = insert_listed && (cam_match == '0);
  assign cam_hit_o = insert_listed && (cam_match != '0);
  assign cam_match_o = cam_match;
  assign insert_onehot_o = insert_onehot;
  assign insert_line_o = insert_line;
  assign insert_port_o = insert_port;
  assign insert_opcode_o = insert_opcode;
  assign insert_region_o = insert_region;
  assign victim_alloc_o = victim_alloc;
  assign victim_port_o = victim_port;
  assign line_q_o = line_q;
  assign port_q_o = port_q;
  assign opcode_q_o = opcode_q;
  assign txn_id_q_o = txn_id_q;
  assign walk_region_q_o = walk_region_q;

endmodule
