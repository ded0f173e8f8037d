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

  // Ownership of a victim line cleared by a failed region's read-own
  input logic        owner_clear_i,
  input cha_victim_t owner_clear_slot_i,
  input cha_port_t   owner_clear_port_i,

  // Entry state
  input cha_trk_entry_t [NUM_TRACKERS-1:0] entry_i,

  // Picks
  output logic     alloc_ok_q_o,
  output cha_trk_t alloc_idx_q_o,
  output logic     victim_ok_q_o,
  output cha_trk_t victim_idx_q_o,

  // Victim-start queue
  output logic                                          victim_start_o,
  output cha_victim_rec_t                               victim_start_rec_o,
  output logic                                          victim_queue_push_o,
  output logic            [$clog2(NUM_VICTIMS + 1)-1:0] victim_queue_count_o,
  output logic            [            NUM_VICTIMS-1:0] victim_queue_valid_o,
  output cha_victim_rec_t [            NUM_VICTIMS-1:0] victim_queue_rec_o,

  // Insertion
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

  localparam int unsigned QUEUE_PTR_W = (NUM_VICTIMS > 1) ? $clog2(NUM_VICTIMS) : 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_VICTIMS + 1);
  localparam int unsigned HELD_COUNT_W = $clog2(NUM_TRACKERS + 1);

  logic                                         alloc_ok_q;
  cha_trk_t                                     alloc_idx_q;
  logic                                         victim_ok_q;
  cha_trk_t                                     victim_idx_q;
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
  logic        [NUM_TRACKERS-1:0]               valid_vec;
  logic        [NUM_TRACKERS-1:0]               done_vec;
  logic        [NUM_TRACKERS-1:0]               victim_vec;
  logic        [NUM_TRACKERS-1:0]               free_next;
  logic        [NUM_TRACKERS-1:0]               held_next;
  logic        [HELD_COUNT_W-1:0]               held_count;
  logic                                         under_limit;
  logic                                         any_free;
  logic                                         two_free;
  cha_trk_t                                     free_first;
  cha_trk_t                                     free_last;
  logic                                         request_ok_next;
  logic                                         victim_ok_next;
  logic        [NUM_TRACKERS-1:0]               victim_alloc;
  cha_port_t                                    victim_port;
  cha_line_t   [NUM_TRACKERS-1:0]               line_q;
  cha_port_t   [NUM_TRACKERS-1:0]               port_q;
  cha_opcode_e [NUM_TRACKERS-1:0]               opcode_q;
  logic        [NUM_TRACKERS-1:0][TXN_ID_W-1:0] txn_id_q;
  cha_region_t [NUM_TRACKERS-1:0]               walk_region_q;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      valid_vec[entry]  = entry_i[entry].valid;
      done_vec[entry]   = entry_i[entry].done;
      victim_vec[entry] = entry_i[entry].victim;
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

  assign insert_onehot = insert_fire ? (NUM_TRACKERS'(1) << alloc_idx_q) : '0;

  // Find the tail of the line's wait list. An ending tail is left out, so the
  // insertion becomes the head instead of waiting on an entry that never wakes it.
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      cam_match[entry] = entry_i[entry].valid && entry_i[entry].listed &&
                         entry_i[entry].tail && !entry_i[entry].done && (line_q[entry] == insert_line);
    end
  end

  // Victim-start queue, one record per slot at most
  cha_victim_rec_t [  NUM_VICTIMS-1:0] queue_rec_q;
  logic            [  NUM_VICTIMS-1:0] queue_valid_q;
  logic            [  QUEUE_PTR_W-1:0] queue_head_q;
  logic            [  QUEUE_PTR_W-1:0] queue_tail_q;
  logic            [QUEUE_COUNT_W-1:0] queue_count_q;
  logic            [QUEUE_COUNT_W-1:0] queue_count_next;
  logic                                queue_empty;
  logic                                queue_push;
  logic                                queue_pop;
  logic                                victim_start;
  cha_victim_rec_t                     victim_start_rec;
  cha_victim_rec_t                     queue_head_rec;

  function automatic logic [QUEUE_PTR_W-1:0] next_ptr(logic [QUEUE_PTR_W-1:0] ptr);
    return (ptr == QUEUE_PTR_W'(NUM_VICTIMS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Read the head as an AND-OR over the positions, since the pointer can name more
  // positions than the queue has
  always_comb begin
    queue_head_rec = '0;
    for (int unsigned position = 0; position < NUM_VICTIMS; position++) begin
      queue_head_rec = queue_head_rec | (
        {$bits(cha_victim_rec_t) {queue_head_q == QUEUE_PTR_W'(position)}} & queue_rec_q[position]);
    end
  end

  // Start the queue head, or a new record at once when nothing is queued
  assign queue_empty = (queue_count_q == '0);
  assign victim_start = victim_ok_q && (!queue_empty || sf_trk_vic_valid_c6_i);
  assign victim_start_rec = queue_empty ? sf_trk_vic_c6_i : queue_head_rec;
  assign queue_pop = victim_start && !queue_empty;
  assign queue_push = sf_trk_vic_valid_c6_i && !(victim_start && queue_empty);
  assign queue_count_next = queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      queue_valid_q <= '0;
    end else begin
      if (queue_push) queue_tail_q <= next_ptr(queue_tail_q);
      if (queue_pop) queue_head_q <= next_ptr(queue_head_q);
      if (queue_push || queue_pop) queue_count_q <= queue_count_next;
      for (int unsigned position = 0; position < NUM_VICTIMS; position++) begin
        if (queue_push && (queue_tail_q == QUEUE_PTR_W'(position))) begin
          queue_valid_q[position] <= 1'b1;
        end else if (queue_pop && (queue_head_q == QUEUE_PTR_W'(position))) begin
          queue_valid_q[position] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned position = 0; position < NUM_VICTIMS; position++) begin
      if (queue_push && (queue_tail_q == QUEUE_PTR_W'(position))) begin
        queue_rec_q[position] <= sf_trk_vic_c6_i;
      end else if (owner_clear_i && (queue_rec_q[position].slot == owner_clear_slot_i) &&
                   (region_port(queue_rec_q[position].owner) == owner_clear_port_i)) begin
        queue_rec_q[position].owner_valid <= 1'b0;
      end
    end
  end

  assign victim_alloc = victim_start ? (NUM_TRACKERS'(1) << victim_idx_q) : '0;

  // Entries free in the next cycle, and those that requests and walk transactions hold
  assign free_next = (~valid_vec & ~insert_onehot & ~victim_alloc) | done_vec;
  assign held_next = valid_vec & ~victim_vec & ~done_vec;
  assign held_count = HELD_COUNT_W'($countones(held_next));
  assign under_limit = insert_fire ? (held_count < HELD_COUNT_W'(REQUEST_LIMIT - 1)) :
                                     (held_count < HELD_COUNT_W'(REQUEST_LIMIT));

  // Pick the lowest free entry for requests and the highest for victims. A single free
  // entry goes to a queued victim first, and to a request only below the limit.
  assign free_first = first_set(free_next);
  assign free_last = last_set(free_next);
  assign any_free = (free_next != '0);
  assign two_free = any_free && (free_first != free_last);
  assign request_ok_next = under_limit && (two_free || (any_free && (queue_count_next == '0)));
  assign victim_ok_next = two_free || (any_free && !request_ok_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ok_q   <= 1'b1;
      alloc_idx_q  <= '0;
      victim_ok_q  <= 1'b1;
      victim_idx_q <= cha_trk_t'(NUM_TRACKERS - 1);
      walk_turn_q  <= 1'b0;
    end else begin
      alloc_ok_q   <= request_ok_next;
      alloc_idx_q  <= free_first;
      victim_ok_q  <= victim_ok_next;
      victim_idx_q <= free_last;
      walk_turn_q  <= walk_trk_spawn_valid_i && !walk_fire;
    end
  end

  assign victim_port = victim_start_rec.host_present ? cha_port_t'(HOST_PORT) : region_port(
    victim_start_rec.owner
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
      end else if (victim_alloc[entry]) begin
        line_q[entry] <= victim_start_rec.line;
        port_q[entry] <= victim_port;
        opcode_q[entry] <= OP_NONE;
        txn_id_q[entry] <= '0;
        walk_region_q[entry] <= victim_start_rec.owner;
      end
    end
  end

  assign alloc_ok_q_o = alloc_ok_q;
  assign alloc_idx_q_o = alloc_idx_q;
  assign victim_ok_q_o = victim_ok_q;
  assign victim_idx_q_o = victim_idx_q;
  assign victim_start_o = victim_start;
  assign victim_start_rec_o = victim_start_rec;
  assign victim_queue_push_o = queue_push;
  assign victim_queue_count_o = queue_count_q;
  assign victim_queue_valid_o = queue_valid_q;
  assign victim_queue_rec_o = queue_rec_q;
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
