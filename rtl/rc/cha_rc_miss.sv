// Region cache miss table

module cha_rc_miss
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New request entering the pipeline
    input logic            pipe_miss_new_valid_s0_i,
    input cha_rc_acc_req_t pipe_miss_new_req_s0_i,

    // Candidates for S0
    output logic              miss_pipe_fill_valid_s0_o,
    output cha_rc_cand_t      miss_pipe_fill_s0_o,
    output logic              miss_pipe_fill_second_s0_o,
    output cha_rc_tag_t       miss_pipe_fill_second_tag_s0_o,
    output logic              miss_pipe_fill_second_beat_s0_o,
    output logic              miss_pipe_replay_valid_s0_o,
    output logic              miss_pipe_replay_error_s0_o,
    output cha_rc_cand_t      miss_pipe_replay_s0_o,
    output logic              miss_pipe_retry_valid_s0_o,
    output cha_rc_cand_t      miss_pipe_retry_s0_o,
    input  logic              pipe_miss_recall_valid_s0_i,
    input  cha_line_t         pipe_miss_recall_line_s0_i,
    output logic              miss_pipe_recall_blocked_s0_o,
    input  logic              pipe_miss_take_fill_s0_i,
    input  logic              pipe_miss_take_replay_s0_i,
    input  logic              pipe_miss_take_retry_s0_i,
    output cha_rc_payload_t   miss_pipe_payload_s1_o,
    output cha_rc_line_data_t miss_pipe_fill_line_s1_o,

    // Look up the line in S1
    input  cha_line_t        pipe_miss_lookup_line_s1_i,
    output logic             miss_pipe_cam_hit_s1_o,
    output logic             miss_pipe_cam_miss_s1_o,
    output cha_rc_miss_idx_t miss_pipe_cam_entry_s1_o,
    output logic             miss_pipe_park_hit_s1_o,
    output logic             miss_pipe_error_hit_s1_o,
    output logic             miss_pipe_parked_s1_o,
    output logic             miss_pipe_free_s1_o,
    input  cha_rc_miss_idx_t pipe_miss_entry_s1_i,
    output logic             miss_pipe_entry_replay_s1_o,
    output logic             miss_pipe_entry_aborted_s1_o,

    // S1 update
    input cha_rc_miss_update_t                pipe_miss_update_s1_i,
    input cha_rc_home_t                       pipe_miss_abort_home_s1_i,
    input logic                [RC_HOMES-1:0] pipe_miss_abort_wait_i,

    // Writeback table
    input  logic                         wb_pipe_lookup_hit_i,
    input  cha_rc_wb_idx_t               wb_pipe_lookup_entry_i,
    input  logic                         wb_pipe_reserve_ok_i,
    output logic                         miss_wb_reserve_o,
    output logic           [RC_MISS_W:0] miss_wb_release_count_o,
    input  logic                         wb_miss_free_valid_i,
    input  cha_rc_wb_idx_t               wb_miss_free_entry_i,

    // Home ports
    output logic             [RC_HOMES-1:0]               miss_home_req_valid_o,
    input  logic             [RC_HOMES-1:0]               home_miss_req_ready_i,
    output cha_rc_miss_req_t [RC_HOMES-1:0]               miss_home_req_o,
    input  logic             [RC_HOMES-1:0]               home_tbl_rsp_valid_i,
    input  cha_rsp_t         [RC_HOMES-1:0]               home_tbl_rsp_i,
    input  logic             [RC_HOMES-1:0]               home_miss_dat_valid_i,
    output logic             [RC_HOMES-1:0]               miss_home_dat_ready_o,
    input  cha_dat_t         [RC_HOMES-1:0]               home_miss_dat_i,
    output logic             [RC_HOMES-1:0]               miss_home_ack_valid_o,
    input  logic             [RC_HOMES-1:0]               home_miss_ack_ready_i,
    output logic             [RC_HOMES-1:0][TXN_ID_W-1:0] miss_home_ack_trk_o,
    output logic             [RC_HOMES-1:0]               miss_home_busy_o,

    // Timeouts, errors and status
    input  logic                           regs_all_timeout_tick_i,
    output logic            [RC_HOMES-1:0] miss_regs_err_valid_o,
    output cha_rc_err_rec_t [RC_HOMES-1:0] miss_regs_err_rec_o,
    output cha_rc_events_t                 miss_regs_events_o,
    output logic            [RC_HOMES-1:0] miss_pipe_abort_busy_o
);

  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_REPORT = 2'd2;

  // Entries
  logic               [RC_MISS-1:0]               valid_q;
  cha_rc_entry_kind_e [RC_MISS-1:0]               kind_q;
  cha_line_t          [RC_MISS-1:0]               line_q;
  logic               [RC_MISS-1:0]               reserved_q;
  logic               [RC_MISS-1:0]               wb_wait_q;
  cha_rc_wb_idx_t     [RC_MISS-1:0]               wb_entry_q;
  logic               [RC_MISS-1:0]               sent_q;
  logic               [RC_MISS-1:0][   BEATS-1:0] beats_q;
  logic               [RC_MISS-1:0]               error_q;
  logic               [RC_MISS-1:0]               aborted_q;
  logic               [RC_MISS-1:0][TXN_ID_W-1:0] trk_q;
  logic               [RC_MISS-1:0]               ack_pending_q;
  logic               [RC_MISS-1:0]               fill_picked_q;
  cha_rc_tag_t        [RC_MISS-1:0]               head_q;
  cha_rc_tag_t        [RC_MISS-1:0]               tail_q;
  cha_rc_tag_t        [RC_MISS-1:0]               cursor_q;
  logic               [RC_MISS-1:0]               cursor_valid_q;
  logic               [RC_MISS-1:0][   AGE_W-1:0] age_q;
  logic               [RC_MISS-1:0]               timeout_pending_q;

  cha_rc_home_t       [RC_MISS-1:0]               entry_home;
  logic               [RC_MISS-1:0]               is_miss;

  always_comb begin
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      entry_home[e] = rc_line_home(line_q[e]);
      is_miss[e] = valid_q[e] && (kind_q[e] == ENTRY_MISS);
    end
  end

  // Per-tag store and parked list
  logic [RC_TAGS-1:0] tag_beat;
  logic [RC_TAGS-1:0] tag_store;
  cha_rc_tag_t [RC_TAGS-1:0] tag_next;
  logic link_en;
  cha_rc_tag_t link_tag;
  logic parked;
  cha_rc_tag_t park_head;
  cha_line_t park_line;
  logic payload_rd_en;
  cha_rc_tag_t payload_rd_tag;
  cha_rc_miss_update_t update;

  assign update = pipe_miss_update_s1_i;

  cha_rc_miss_tags u_tags (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_miss_new_valid_s0_i  (pipe_miss_new_valid_s0_i),
      .pipe_miss_new_req_s0_i    (pipe_miss_new_req_s0_i),
      .miss_tags_rd_en_s0_i      (payload_rd_en),
      .miss_tags_rd_tag_s0_i     (payload_rd_tag),
      .tags_pipe_payload_s1_o    (miss_pipe_payload_s1_o),
      .tags_miss_beat_o          (tag_beat),
      .tags_miss_store_o         (tag_store),
      .tags_miss_next_o          (tag_next),
      .miss_tags_link_en_i       (link_en),
      .miss_tags_link_tag_i      (link_tag),
      .miss_tags_link_next_i     (update.tag),
      .miss_tags_park_i          (update.act == MISS_ACT_PARK),
      .miss_tags_unpark_i        (update.unpark),
      .miss_tags_park_tag_i      (update.tag),
      .tags_miss_parked_o        (parked),
      .tags_miss_park_head_o     (park_head),
      .tags_miss_park_line_o     (park_line),
      .pipe_tags_lookup_line_s1_i(pipe_miss_lookup_line_s1_i),
      .tags_pipe_park_hit_s1_o   (miss_pipe_park_hit_s1_o)
  );

  assign link_en  = (update.act == MISS_ACT_JOIN);
  assign link_tag = tail_q[update.entry];

  // Fill buffer
  logic beat_valid;
  cha_rc_home_t beat_home;
  logic [TXN_ID_W-1:0] beat_txn;
  logic [TXN_ID_W-1:0] beat_trk;
  logic beat_number;
  logic beat_error;
  logic beat_accept;
  cha_rc_miss_idx_t beat_entry;

  cha_rc_miss_fill u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .home_miss_dat_valid_i  (home_miss_dat_valid_i),
      .miss_home_dat_ready_o  (miss_home_dat_ready_o),
      .home_miss_dat_i        (home_miss_dat_i),
      .fill_miss_beat_valid_o (beat_valid),
      .fill_miss_beat_home_o  (beat_home),
      .fill_miss_beat_txn_o   (beat_txn),
      .fill_miss_beat_trk_o   (beat_trk),
      .fill_miss_beat_number_o(beat_number),
      .fill_miss_beat_error_o (beat_error),
      .miss_fill_write_i      (beat_accept && !beat_error),
      .miss_fill_rd_en_s0_i   (pipe_miss_take_fill_s0_i),
      .miss_fill_rd_entry_s0_i(miss_pipe_fill_s0_o.entry),
      .fill_pipe_line_s1_o    (miss_pipe_fill_line_s1_o)
  );

  // Check an inbound beat against its entry
  logic beat_done;
  logic beat_error_done;

  assign beat_entry = cha_rc_miss_idx_t'(beat_txn);
  assign beat_accept = beat_valid
      && ((beat_txn >> RC_MISS_W) == '0)
      && is_miss[beat_entry]
      && sent_q[beat_entry]
      && (entry_home[beat_entry] == beat_home)
      && !beats_q[beat_entry][beat_number];
  assign beat_done = beat_accept && ((beats_q[beat_entry] | (BEATS'(1) << beat_number)) == '1);
  assign beat_error_done = beat_done && (error_q[beat_entry] || beat_error);

  // Find a free entry for an allocation
  logic free_any;
  cha_rc_miss_idx_t free_entry;

  always_comb begin
    free_any   = 1'b0;
    free_entry = '0;
    for (int e = RC_MISS - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_any   = 1'b1;
        free_entry = cha_rc_miss_idx_t'(e);
      end
    end
  end

  assign miss_pipe_free_s1_o   = free_any;
  assign miss_pipe_parked_s1_o = parked;

  // Offer a fill, the entry of a held recall first
  logic [RC_MISS-1:0] fill_ready;
  logic [RC_MISS-1:0] recall_match;
  cha_rc_miss_idx_t fill_entry;

  always_comb begin
    fill_ready   = '0;
    recall_match = '0;
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      fill_ready[e] = is_miss[e] && (beats_q[e] == '1) && !error_q[e] && !fill_picked_q[e];
      recall_match[e] = fill_ready[e] && pipe_miss_recall_valid_s0_i
          && (line_q[e] == pipe_miss_recall_line_s0_i);
    end
  end

  assign miss_pipe_recall_blocked_s0_o = (recall_match != '0);

  always_comb begin
    logic [RC_MISS-1:0] pick;
    pick = (recall_match != '0) ? recall_match : fill_ready;
    fill_entry = '0;
    for (int e = RC_MISS - 1; e >= 0; e--) begin
      if (pick[e]) fill_entry = cha_rc_miss_idx_t'(e);
    end
  end

  assign miss_pipe_fill_valid_s0_o = (fill_ready != '0);
  assign miss_pipe_fill_s0_o.entry = fill_entry;
  assign miss_pipe_fill_s0_o.tag = head_q[fill_entry];
  assign miss_pipe_fill_s0_o.line = line_q[fill_entry];
  assign miss_pipe_fill_s0_o.beat = tag_beat[head_q[fill_entry]];
  assign miss_pipe_fill_s0_o.opcode = cha_rc_acc_op_e'(tag_store[head_q[fill_entry]]);

  // Offer the waiter behind the oldest when it is a load, which the fill can complete too
  assign miss_pipe_fill_second_tag_s0_o = tag_next[head_q[fill_entry]];
  assign miss_pipe_fill_second_beat_s0_o = tag_beat[miss_pipe_fill_second_tag_s0_o];
  assign miss_pipe_fill_second_s0_o = (head_q[fill_entry] != tail_q[fill_entry])
      && !tag_store[miss_pipe_fill_second_tag_s0_o];

  // Offer the cursor of an entry that replays or drains its errors
  logic [RC_MISS-1:0] replay_ready;
  cha_rc_miss_idx_t replay_entry;

  always_comb begin
    replay_ready = '0;
    replay_entry = '0;
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      replay_ready[e] = valid_q[e] && cursor_valid_q[e]
          && ((kind_q[e] == ENTRY_REPLAY) || (kind_q[e] == ENTRY_ERROR));
    end
    for (int e = RC_MISS - 1; e >= 0; e--) begin
      if (replay_ready[e]) replay_entry = cha_rc_miss_idx_t'(e);
    end
  end

  assign miss_pipe_replay_valid_s0_o = (replay_ready != '0);
  assign miss_pipe_replay_error_s0_o = (kind_q[replay_entry] == ENTRY_ERROR);
  assign miss_pipe_replay_s0_o.entry = replay_entry;
  assign miss_pipe_replay_s0_o.tag = cursor_q[replay_entry];
  assign miss_pipe_replay_s0_o.line = line_q[replay_entry];
  assign miss_pipe_replay_s0_o.beat = tag_beat[cursor_q[replay_entry]];
  assign miss_pipe_replay_s0_o.opcode = cha_rc_acc_op_e'(tag_store[cursor_q[replay_entry]]);

  // Retry the oldest parked request once an entry is free, one at a time
  logic retry_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retry_busy_q <= 1'b0;
    else if (pipe_miss_take_retry_s0_i) retry_busy_q <= 1'b1;
    else if (update.retry_done) retry_busy_q <= 1'b0;
  end

  assign miss_pipe_retry_valid_s0_o = parked && free_any && !retry_busy_q;
  assign miss_pipe_retry_s0_o.entry = '0;
  assign miss_pipe_retry_s0_o.tag = park_head;
  assign miss_pipe_retry_s0_o.line = park_line;
  assign miss_pipe_retry_s0_o.beat = tag_beat[park_head];
  assign miss_pipe_retry_s0_o.opcode = cha_rc_acc_op_e'(tag_store[park_head]);

  // Read the payload of the waiting request taken in S0
  assign payload_rd_en = pipe_miss_take_fill_s0_i || pipe_miss_take_replay_s0_i
      || pipe_miss_take_retry_s0_i;
  assign payload_rd_tag = pipe_miss_take_fill_s0_i ? miss_pipe_fill_s0_o.tag
      : pipe_miss_take_replay_s0_i ? miss_pipe_replay_s0_o.tag : park_head;

  // Look up the line in S1
  logic [RC_MISS-1:0] cam_match;

  always_comb begin
    miss_pipe_cam_entry_s1_o = '0;
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      cam_match[e] = valid_q[e] && ((kind_q[e] == ENTRY_MISS) || (kind_q[e] == ENTRY_REPLAY))
          && (line_q[e] == pipe_miss_lookup_line_s1_i);
      if (cam_match[e]) miss_pipe_cam_entry_s1_o = miss_pipe_cam_entry_s1_o | cha_rc_miss_idx_t'(e);
    end
  end

  assign miss_pipe_cam_hit_s1_o = (cam_match != '0);

  // Find an entry of the line still draining error responses
  // A request of that line must not take a new entry ahead of those waiters, so the pipeline
  // parks it, and its retry waits until the entry has freed.
  always_comb begin
    miss_pipe_error_hit_s1_o = 1'b0;
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      if (valid_q[e] && (kind_q[e] == ENTRY_ERROR) && (line_q[e] == pipe_miss_lookup_line_s1_i))
        miss_pipe_error_hit_s1_o = 1'b1;
    end
  end

  assign miss_pipe_cam_miss_s1_o = ((cam_match & is_miss) != '0);
  assign miss_pipe_entry_replay_s1_o = valid_q[pipe_miss_entry_s1_i]
      && (kind_q[pipe_miss_entry_s1_i] == ENTRY_REPLAY);
  assign miss_pipe_entry_aborted_s1_o = aborted_q[pipe_miss_entry_s1_i];

  // Reserve a writeback entry at allocation, or later when none is free
  logic start_miss;
  logic reserve_at_start;
  logic reserve_later;
  cha_rc_miss_idx_t start_entry;
  cha_rc_miss_idx_t reserve_entry;
  logic [RC_MISS-1:0] needs_reserve;
  logic abort_now;
  logic [RC_MISS-1:0] abort_hit;
  logic wb_wait_at_start;

  assign abort_now = (update.act == MISS_ACT_ABORT);
  assign start_miss = (update.act == MISS_ACT_ALLOC) || (update.act == MISS_ACT_REMISS);
  assign start_entry = (update.act == MISS_ACT_ALLOC) ? free_entry : update.entry;
  assign reserve_at_start = start_miss && wb_pipe_reserve_ok_i;
  assign wb_wait_at_start = wb_pipe_lookup_hit_i
      && !(wb_miss_free_valid_i && (wb_miss_free_entry_i == wb_pipe_lookup_entry_i));

  always_comb begin
    reserve_entry = '0;
    for (int e = RC_MISS - 1; e >= 0; e--) begin
      needs_reserve[e] = is_miss[e] && !reserved_q[e];
      if (needs_reserve[e]) reserve_entry = cha_rc_miss_idx_t'(e);
    end
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      abort_hit[e] = abort_now && valid_q[e] && (entry_home[e] == pipe_miss_abort_home_s1_i);
    end
  end

  assign reserve_later = !start_miss && !abort_now && !beat_error_done && wb_pipe_reserve_ok_i
      && (needs_reserve != '0);
  assign miss_wb_reserve_o = reserve_at_start || reserve_later;

  // Give back the reservations of entries ended by an error answer or an abort
  always_comb begin
    miss_wb_release_count_o = '0;
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      if (reserved_q[e] && (abort_hit[e] || (beat_error_done && (beat_entry == cha_rc_miss_idx_t'(e)))))
        miss_wb_release_count_o = miss_wb_release_count_o + 1'b1;
    end
  end

  // Offer read-owns and acknowledges, held steady once shown
  // Both stop from the home's abort until the pipeline applies it here. The home's credits come
  // back in that window, and a read-own or acknowledge sent then would be in the new epoch for an
  // entry that the abort is about to end.
  logic [RC_HOMES-1:0] offer_lock_q;
  cha_rc_miss_idx_t [RC_HOMES-1:0] offer_entry_q;
  logic [RC_HOMES-1:0] ack_lock_q;
  cha_rc_miss_idx_t [RC_HOMES-1:0] ack_entry_q;
  cha_rc_miss_idx_t [RC_HOMES-1:0] offer_entry;
  cha_rc_miss_idx_t [RC_HOMES-1:0] ack_entry;
  logic [RC_HOMES-1:0] offer_any;
  logic [RC_HOMES-1:0] ack_any;
  logic [RC_MISS-1:0] ack_leaving;

  always_comb begin
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      offer_any[h] = 1'b0;
      ack_any[h] = 1'b0;
      offer_entry[h] = '0;
      ack_entry[h] = '0;
      for (int e = RC_MISS - 1; e >= 0; e--) begin
        if (is_miss[e] && (entry_home[e] == cha_rc_home_t'(h)) && reserved_q[e] && !wb_wait_q[e]
            && !sent_q[e] && !ack_pending_q[e]) begin
          offer_any[h]   = 1'b1;
          offer_entry[h] = cha_rc_miss_idx_t'(e);
        end
        if (valid_q[e] && (entry_home[e] == cha_rc_home_t'(h)) && ack_pending_q[e]) begin
          ack_any[h]   = 1'b1;
          ack_entry[h] = cha_rc_miss_idx_t'(e);
        end
      end
      if (offer_lock_q[h]) offer_entry[h] = offer_entry_q[h];
      if (ack_lock_q[h]) ack_entry[h] = ack_entry_q[h];
      miss_home_req_valid_o[h] = (offer_lock_q[h] || offer_any[h]) && !pipe_miss_abort_wait_i[h];
      miss_home_req_o[h].entry = offer_entry[h];
      miss_home_req_o[h].line  = line_q[offer_entry[h]];
      miss_home_ack_valid_o[h] = (ack_lock_q[h] || ack_any[h]) && !pipe_miss_abort_wait_i[h];
      miss_home_ack_trk_o[h]   = trk_q[ack_entry[h]];
    end
  end

  always_comb begin
    ack_leaving = '0;
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      if (miss_home_ack_valid_o[h] && home_miss_ack_ready_i[h]) ack_leaving[ack_entry[h]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_lock_q <= '0;
      offer_entry_q <= '0;
      ack_lock_q <= '0;
      ack_entry_q <= '0;
    end else begin
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (abort_now && (pipe_miss_abort_home_s1_i == cha_rc_home_t'(h))) begin
          offer_lock_q[h] <= 1'b0;
          ack_lock_q[h]   <= 1'b0;
        end else begin
          offer_lock_q[h] <= miss_home_req_valid_o[h] && !home_miss_req_ready_i[h];
          offer_entry_q[h] <= offer_entry[h];
          ack_lock_q[h] <= miss_home_ack_valid_o[h] && !home_miss_ack_ready_i[h];
          ack_entry_q[h] <= ack_entry[h];
        end
      end
    end
  end

  // Mark the homes with entries that an abort would end
  // An entry already draining error responses does not count, because an earlier abort or an
  // error answer ended it.
  always_comb begin
    miss_home_busy_o = '0;
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      if (valid_q[e] && (kind_q[e] != ENTRY_ERROR))
        miss_home_busy_o[home_index(entry_home[e])] = 1'b1;
    end
  end

  // Report timeouts, one a home a cycle
  logic [RC_HOMES-1:0] timeout_any;
  logic [RC_HOMES-1:0] timeout_report;
  cha_rc_miss_idx_t [RC_HOMES-1:0] timeout_entry;

  // Update the entries
  cha_rc_tag_t next_of_head;
  cha_rc_tag_t next_of_second;
  cha_rc_tag_t next_of_cursor;
  logic last_waiter;
  logic second_last;
  cha_rc_tag_t fill_head;
  logic fill_empties;

  assign next_of_head = tag_next[head_q[update.entry]];
  assign next_of_cursor = tag_next[cursor_q[replay_entry]];
  assign last_waiter = (head_q[update.entry] == tail_q[update.entry]);
  assign next_of_second = tag_next[next_of_head];
  assign second_last = (next_of_head == tail_q[update.entry]);
  assign fill_head = update.second ? next_of_second : next_of_head;
  assign fill_empties = update.second ? second_last : last_waiter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      kind_q <= {RC_MISS{ENTRY_MISS}};
      line_q <= '0;
      reserved_q <= '0;
      wb_wait_q <= '0;
      wb_entry_q <= '0;
      sent_q <= '0;
      beats_q <= '0;
      error_q <= '0;
      aborted_q <= '0;
      trk_q <= '0;
      ack_pending_q <= '0;
      fill_picked_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      cursor_q <= '0;
      cursor_valid_q <= '0;
      age_q <= '0;
      timeout_pending_q <= '0;
    end else begin
      for (int unsigned e = 0; e < RC_MISS; e++) begin
        logic this_update;
        this_update = (update.entry == cha_rc_miss_idx_t'(e));

        // Take a later reservation, and wake on a writeback free
        if (reserve_later && (reserve_entry == cha_rc_miss_idx_t'(e))) reserved_q[e] <= 1'b1;
        if (wb_miss_free_valid_i && wb_wait_q[e] && (wb_entry_q[e] == wb_miss_free_entry_i))
          wb_wait_q[e] <= 1'b0;

        // Note the read-own and the acknowledge sent
        for (int unsigned h = 0; h < RC_HOMES; h++) begin
          if (miss_home_req_valid_o[h] && home_miss_req_ready_i[h]
              && (offer_entry[h] == cha_rc_miss_idx_t'(e)))
            sent_q[e] <= 1'b1;
        end
        if (ack_leaving[e]) begin
          ack_pending_q[e] <= 1'b0;
          if (kind_q[e] == ENTRY_DONE) valid_q[e] <= 1'b0;
        end

        // Take inbound beats
        if (beat_accept && (beat_entry == cha_rc_miss_idx_t'(e))) begin
          beats_q[e][beat_number] <= 1'b1;
          trk_q[e] <= beat_trk;
          if (beat_error) error_q[e] <= 1'b1;
          if (beat_done && !beat_error_done) ack_pending_q[e] <= 1'b1;
          if (beat_error_done) begin
            kind_q[e] <= ENTRY_ERROR;
            reserved_q[e] <= 1'b0;
            cursor_q[e] <= head_q[e];
            cursor_valid_q[e] <= 1'b1;
          end
        end

        // Age in ticks while the entry waits for the home
        if (is_miss[e] && regs_all_timeout_tick_i && (age_q[e] != AGE_REPORT)) begin
          age_q[e] <= age_q[e] + 1'b1;
          if (age_q[e] == AGE_REPORT - 1'b1) timeout_pending_q[e] <= 1'b1;
        end

        // Move the cursor when S0 takes a replay
        if (pipe_miss_take_replay_s0_i && (replay_entry == cha_rc_miss_idx_t'(e))) begin
          if (cursor_q[e] != tail_q[e]) begin
            cursor_q[e] <= next_of_cursor;
          end else if ((update.act == MISS_ACT_JOIN) && this_update) begin
            cursor_q[e] <= update.tag;
          end else begin
            cursor_valid_q[e] <= 1'b0;
          end
        end

        // Apply the action of the operation leaving S1
        if (this_update || ((update.act == MISS_ACT_ALLOC) && (free_entry == cha_rc_miss_idx_t'(e)))) begin
          unique case (update.act)
            MISS_ACT_ALLOC: begin
              if (free_entry == cha_rc_miss_idx_t'(e)) begin
                valid_q[e] <= 1'b1;
                line_q[e]  <= update.line;
                head_q[e]  <= update.tag;
                tail_q[e]  <= update.tag;
              end
            end
            MISS_ACT_JOIN: begin
              if (this_update) begin
                tail_q[e] <= update.tag;
                if ((kind_q[e] == ENTRY_REPLAY) && !cursor_valid_q[e]) begin
                  cursor_q[e] <= update.tag;
                  cursor_valid_q[e] <= 1'b1;
                end
              end
            end
            MISS_ACT_FILL: begin
              if (this_update) begin
                head_q[e] <= fill_head;
                fill_picked_q[e] <= 1'b0;
                reserved_q[e] <= 1'b0;
                if (fill_empties) begin
                  if (ack_pending_q[e] && !ack_leaving[e]) kind_q[e] <= ENTRY_DONE;
                  else valid_q[e] <= 1'b0;
                end else begin
                  kind_q[e] <= ENTRY_REPLAY;
                  cursor_q[e] <= fill_head;
                  cursor_valid_q[e] <= 1'b1;
                end
              end
            end
            MISS_ACT_POP: begin
              if (this_update) begin
                head_q[e] <= next_of_head;
                if (last_waiter) begin
                  if (ack_pending_q[e] && !ack_leaving[e]) kind_q[e] <= ENTRY_DONE;
                  else valid_q[e] <= 1'b0;
                end
              end
            end
            default: ;
          endcase
        end

        // Start a new or renewed miss clean
        if (start_miss && (start_entry == cha_rc_miss_idx_t'(e))) begin
          kind_q[e] <= ENTRY_MISS;
          reserved_q[e] <= reserve_at_start;
          wb_wait_q[e] <= wb_wait_at_start;
          wb_entry_q[e] <= wb_pipe_lookup_entry_i;
          sent_q[e] <= 1'b0;
          beats_q[e] <= '0;
          error_q[e] <= 1'b0;
          aborted_q[e] <= 1'b0;
          fill_picked_q[e] <= 1'b0;
          cursor_valid_q[e] <= 1'b0;
          age_q[e] <= '0;
          timeout_pending_q[e] <= 1'b0;
        end

        if (pipe_miss_take_fill_s0_i && (fill_entry == cha_rc_miss_idx_t'(e)))
          fill_picked_q[e] <= 1'b1;

        // End every entry of an aborted home with error responses
        if (abort_hit[e]) begin
          kind_q[e] <= ENTRY_ERROR;
          aborted_q[e] <= 1'b1;
          if (kind_q[e] == ENTRY_DONE) valid_q[e] <= 1'b0;
          ack_pending_q[e] <= 1'b0;
          reserved_q[e] <= 1'b0;
          cursor_q[e] <= head_q[e];
          cursor_valid_q[e] <= 1'b1;
          timeout_pending_q[e] <= 1'b0;
        end

        if (timeout_report[home_index(
                entry_home[e]
            )] && (timeout_entry[home_index(
                entry_home[e]
            )] == cha_rc_miss_idx_t'(e)))
          timeout_pending_q[e] <= 1'b0;
      end
    end
  end

  // Send error records per home, beat errors first, then unexpected responses, then timeouts
  logic [RC_HOMES-1:0] rsp_pending_q;
  logic [RC_HOMES-1:0][TXN_ID_W-1:0] rsp_id_q;
  logic [RC_HOMES-1:0] beat_event;
  logic [RC_HOMES-1:0] rsp_report;
  logic [RC_HOMES-1:0] rsp_new;

  always_comb begin
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      beat_event[h] = beat_valid && (beat_home == cha_rc_home_t'(h)) && (!beat_accept || beat_error_done);
      rsp_new[h] = home_tbl_rsp_valid_i[h] && !home_tbl_rsp_i[h].txn_id[RC_TXN_TABLE_BIT];
      rsp_report[h] = rsp_pending_q[h] && !beat_event[h];
      timeout_any[h] = 1'b0;
      timeout_entry[h] = '0;
      for (int e = RC_MISS - 1; e >= 0; e--) begin
        if (timeout_pending_q[e] && valid_q[e] && (entry_home[e] == cha_rc_home_t'(h))) begin
          timeout_any[h]   = 1'b1;
          timeout_entry[h] = cha_rc_miss_idx_t'(e);
        end
      end
      timeout_report[h] = timeout_any[h] && !beat_event[h] && !rsp_pending_q[h];
    end
  end

  // Hold one unexpected response per home. A second one that arrives while it waits is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending_q <= '0;
      rsp_id_q <= '0;
    end else begin
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (rsp_new[h] && (!rsp_pending_q[h] || rsp_report[h])) begin
          rsp_pending_q[h] <= 1'b1;
          rsp_id_q[h] <= home_tbl_rsp_i[h].txn_id;
        end else if (rsp_report[h]) begin
          rsp_pending_q[h] <= 1'b0;
        end
      end
    end
  end

  logic [RC_HOMES-1:0] err_valid;
  cha_rc_err_rec_t [RC_HOMES-1:0] err_rec;
  cha_rc_events_t events;

  always_comb begin
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      err_valid[h] = beat_event[h] || rsp_pending_q[h] || timeout_any[h];
      err_rec[h].home = cha_rc_home_t'(h);
      if (beat_event[h]) begin
        err_rec[h].code = beat_accept ? RC_ERR_ANSWER : RC_ERR_UNEXP_DATA;
        err_rec[h].line = beat_accept ? line_q[beat_entry] : '0;
        err_rec[h].id   = beat_accept ? beat_trk : beat_txn;
      end else if (rsp_pending_q[h]) begin
        err_rec[h].code = RC_ERR_UNEXP_RSP;
        err_rec[h].line = '0;
        err_rec[h].id   = rsp_id_q[h];
      end else begin
        err_rec[h].code = RC_ERR_MISS_TIMEOUT;
        err_rec[h].line = line_q[timeout_entry[h]];
        err_rec[h].id   = rc_miss_txn(timeout_entry[h]);
      end
    end
  end

  // Count events and report status
  always_comb begin
    events = '0;
    events.miss = (update.act == MISS_ACT_ALLOC);
    events.error_answers = RC_EVENT_W'(beat_error_done);
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      if (timeout_report[h]) events.timeouts = events.timeouts + 1'b1;
      miss_pipe_abort_busy_o[h] = 1'b0;
      for (int unsigned e = 0; e < RC_MISS; e++) begin
        if (valid_q[e] && aborted_q[e] && (entry_home[e] == cha_rc_home_t'(h)))
          miss_pipe_abort_busy_o[h] = 1'b1;
      end
    end
  end

  // Register the records and events, which keeps them off the inbound beat path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_regs_err_valid_o <= '0;
      miss_regs_err_rec_o <= '0;
      miss_regs_events_o <= '0;
    end else begin
      miss_regs_err_valid_o <= err_valid;
      miss_regs_err_rec_o <= err_rec;
      miss_regs_events_o <= events;
    end
  end

endmodule
