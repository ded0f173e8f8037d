// Tracker entry state

module cha_tracker_entry
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start of a request, walk or victim transaction
    input logic        insert_i,
    input logic        insert_error_i,
    input logic        insert_walk_i,
    input logic        insert_wait_i,
    input logic        insert_lookup_i,
    input logic        insert_lookup_busy_i,
    input cha_opcode_e insert_opcode_i,
    input logic        read_own_i,
    input logic        writeback_i,
    input logic        append_i,
    input cha_trk_t    append_next_i,
    input logic        victim_alloc_i,
    input logic        victim_snoop_i,
    input cha_port_t   victim_port_i,
    input cha_victim_t victim_slot_i,
    input logic        owner_clear_i,
    input cha_victim_t owner_clear_slot_i,
    input cha_port_t   owner_clear_port_i,

    // Victim search and wait
    input logic     search_done_i,
    input logic     search_found_i,
    input cha_trk_t search_idx_i,
    input logic     victim_release_i,

    // Lookup and decision
    input logic          lookup_load_i,
    input logic          list_wake_i,
    input logic          wake_i,
    input logic          free_valid_i,
    input cha_victim_t   free_slot_i,
    input logic          decision_i,
    input cha_decision_t decision_rec_i,
    input logic          read_inject_taken_i,

    // Actions
    input  logic                        snoop_take_i,
    input  logic                        snoop_done_i,
    input  logic                        snoop_dirty_i,
    input  logic                        snoop_lost_i,
    input  logic                        read_load_i,
    input  logic                        read_done_i,
    input  logic                        response_take_i,
    input  cha_rsp_kind_e               response_kind_i,
    input  logic                        data_sent_i,
    input  logic                        datareq_sent_i,
    input  logic                        beat_i,
    input  logic           [BEAT_W-1:0] beat_num_i,
    input  logic                        write_load_i,
    input  logic                        write_done_i,
    input  logic                        ack_i,
    input  logic                        requester_failed_i,
    input  logic                        requester_grace_over_i,
    input  logic                        snoop_target_failed_i,
    input  logic                        end_i,
    output cha_trk_entry_t              entry_o
);

  localparam logic [BEATS-1:0] ALL_BEATS = '1;

  cha_trk_entry_t entry_q;
  cha_trk_entry_t entry_d;
  logic           decision_active;
  logic           decision_empty;
  logic           data_answer;
  logic           unused_decision_fields;

  assign unused_decision_fields = ^decision_rec_i.trk;

  assign decision_active = decision_rec_i.snoop_host || decision_rec_i.recall ||
                           decision_rec_i.read_mem || decision_rec_i.data_request ||
                           decision_rec_i.send_data || decision_rec_i.send_comp ||
                           decision_rec_i.write_mem || decision_rec_i.wait_ack;
  assign decision_empty = !decision_rec_i.park && !decision_rec_i.alloc_wait && !decision_active;

  // Error answer kind: data for reads and unknown opcodes
  assign data_answer = !(insert_opcode_i inside {OP_CLEAN_UNIQUE, OP_WRITEBACK, OP_EVICT,
                                                 OP_WRITE_PARTIAL});

  always_comb begin
    entry_d = entry_q;
    entry_d.done = entry_q.done || end_i;

    // Join the tail of the line's list
    if (append_i) begin
      entry_d.tail = 1'b0;
      entry_d.next = append_next_i;
    end

    // Start a request or walk transaction
    if (insert_i) begin
      entry_d = '0;
      entry_d.valid = 1'b1;
      entry_d.error = insert_error_i;
      entry_d.walk = insert_walk_i;
      entry_d.listed = !insert_error_i;
      entry_d.tail = !insert_error_i;
      entry_d.waiting = insert_wait_i;
      entry_d.lookup_pend = insert_lookup_i;
      entry_d.lookup_busy = insert_lookup_busy_i;
      entry_d.data_pend = insert_error_i && data_answer;
      entry_d.comp_pend = insert_error_i && !data_answer;
      entry_d.grant = GRANT_NONE;
    end

    // Start a victim tracker
    if (victim_alloc_i) begin
      entry_d = '0;
      entry_d.valid = 1'b1;
      entry_d.victim = 1'b1;
      entry_d.victim_slot = victim_slot_i;
      entry_d.victim_search = 1'b1;
      entry_d.victim_snoop = victim_snoop_i;
      entry_d.snoop_port = victim_port_i;
      entry_d.grant = GRANT_NONE;
    end

    // Drop the recall of an owner that cleared its ownership of the victim line
    if (entry_d.victim && owner_clear_i && (entry_d.victim_slot == owner_clear_slot_i) &&
        (entry_d.snoop_port == owner_clear_port_i)) begin
      entry_d.victim_snoop = 1'b0;
    end

    // Victim search result: wait for the decided transaction, else snoop now
    if (search_done_i) begin
      entry_d.victim_search = 1'b0;
      if (search_found_i) begin
        entry_d.victim_wait = 1'b1;
        entry_d.victim_wait_idx = search_idx_i;
      end else begin
        entry_d.decided = 1'b1;
        entry_d.snoop_pend = entry_q.victim_snoop;
      end
    end
    if (victim_release_i) begin
      entry_d.victim_wait = 1'b0;
      entry_d.decided = 1'b1;
      entry_d.snoop_pend = entry_q.victim_snoop;
    end

    // Lookup taken into the output register
    if (lookup_load_i) begin
      entry_d.lookup_pend = 1'b0;
      entry_d.lookup_busy = 1'b1;
    end

    // Successor becomes the head
    if (list_wake_i) begin
      entry_d.waiting = 1'b0;
      entry_d.lookup_pend = 1'b1;
    end

    // Allocation FIFO wake, which may come with or before the alloc-wait decision
    if (wake_i) begin
      if (entry_q.alloc_wait) begin
        entry_d.alloc_wait  = 1'b0;
        entry_d.lookup_pend = 1'b1;
      end else begin
        entry_d.early_wake = 1'b1;
      end
    end

    // Victim slot freed
    if (entry_q.parked && free_valid_i && (entry_q.park_slot == free_slot_i)) begin
      entry_d.parked = 1'b0;
      entry_d.lookup_pend = 1'b1;
    end

    // Decision. A park on the slot freed in this cycle looks up again at once,
    // because the free pulse that would wake it is already gone.
    // An evict lookup ends the transaction whatever it returns. A park is not
    // waited for, because the victim tracker of that slot waits for this entry.
    if (decision_i) begin
      entry_d.lookup_busy = 1'b0;
      if (entry_q.evict_busy) begin
        entry_d.evict_busy = 1'b0;
      end else if (decision_rec_i.park) begin
        entry_d.replay = 1'b1;
        if (free_valid_i && (decision_rec_i.park_slot == free_slot_i)) begin
          entry_d.lookup_pend = 1'b1;
        end else begin
          entry_d.parked = 1'b1;
          entry_d.park_slot = decision_rec_i.park_slot;
        end
      end else if (decision_rec_i.alloc_wait) begin
        entry_d.replay = 1'b1;
        entry_d.early_wake = 1'b0;
        if (entry_q.early_wake || wake_i) begin
          entry_d.lookup_pend = 1'b1;
        end else begin
          entry_d.alloc_wait = 1'b1;
        end
      end else if (decision_empty && !entry_q.walk) begin
        entry_d.replay = 1'b1;
        entry_d.lookup_pend = 1'b1;
      end else begin
        entry_d.decided = 1'b1;
        entry_d.snoop_pend = decision_rec_i.snoop_host || decision_rec_i.recall;
        entry_d.snoop_port = decision_rec_i.snoop_host ? cha_port_t'(HOST_PORT) :
                                                         cha_port_t'(decision_rec_i.recall_region);
        entry_d.read_pend = decision_rec_i.read_mem && !read_inject_taken_i;
        entry_d.read_out = decision_rec_i.read_mem && read_inject_taken_i;
        entry_d.datareq_pend = decision_rec_i.data_request;
        entry_d.data_pend = decision_rec_i.send_data;
        entry_d.comp_pend = decision_rec_i.send_comp;
        entry_d.grant = decision_rec_i.grant;
        entry_d.write_pend = decision_rec_i.write_mem;
        entry_d.ack_wait = decision_rec_i.wait_ack;
        // A line lost with a failed owner must reach memory poisoned even if the
        // requester fails too, so its slot counts as dirty from the decision on
        if (decision_rec_i.poison) begin
          entry_d.dirty = 1'b1;
        end
      end
    end

    // Snoop or recall queued, answered or lost
    if (snoop_take_i) begin
      entry_d.snoop_pend = 1'b0;
      entry_d.snoop_out  = 1'b1;
    end
    if (snoop_done_i) begin
      entry_d.snoop_out = 1'b0;
      if (snoop_dirty_i) begin
        entry_d.write_pend = 1'b1;
        entry_d.dirty = 1'b1;
      end
    end
    // The tracker poisons the slot itself, so requester bytes that land later follow the poison rule
    if (snoop_lost_i) begin
      entry_d.snoop_out = 1'b0;
      entry_d.write_pend = 1'b1;
      entry_d.dirty = 1'b1;
    end

    // Memory read queued and returned
    if (read_load_i) begin
      entry_d.read_pend = 1'b0;
      entry_d.read_out  = 1'b1;
    end
    if (read_done_i) begin
      entry_d.read_out = 1'b0;
    end

    // Response taken by the response unit
    if (response_take_i) begin
      case (response_kind_i)
        RSPK_DATAREQ: begin
          entry_d.datareq_pend = 1'b0;
          entry_d.data_wait = 1'b1;
          entry_d.beats = '0;
        end
        RSPK_DATA: entry_d.data_pend = 1'b0;
        default:   entry_d.comp_pend = 1'b0;
      endcase
    end

    // Data beat or data request taken by the requester's port
    if (data_sent_i) begin
      entry_d.data_sent = 1'b1;
    end
    if (datareq_sent_i) begin
      entry_d.datareq_sent = 1'b1;
    end

    // Requester data beats
    if (entry_q.data_wait && beat_i) begin
      entry_d.beats[beat_num_i] = 1'b1;
      if ((entry_q.beats | (BEATS'(1) << beat_num_i)) == ALL_BEATS) begin
        entry_d.data_wait = 1'b0;
      end
    end

    // Write copy queued and complete
    if (write_load_i) begin
      entry_d.write_pend = 1'b0;
      entry_d.write_out  = 1'b1;
    end
    if (write_done_i) begin
      entry_d.write_out = 1'b0;
    end

    // Acknowledge
    if (ack_i) begin
      entry_d.ack_wait = 1'b0;
    end

    // Failed requester region. Answers not yet sent to it are dropped: a
    // write-partial whose data request is unsent is cancelled and copies only
    // collected snoop data, a writeback as owner writes its line poisoned, and a
    // read-own whose data never left clears the region's ownership with an evict
    // lookup. An error answer never granted the line, so it only stops waiting.
    if (entry_q.valid && !entry_q.victim && !entry_q.walk && requester_failed_i) begin
      entry_d.orphan = 1'b1;
    end
    if (entry_d.orphan) begin
      if (entry_d.datareq_pend) begin
        entry_d.write_pend = entry_d.dirty || writeback_i;
        entry_d.poison = entry_d.poison || writeback_i;
      end
      if (read_own_i && !entry_q.error && entry_d.data_pend) begin
        entry_d.evict_pend = 1'b1;
      end
      if (entry_d.datareq_pend || entry_d.data_pend || entry_d.comp_pend) begin
        entry_d.ack_wait = 1'b0;
      end
      entry_d.datareq_pend = 1'b0;
      entry_d.data_pend = 1'b0;
      entry_d.comp_pend = 1'b0;
    end

    // Data beats, acknowledges and port reports that reached the port before the
    // failure are still on their way for a few cycles, so wait for them first.
    // Missing write data then poisons the line. A write-partial whose data
    // request was still queued in the response unit is cancelled as above,
    // because the region never took it. A read-own whose data the region took
    // without an acknowledge writes the line poisoned and clears the ownership.
    // A read-own whose data was still queued in the response unit only clears
    // the ownership, because the region never held the line.
    if (entry_d.orphan && requester_grace_over_i) begin
      if (entry_d.data_wait) begin
        if (entry_d.datareq_sent || writeback_i) begin
          entry_d.poison = 1'b1;
        end else begin
          entry_d.write_pend = entry_d.dirty;
        end
      end
      if (read_own_i && !entry_q.error && entry_d.ack_wait) begin
        if (entry_d.data_sent) begin
          entry_d.poison = 1'b1;
          entry_d.write_pend = 1'b1;
        end
        entry_d.evict_pend = 1'b1;
      end
      entry_d.data_wait = 1'b0;
      entry_d.ack_wait  = 1'b0;
    end

    // Drop an undecided request of a failed region once it heads its line. The
    // filter cancels its allocation wait too, so no wake will come for it.
    if (entry_q.orphan && !entry_q.decided && !entry_q.waiting && !entry_q.lookup_busy &&
        (entry_q.lookup_pend || entry_q.parked || entry_q.alloc_wait)) begin
      entry_d.decided = 1'b1;
      entry_d.lookup_pend = 1'b0;
      entry_d.parked = 1'b0;
      entry_d.alloc_wait = 1'b0;
      entry_d.early_wake = 1'b0;
    end

    // Evict lookup once everything else has finished
    if (entry_q.evict_pend && !entry_q.lookup_pend && !entry_q.lookup_busy &&
        !entry_q.snoop_pend && !entry_q.snoop_out && !entry_q.read_pend && !entry_q.read_out &&
        !entry_q.write_pend && !entry_q.write_out) begin
      entry_d.evict_pend = 1'b0;
      entry_d.evict_busy = 1'b1;
      entry_d.replay = 1'b1;
      entry_d.lookup_pend = 1'b1;
    end

    // Failed snoop target before the snoop was queued
    if (entry_q.valid && entry_q.snoop_pend && snoop_target_failed_i) begin
      entry_d.snoop_pend = 1'b0;
      entry_d.write_pend = 1'b1;
      entry_d.dirty = 1'b1;
    end

    // Free the entry after its end cycle
    if (entry_q.done) begin
      entry_d = '0;
      entry_d.grant = GRANT_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  assign entry_o = entry_q;

endmodule
