// Miss table with the original and the faulty new-miss cursor flag

module cha_rc04_miss_miter
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pipe_miss_new_valid_s0_i,
    input cha_rc_acc_req_t         pipe_miss_new_req_s0_i,
    input logic                    pipe_miss_recall_valid_s0_i,
    input cha_line_t               pipe_miss_recall_line_s0_i,
    input logic                    pipe_miss_take_fill_s0_i,
    input logic                    pipe_miss_take_replay_s0_i,
    input logic                    pipe_miss_take_retry_s0_i,
    input cha_line_t               pipe_miss_lookup_line_s1_i,
    input cha_rc_miss_idx_t        pipe_miss_entry_s1_i,
    input cha_rc_miss_update_t     pipe_miss_update_s1_i,
    input cha_rc_home_t            pipe_miss_abort_home_s1_i,
    input logic [RC_HOMES-1:0]     pipe_miss_abort_wait_i,
    input logic                    wb_pipe_lookup_hit_i,
    input cha_rc_wb_idx_t          wb_pipe_lookup_entry_i,
    input logic                    wb_pipe_reserve_ok_i,
    input logic                    wb_miss_free_valid_i,
    input cha_rc_wb_idx_t          wb_miss_free_entry_i,
    input logic [RC_HOMES-1:0]     home_miss_req_ready_i,
    input logic [RC_HOMES-1:0]     home_tbl_rsp_valid_i,
    input cha_rsp_t [RC_HOMES-1:0] home_tbl_rsp_i,
    input logic [RC_HOMES-1:0]     home_miss_dat_valid_i,
    input cha_dat_t [RC_HOMES-1:0] home_miss_dat_i,
    input logic [RC_HOMES-1:0]     home_miss_ack_ready_i,
    input logic                    regs_all_timeout_tick_i
);

  // Outputs of both copies
  logic gold_miss_pipe_fill_valid_s0;
  logic fault_miss_pipe_fill_valid_s0;
  cha_rc_cand_t gold_miss_pipe_fill_s0;
  cha_rc_cand_t fault_miss_pipe_fill_s0;
  logic gold_miss_pipe_fill_second_s0;
  logic fault_miss_pipe_fill_second_s0;
  cha_rc_tag_t gold_miss_pipe_fill_second_tag_s0;
  cha_rc_tag_t fault_miss_pipe_fill_second_tag_s0;
  logic gold_miss_pipe_fill_second_beat_s0;
  logic fault_miss_pipe_fill_second_beat_s0;
  logic gold_miss_pipe_replay_valid_s0;
  logic fault_miss_pipe_replay_valid_s0;
  logic gold_miss_pipe_replay_error_s0;
  logic fault_miss_pipe_replay_error_s0;
  cha_rc_cand_t gold_miss_pipe_replay_s0;
  cha_rc_cand_t fault_miss_pipe_replay_s0;
  logic gold_miss_pipe_retry_valid_s0;
  logic fault_miss_pipe_retry_valid_s0;
  cha_rc_cand_t gold_miss_pipe_retry_s0;
  cha_rc_cand_t fault_miss_pipe_retry_s0;
  logic gold_miss_pipe_recall_blocked_s0;
  logic fault_miss_pipe_recall_blocked_s0;
  cha_rc_payload_t gold_miss_pipe_payload_s1;
  cha_rc_payload_t fault_miss_pipe_payload_s1;
  cha_rc_line_data_t gold_miss_pipe_fill_line_s1;
  cha_rc_line_data_t fault_miss_pipe_fill_line_s1;
  logic gold_miss_pipe_cam_hit_s1;
  logic fault_miss_pipe_cam_hit_s1;
  logic gold_miss_pipe_cam_miss_s1;
  logic fault_miss_pipe_cam_miss_s1;
  cha_rc_miss_idx_t gold_miss_pipe_cam_entry_s1;
  cha_rc_miss_idx_t fault_miss_pipe_cam_entry_s1;
  logic gold_miss_pipe_park_hit_s1;
  logic fault_miss_pipe_park_hit_s1;
  logic gold_miss_pipe_error_hit_s1;
  logic fault_miss_pipe_error_hit_s1;
  logic gold_miss_pipe_parked_s1;
  logic fault_miss_pipe_parked_s1;
  logic gold_miss_pipe_free_s1;
  logic fault_miss_pipe_free_s1;
  logic gold_miss_pipe_entry_replay_s1;
  logic fault_miss_pipe_entry_replay_s1;
  logic gold_miss_pipe_entry_aborted_s1;
  logic fault_miss_pipe_entry_aborted_s1;
  logic gold_miss_wb_reserve;
  logic fault_miss_wb_reserve;
  logic [RC_MISS_W:0] gold_miss_wb_release_count;
  logic [RC_MISS_W:0] fault_miss_wb_release_count;
  logic [RC_HOMES-1:0] gold_miss_home_req_valid;
  logic [RC_HOMES-1:0] fault_miss_home_req_valid;
  cha_rc_miss_req_t [RC_HOMES-1:0] gold_miss_home_req;
  cha_rc_miss_req_t [RC_HOMES-1:0] fault_miss_home_req;
  logic [RC_HOMES-1:0] gold_miss_home_dat_ready;
  logic [RC_HOMES-1:0] fault_miss_home_dat_ready;
  logic [RC_HOMES-1:0] gold_miss_home_ack_valid;
  logic [RC_HOMES-1:0] fault_miss_home_ack_valid;
  logic [RC_HOMES-1:0][TXN_ID_W-1:0] gold_miss_home_ack_trk;
  logic [RC_HOMES-1:0][TXN_ID_W-1:0] fault_miss_home_ack_trk;
  logic [RC_HOMES-1:0] gold_miss_home_busy;
  logic [RC_HOMES-1:0] fault_miss_home_busy;
  logic [RC_HOMES-1:0] gold_miss_regs_err_valid;
  logic [RC_HOMES-1:0] fault_miss_regs_err_valid;
  cha_rc_err_rec_t [RC_HOMES-1:0] gold_miss_regs_err_rec;
  cha_rc_err_rec_t [RC_HOMES-1:0] fault_miss_regs_err_rec;
  cha_rc_events_t gold_miss_regs_events;
  cha_rc_events_t fault_miss_regs_events;
  logic [RC_HOMES-1:0] gold_miss_pipe_abort_busy;
  logic [RC_HOMES-1:0] fault_miss_pipe_abort_busy;

  cha_rc_miss u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_miss_new_valid_s0_i(pipe_miss_new_valid_s0_i),
      .pipe_miss_new_req_s0_i(pipe_miss_new_req_s0_i),
      .miss_pipe_fill_valid_s0_o(gold_miss_pipe_fill_valid_s0),
      .miss_pipe_fill_s0_o(gold_miss_pipe_fill_s0),
      .miss_pipe_fill_second_s0_o(gold_miss_pipe_fill_second_s0),
      .miss_pipe_fill_second_tag_s0_o(gold_miss_pipe_fill_second_tag_s0),
      .miss_pipe_fill_second_beat_s0_o(gold_miss_pipe_fill_second_beat_s0),
      .miss_pipe_replay_valid_s0_o(gold_miss_pipe_replay_valid_s0),
      .miss_pipe_replay_error_s0_o(gold_miss_pipe_replay_error_s0),
      .miss_pipe_replay_s0_o(gold_miss_pipe_replay_s0),
      .miss_pipe_retry_valid_s0_o(gold_miss_pipe_retry_valid_s0),
      .miss_pipe_retry_s0_o(gold_miss_pipe_retry_s0),
      .pipe_miss_recall_valid_s0_i(pipe_miss_recall_valid_s0_i),
      .pipe_miss_recall_line_s0_i(pipe_miss_recall_line_s0_i),
      .miss_pipe_recall_blocked_s0_o(gold_miss_pipe_recall_blocked_s0),
      .pipe_miss_take_fill_s0_i(pipe_miss_take_fill_s0_i),
      .pipe_miss_take_replay_s0_i(pipe_miss_take_replay_s0_i),
      .pipe_miss_take_retry_s0_i(pipe_miss_take_retry_s0_i),
      .miss_pipe_payload_s1_o(gold_miss_pipe_payload_s1),
      .miss_pipe_fill_line_s1_o(gold_miss_pipe_fill_line_s1),
      .pipe_miss_lookup_line_s1_i(pipe_miss_lookup_line_s1_i),
      .miss_pipe_cam_hit_s1_o(gold_miss_pipe_cam_hit_s1),
      .miss_pipe_cam_miss_s1_o(gold_miss_pipe_cam_miss_s1),
      .miss_pipe_cam_entry_s1_o(gold_miss_pipe_cam_entry_s1),
      .miss_pipe_park_hit_s1_o(gold_miss_pipe_park_hit_s1),
      .miss_pipe_error_hit_s1_o(gold_miss_pipe_error_hit_s1),
      .miss_pipe_parked_s1_o(gold_miss_pipe_parked_s1),
      .miss_pipe_free_s1_o(gold_miss_pipe_free_s1),
      .pipe_miss_entry_s1_i(pipe_miss_entry_s1_i),
      .miss_pipe_entry_replay_s1_o(gold_miss_pipe_entry_replay_s1),
      .miss_pipe_entry_aborted_s1_o(gold_miss_pipe_entry_aborted_s1),
      .pipe_miss_update_s1_i(pipe_miss_update_s1_i),
      .pipe_miss_abort_home_s1_i(pipe_miss_abort_home_s1_i),
      .pipe_miss_abort_wait_i(pipe_miss_abort_wait_i),
      .wb_pipe_lookup_hit_i(wb_pipe_lookup_hit_i),
      .wb_pipe_lookup_entry_i(wb_pipe_lookup_entry_i),
      .wb_pipe_reserve_ok_i(wb_pipe_reserve_ok_i),
      .miss_wb_reserve_o(gold_miss_wb_reserve),
      .miss_wb_release_count_o(gold_miss_wb_release_count),
      .wb_miss_free_valid_i(wb_miss_free_valid_i),
      .wb_miss_free_entry_i(wb_miss_free_entry_i),
      .miss_home_req_valid_o(gold_miss_home_req_valid),
      .home_miss_req_ready_i(home_miss_req_ready_i),
      .miss_home_req_o(gold_miss_home_req),
      .home_tbl_rsp_valid_i(home_tbl_rsp_valid_i),
      .home_tbl_rsp_i(home_tbl_rsp_i),
      .home_miss_dat_valid_i(home_miss_dat_valid_i),
      .miss_home_dat_ready_o(gold_miss_home_dat_ready),
      .home_miss_dat_i(home_miss_dat_i),
      .miss_home_ack_valid_o(gold_miss_home_ack_valid),
      .home_miss_ack_ready_i(home_miss_ack_ready_i),
      .miss_home_ack_trk_o(gold_miss_home_ack_trk),
      .miss_home_busy_o(gold_miss_home_busy),
      .regs_all_timeout_tick_i(regs_all_timeout_tick_i),
      .miss_regs_err_valid_o(gold_miss_regs_err_valid),
      .miss_regs_err_rec_o(gold_miss_regs_err_rec),
      .miss_regs_events_o(gold_miss_regs_events),
      .miss_pipe_abort_busy_o(gold_miss_pipe_abort_busy)
  );

  cha_rc_miss_fault u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_miss_new_valid_s0_i(pipe_miss_new_valid_s0_i),
      .pipe_miss_new_req_s0_i(pipe_miss_new_req_s0_i),
      .miss_pipe_fill_valid_s0_o(fault_miss_pipe_fill_valid_s0),
      .miss_pipe_fill_s0_o(fault_miss_pipe_fill_s0),
      .miss_pipe_fill_second_s0_o(fault_miss_pipe_fill_second_s0),
      .miss_pipe_fill_second_tag_s0_o(fault_miss_pipe_fill_second_tag_s0),
      .miss_pipe_fill_second_beat_s0_o(fault_miss_pipe_fill_second_beat_s0),
      .miss_pipe_replay_valid_s0_o(fault_miss_pipe_replay_valid_s0),
      .miss_pipe_replay_error_s0_o(fault_miss_pipe_replay_error_s0),
      .miss_pipe_replay_s0_o(fault_miss_pipe_replay_s0),
      .miss_pipe_retry_valid_s0_o(fault_miss_pipe_retry_valid_s0),
      .miss_pipe_retry_s0_o(fault_miss_pipe_retry_s0),
      .pipe_miss_recall_valid_s0_i(pipe_miss_recall_valid_s0_i),
      .pipe_miss_recall_line_s0_i(pipe_miss_recall_line_s0_i),
      .miss_pipe_recall_blocked_s0_o(fault_miss_pipe_recall_blocked_s0),
      .pipe_miss_take_fill_s0_i(pipe_miss_take_fill_s0_i),
      .pipe_miss_take_replay_s0_i(pipe_miss_take_replay_s0_i),
      .pipe_miss_take_retry_s0_i(pipe_miss_take_retry_s0_i),
      .miss_pipe_payload_s1_o(fault_miss_pipe_payload_s1),
      .miss_pipe_fill_line_s1_o(fault_miss_pipe_fill_line_s1),
      .pipe_miss_lookup_line_s1_i(pipe_miss_lookup_line_s1_i),
      .miss_pipe_cam_hit_s1_o(fault_miss_pipe_cam_hit_s1),
      .miss_pipe_cam_miss_s1_o(fault_miss_pipe_cam_miss_s1),
      .miss_pipe_cam_entry_s1_o(fault_miss_pipe_cam_entry_s1),
      .miss_pipe_park_hit_s1_o(fault_miss_pipe_park_hit_s1),
      .miss_pipe_error_hit_s1_o(fault_miss_pipe_error_hit_s1),
      .miss_pipe_parked_s1_o(fault_miss_pipe_parked_s1),
      .miss_pipe_free_s1_o(fault_miss_pipe_free_s1),
      .pipe_miss_entry_s1_i(pipe_miss_entry_s1_i),
      .miss_pipe_entry_replay_s1_o(fault_miss_pipe_entry_replay_s1),
      .miss_pipe_entry_aborted_s1_o(fault_miss_pipe_entry_aborted_s1),
      .pipe_miss_update_s1_i(pipe_miss_update_s1_i),
      .pipe_miss_abort_home_s1_i(pipe_miss_abort_home_s1_i),
      .pipe_miss_abort_wait_i(pipe_miss_abort_wait_i),
      .wb_pipe_lookup_hit_i(wb_pipe_lookup_hit_i),
      .wb_pipe_lookup_entry_i(wb_pipe_lookup_entry_i),
      .wb_pipe_reserve_ok_i(wb_pipe_reserve_ok_i),
      .miss_wb_reserve_o(fault_miss_wb_reserve),
      .miss_wb_release_count_o(fault_miss_wb_release_count),
      .wb_miss_free_valid_i(wb_miss_free_valid_i),
      .wb_miss_free_entry_i(wb_miss_free_entry_i),
      .miss_home_req_valid_o(fault_miss_home_req_valid),
      .home_miss_req_ready_i(home_miss_req_ready_i),
      .miss_home_req_o(fault_miss_home_req),
      .home_tbl_rsp_valid_i(home_tbl_rsp_valid_i),
      .home_tbl_rsp_i(home_tbl_rsp_i),
      .home_miss_dat_valid_i(home_miss_dat_valid_i),
      .miss_home_dat_ready_o(fault_miss_home_dat_ready),
      .home_miss_dat_i(home_miss_dat_i),
      .miss_home_ack_valid_o(fault_miss_home_ack_valid),
      .home_miss_ack_ready_i(home_miss_ack_ready_i),
      .miss_home_ack_trk_o(fault_miss_home_ack_trk),
      .miss_home_busy_o(fault_miss_home_busy),
      .regs_all_timeout_tick_i(regs_all_timeout_tick_i),
      .miss_regs_err_valid_o(fault_miss_regs_err_valid),
      .miss_regs_err_rec_o(fault_miss_regs_err_rec),
      .miss_regs_events_o(fault_miss_regs_events),
      .miss_pipe_abort_busy_o(fault_miss_pipe_abort_busy)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Start the RAMs alike
  // The RAM words and read registers have no reset. Both copies stand for one chip, so they are
  // assumed equal in the first cycle and asserted equal after it.
  for (genvar tag = 0; tag < RC_TAGS; tag++) begin : g_payload_word
    always_comb begin
      if (!started_q) begin
        assume (u_gold.u_tags.u_payload_ram.g_model.mem_q[tag]
            == u_fault.u_tags.u_payload_ram.g_model.mem_q[tag]);
      end else begin
        assert (u_gold.u_tags.u_payload_ram.g_model.mem_q[tag]
            == u_fault.u_tags.u_payload_ram.g_model.mem_q[tag]);
      end
    end
  end

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_fill_beat
    for (genvar entry = 0; entry < RC_MISS; entry++) begin : g_fill_word
      always_comb begin
        if (!started_q) begin
          assume (u_gold.u_fill.g_beat[beat].u_beat_ram.g_model.mem_q[entry]
              == u_fault.u_fill.g_beat[beat].u_beat_ram.g_model.mem_q[entry]);
        end else begin
          assert (u_gold.u_fill.g_beat[beat].u_beat_ram.g_model.mem_q[entry]
              == u_fault.u_fill.g_beat[beat].u_beat_ram.g_model.mem_q[entry]);
        end
      end
    end

    always_comb begin
      if (!started_q) begin
        assume (u_gold.u_fill.g_beat[beat].u_beat_ram.g_model.rd_data_q
            == u_fault.u_fill.g_beat[beat].u_beat_ram.g_model.rd_data_q);
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (u_gold.u_tags.u_payload_ram.g_model.rd_data_q
          == u_fault.u_tags.u_payload_ram.g_model.rd_data_q);
    end
  end

  // Outputs alike
  always_comb begin
    assert (gold_miss_pipe_fill_valid_s0 == fault_miss_pipe_fill_valid_s0);
    assert (gold_miss_pipe_fill_s0 == fault_miss_pipe_fill_s0);
    assert (gold_miss_pipe_fill_second_s0 == fault_miss_pipe_fill_second_s0);
    assert (gold_miss_pipe_fill_second_tag_s0 == fault_miss_pipe_fill_second_tag_s0);
    assert (gold_miss_pipe_fill_second_beat_s0 == fault_miss_pipe_fill_second_beat_s0);
    assert (gold_miss_pipe_replay_valid_s0 == fault_miss_pipe_replay_valid_s0);
    assert (gold_miss_pipe_replay_error_s0 == fault_miss_pipe_replay_error_s0);
    assert (gold_miss_pipe_replay_s0 == fault_miss_pipe_replay_s0);
    assert (gold_miss_pipe_retry_valid_s0 == fault_miss_pipe_retry_valid_s0);
    assert (gold_miss_pipe_retry_s0 == fault_miss_pipe_retry_s0);
    assert (gold_miss_pipe_recall_blocked_s0 == fault_miss_pipe_recall_blocked_s0);
    assert (gold_miss_pipe_payload_s1 == fault_miss_pipe_payload_s1);
    assert (gold_miss_pipe_fill_line_s1 == fault_miss_pipe_fill_line_s1);
    assert (gold_miss_pipe_cam_hit_s1 == fault_miss_pipe_cam_hit_s1);
    assert (gold_miss_pipe_cam_miss_s1 == fault_miss_pipe_cam_miss_s1);
    assert (gold_miss_pipe_cam_entry_s1 == fault_miss_pipe_cam_entry_s1);
    assert (gold_miss_pipe_park_hit_s1 == fault_miss_pipe_park_hit_s1);
    assert (gold_miss_pipe_error_hit_s1 == fault_miss_pipe_error_hit_s1);
    assert (gold_miss_pipe_parked_s1 == fault_miss_pipe_parked_s1);
    assert (gold_miss_pipe_free_s1 == fault_miss_pipe_free_s1);
    assert (gold_miss_pipe_entry_replay_s1 == fault_miss_pipe_entry_replay_s1);
    assert (gold_miss_pipe_entry_aborted_s1 == fault_miss_pipe_entry_aborted_s1);
    assert (gold_miss_wb_reserve == fault_miss_wb_reserve);
    assert (gold_miss_wb_release_count == fault_miss_wb_release_count);
    assert (gold_miss_home_req_valid == fault_miss_home_req_valid);
    assert (gold_miss_home_req == fault_miss_home_req);
    assert (gold_miss_home_dat_ready == fault_miss_home_dat_ready);
    assert (gold_miss_home_ack_valid == fault_miss_home_ack_valid);
    assert (gold_miss_home_ack_trk == fault_miss_home_ack_trk);
    assert (gold_miss_home_busy == fault_miss_home_busy);
    assert (gold_miss_regs_err_valid == fault_miss_regs_err_valid);
    assert (gold_miss_regs_err_rec == fault_miss_regs_err_rec);
    assert (gold_miss_regs_events == fault_miss_regs_events);
    assert (gold_miss_pipe_abort_busy == fault_miss_pipe_abort_busy);
  end

  // State alike
  always_comb begin
    assert (u_gold.valid_q == u_fault.valid_q);
    assert (u_gold.kind_q == u_fault.kind_q);
    assert (u_gold.line_q == u_fault.line_q);
    assert (u_gold.reserved_q == u_fault.reserved_q);
    assert (u_gold.wb_wait_q == u_fault.wb_wait_q);
    assert (u_gold.wb_entry_q == u_fault.wb_entry_q);
    assert (u_gold.sent_q == u_fault.sent_q);
    assert (u_gold.beats_q == u_fault.beats_q);
    assert (u_gold.error_q == u_fault.error_q);
    assert (u_gold.aborted_q == u_fault.aborted_q);
    assert (u_gold.trk_q == u_fault.trk_q);
    assert (u_gold.ack_pending_q == u_fault.ack_pending_q);
    assert (u_gold.fill_picked_q == u_fault.fill_picked_q);
    assert (u_gold.head_q == u_fault.head_q);
    assert (u_gold.tail_q == u_fault.tail_q);
    assert (u_gold.cursor_q == u_fault.cursor_q);
    assert (u_gold.age_q == u_fault.age_q);
    assert (u_gold.timeout_pending_q == u_fault.timeout_pending_q);
    assert (u_gold.retry_busy_q == u_fault.retry_busy_q);
    assert (u_gold.offer_lock_q == u_fault.offer_lock_q);
    assert (u_gold.offer_entry_q == u_fault.offer_entry_q);
    assert (u_gold.ack_lock_q == u_fault.ack_lock_q);
    assert (u_gold.ack_entry_q == u_fault.ack_entry_q);
    assert (u_gold.rsp_pending_q == u_fault.rsp_pending_q);
    assert (u_gold.rsp_id_q == u_fault.rsp_id_q);
    assert (u_gold.u_tags.line_q == u_fault.u_tags.line_q);
    assert (u_gold.u_tags.beat_q == u_fault.u_tags.beat_q);
    assert (u_gold.u_tags.store_q == u_fault.u_tags.store_q);
    assert (u_gold.u_tags.next_q == u_fault.u_tags.next_q);
    assert (u_gold.u_tags.parked_q == u_fault.u_tags.parked_q);
    assert (u_gold.u_tags.park_head_q == u_fault.u_tags.park_head_q);
    assert (u_gold.u_tags.park_tail_q == u_fault.u_tags.park_tail_q);
  end

  if (RC_HOMES > 1) begin : g_arbiter
    always_comb begin
      assert (u_gold.u_fill.g_arb.u_arb.mask_q == u_fault.u_fill.g_arb.u_arb.mask_q);
    end
  end

  // Cursor flags alike where they are read
  // The replay offer reads the flag of an entry that replays or drains errors, and a join reads
  // it for an entry that replays even when the entry is no longer valid. The flags may differ
  // only in an entry of the other kinds.
  for (genvar entry = 0; entry < RC_MISS; entry++) begin : g_cursor
    always_comb begin
      if ((u_gold.kind_q[entry] == ENTRY_REPLAY) || (u_gold.kind_q[entry] == ENTRY_ERROR))
        assert (u_gold.cursor_valid_q[entry] == u_fault.cursor_valid_q[entry]);
    end
  end

`ifdef COVER_READS
  // Note the entries whose flags have differed since reset
  logic [RC_MISS-1:0] differed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) differed_q <= '0;
    else differed_q <= differed_q | (u_gold.cursor_valid_q ^ u_fault.cursor_valid_q);
  end

  // Reach the reads of the flag
  logic join_replay;

  assign join_replay = started_q && rst_n && (pipe_miss_update_s1_i.act == MISS_ACT_JOIN)
      && u_gold.valid_q[pipe_miss_update_s1_i.entry]
      && (u_gold.kind_q[pipe_miss_update_s1_i.entry] == ENTRY_REPLAY);

  always_comb begin
    if (started_q && rst_n) begin
      c_flags_differ : cover (u_gold.cursor_valid_q != u_fault.cursor_valid_q);
      c_replay_offer : cover (gold_miss_pipe_replay_valid_s0 && !gold_miss_pipe_replay_error_s0);
      c_error_offer : cover (gold_miss_pipe_replay_valid_s0 && gold_miss_pipe_replay_error_s0);
      c_join_idle_cursor : cover (join_replay
          && !u_gold.cursor_valid_q[pipe_miss_update_s1_i.entry]);
      c_join_live_cursor : cover (join_replay
          && u_gold.cursor_valid_q[pipe_miss_update_s1_i.entry]);
    end
  end

  for (genvar entry = 0; entry < RC_MISS; entry++) begin : g_reach
    always_comb begin
      if (started_q && rst_n) begin
        c_differed_replay : cover (differed_q[entry] && u_gold.valid_q[entry]
            && (u_gold.kind_q[entry] == ENTRY_REPLAY));
        c_differed_error : cover (differed_q[entry] && u_gold.valid_q[entry]
            && (u_gold.kind_q[entry] == ENTRY_ERROR));
      end
    end
  end
`endif

endmodule
