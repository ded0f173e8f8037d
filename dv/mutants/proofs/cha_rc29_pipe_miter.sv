// Pipeline with the original and the faulty kill flag reset

module cha_rc29_pipe_miter
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cdc_pipe_req_valid_i,
    input cha_rc_acc_req_t cdc_pipe_req_i,
    input logic home_pipe_recall_valid_i,
    input cha_rc_recall_t home_pipe_recall_i,
    input logic [RC_HOMES-1:0] home_miss_req_ready_i,
    input logic [RC_HOMES-1:0] home_tbl_rsp_valid_i,
    input cha_rsp_t [RC_HOMES-1:0] home_tbl_rsp_i,
    input logic [RC_HOMES-1:0] home_miss_dat_valid_i,
    input cha_dat_t [RC_HOMES-1:0] home_miss_dat_i,
    input logic [RC_HOMES-1:0] home_miss_ack_ready_i,
    input logic wb_pipe_reserve_ok_i,
    input logic wb_pipe_lookup_hit_i,
    input cha_rc_wb_idx_t wb_pipe_lookup_entry_i,
    input logic wb_pipe_lookup_writeback_i,
    input logic wb_miss_free_valid_i,
    input cha_rc_wb_idx_t wb_miss_free_entry_i,
    input cha_rc_line_data_t wb_pipe_recall_data_i,
    input logic [RC_HOMES-1:0] home_abort_i,
    input logic regs_all_timeout_tick_i
);

  // Outputs of the original copy
  logic gold_req_ready;
  logic gold_rsp_valid;
  cha_rc_acc_rsp_t gold_rsp;
  logic gold_recall_ready;
  logic gold_answer_valid;
  cha_rc_recall_answer_t gold_answer;
  logic [RC_HOMES-1:0] gold_home_req_valid;
  cha_rc_miss_req_t [RC_HOMES-1:0] gold_home_req;
  logic [RC_HOMES-1:0] gold_dat_ready;
  logic [RC_HOMES-1:0] gold_ack_valid;
  logic [RC_HOMES-1:0][TXN_ID_W-1:0] gold_ack_trk;
  logic [RC_HOMES-1:0] gold_home_busy;
  logic gold_reserve;
  logic gold_release;
  logic [RC_MISS_W:0] gold_release_count;
  cha_line_t gold_lookup_line;
  logic gold_victim_valid;
  cha_rc_victim_t gold_victim;
  logic gold_recall_valid;
  cha_rc_wb_idx_t gold_recall_entry;
  logic [RC_HOMES-1:0] gold_abort_busy;
  logic [RC_HOMES-1:0] gold_miss_err_valid;
  cha_rc_err_rec_t [RC_HOMES-1:0] gold_miss_err_rec;
  logic gold_pipe_err_valid;
  cha_rc_err_rec_t gold_pipe_err_rec;
  cha_rc_events_t gold_events;
  logic [RC_HOMES-1:0][RC_LINES_W-1:0] gold_lines_valid;

  // Outputs of the faulty copy
  logic fault_req_ready;
  logic fault_rsp_valid;
  cha_rc_acc_rsp_t fault_rsp;
  logic fault_recall_ready;
  logic fault_answer_valid;
  cha_rc_recall_answer_t fault_answer;
  logic [RC_HOMES-1:0] fault_home_req_valid;
  cha_rc_miss_req_t [RC_HOMES-1:0] fault_home_req;
  logic [RC_HOMES-1:0] fault_dat_ready;
  logic [RC_HOMES-1:0] fault_ack_valid;
  logic [RC_HOMES-1:0][TXN_ID_W-1:0] fault_ack_trk;
  logic [RC_HOMES-1:0] fault_home_busy;
  logic fault_reserve;
  logic fault_release;
  logic [RC_MISS_W:0] fault_release_count;
  cha_line_t fault_lookup_line;
  logic fault_victim_valid;
  cha_rc_victim_t fault_victim;
  logic fault_recall_valid;
  cha_rc_wb_idx_t fault_recall_entry;
  logic [RC_HOMES-1:0] fault_abort_busy;
  logic [RC_HOMES-1:0] fault_miss_err_valid;
  cha_rc_err_rec_t [RC_HOMES-1:0] fault_miss_err_rec;
  logic fault_pipe_err_valid;
  cha_rc_err_rec_t fault_pipe_err_rec;
  cha_rc_events_t fault_events;
  logic [RC_HOMES-1:0][RC_LINES_W-1:0] fault_lines_valid;

  cha_rc_pipe u_gold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cdc_pipe_req_valid_i    (cdc_pipe_req_valid_i),
      .pipe_cdc_req_ready_o    (gold_req_ready),
      .cdc_pipe_req_i          (cdc_pipe_req_i),
      .pipe_cdc_rsp_valid_o    (gold_rsp_valid),
      .pipe_cdc_rsp_o          (gold_rsp),
      .home_pipe_recall_valid_i(home_pipe_recall_valid_i),
      .pipe_home_recall_ready_o(gold_recall_ready),
      .home_pipe_recall_i      (home_pipe_recall_i),
      .pipe_home_answer_valid_o(gold_answer_valid),
      .pipe_home_answer_o      (gold_answer),
      .miss_home_req_valid_o   (gold_home_req_valid),
      .home_miss_req_ready_i   (home_miss_req_ready_i),
      .miss_home_req_o         (gold_home_req),
      .home_tbl_rsp_valid_i    (home_tbl_rsp_valid_i),
      .home_tbl_rsp_i          (home_tbl_rsp_i),
      .home_miss_dat_valid_i   (home_miss_dat_valid_i),
      .miss_home_dat_ready_o   (gold_dat_ready),
      .home_miss_dat_i         (home_miss_dat_i),
      .miss_home_ack_valid_o   (gold_ack_valid),
      .home_miss_ack_ready_i   (home_miss_ack_ready_i),
      .miss_home_ack_trk_o     (gold_ack_trk),
      .miss_home_busy_o        (gold_home_busy),
      .wb_pipe_reserve_ok_i    (wb_pipe_reserve_ok_i),
      .pipe_wb_reserve_o       (gold_reserve),
      .pipe_wb_release_o       (gold_release),
      .pipe_wb_release_count_o (gold_release_count),
      .pipe_wb_lookup_line_o   (gold_lookup_line),
      .wb_pipe_lookup_hit_i    (wb_pipe_lookup_hit_i),
      .wb_pipe_lookup_entry_i  (wb_pipe_lookup_entry_i),
      .wb_pipe_lookup_writeback_i(wb_pipe_lookup_writeback_i),
      .wb_miss_free_valid_i    (wb_miss_free_valid_i),
      .wb_miss_free_entry_i    (wb_miss_free_entry_i),
      .pipe_wb_victim_valid_o  (gold_victim_valid),
      .pipe_wb_victim_o        (gold_victim),
      .pipe_wb_recall_valid_o  (gold_recall_valid),
      .pipe_wb_recall_entry_o  (gold_recall_entry),
      .wb_pipe_recall_data_i   (wb_pipe_recall_data_i),
      .home_abort_i            (home_abort_i),
      .pipe_regs_abort_busy_o  (gold_abort_busy),
      .regs_all_timeout_tick_i (regs_all_timeout_tick_i),
      .miss_regs_err_valid_o   (gold_miss_err_valid),
      .miss_regs_err_rec_o     (gold_miss_err_rec),
      .pipe_regs_err_valid_o   (gold_pipe_err_valid),
      .pipe_regs_err_rec_o     (gold_pipe_err_rec),
      .pipe_regs_events_o      (gold_events),
      .pipe_regs_lines_valid_o (gold_lines_valid)
  );

  cha_rc_pipe_fault u_fault (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cdc_pipe_req_valid_i    (cdc_pipe_req_valid_i),
      .pipe_cdc_req_ready_o    (fault_req_ready),
      .cdc_pipe_req_i          (cdc_pipe_req_i),
      .pipe_cdc_rsp_valid_o    (fault_rsp_valid),
      .pipe_cdc_rsp_o          (fault_rsp),
      .home_pipe_recall_valid_i(home_pipe_recall_valid_i),
      .pipe_home_recall_ready_o(fault_recall_ready),
      .home_pipe_recall_i      (home_pipe_recall_i),
      .pipe_home_answer_valid_o(fault_answer_valid),
      .pipe_home_answer_o      (fault_answer),
      .miss_home_req_valid_o   (fault_home_req_valid),
      .home_miss_req_ready_i   (home_miss_req_ready_i),
      .miss_home_req_o         (fault_home_req),
      .home_tbl_rsp_valid_i    (home_tbl_rsp_valid_i),
      .home_tbl_rsp_i          (home_tbl_rsp_i),
      .home_miss_dat_valid_i   (home_miss_dat_valid_i),
      .miss_home_dat_ready_o   (fault_dat_ready),
      .home_miss_dat_i         (home_miss_dat_i),
      .miss_home_ack_valid_o   (fault_ack_valid),
      .home_miss_ack_ready_i   (home_miss_ack_ready_i),
      .miss_home_ack_trk_o     (fault_ack_trk),
      .miss_home_busy_o        (fault_home_busy),
      .wb_pipe_reserve_ok_i    (wb_pipe_reserve_ok_i),
      .pipe_wb_reserve_o       (fault_reserve),
      .pipe_wb_release_o       (fault_release),
      .pipe_wb_release_count_o (fault_release_count),
      .pipe_wb_lookup_line_o   (fault_lookup_line),
      .wb_pipe_lookup_hit_i    (wb_pipe_lookup_hit_i),
      .wb_pipe_lookup_entry_i  (wb_pipe_lookup_entry_i),
      .wb_pipe_lookup_writeback_i(wb_pipe_lookup_writeback_i),
      .wb_miss_free_valid_i    (wb_miss_free_valid_i),
      .wb_miss_free_entry_i    (wb_miss_free_entry_i),
      .pipe_wb_victim_valid_o  (fault_victim_valid),
      .pipe_wb_victim_o        (fault_victim),
      .pipe_wb_recall_valid_o  (fault_recall_valid),
      .pipe_wb_recall_entry_o  (fault_recall_entry),
      .wb_pipe_recall_data_i   (wb_pipe_recall_data_i),
      .home_abort_i            (home_abort_i),
      .pipe_regs_abort_busy_o  (fault_abort_busy),
      .regs_all_timeout_tick_i (regs_all_timeout_tick_i),
      .miss_regs_err_valid_o   (fault_miss_err_valid),
      .miss_regs_err_rec_o     (fault_miss_err_rec),
      .pipe_regs_err_valid_o   (fault_pipe_err_valid),
      .pipe_regs_err_rec_o     (fault_pipe_err_rec),
      .pipe_regs_events_o      (fault_events),
      .pipe_regs_lines_valid_o (fault_lines_valid)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Compare the outputs
  always_comb begin
    assert (gold_req_ready == fault_req_ready);
    assert (gold_rsp_valid == fault_rsp_valid);
    assert (gold_rsp == fault_rsp);
    assert (gold_recall_ready == fault_recall_ready);
    assert (gold_answer_valid == fault_answer_valid);
    assert (gold_answer == fault_answer);
    assert (gold_home_req_valid == fault_home_req_valid);
    assert (gold_home_req == fault_home_req);
    assert (gold_dat_ready == fault_dat_ready);
    assert (gold_ack_valid == fault_ack_valid);
    assert (gold_ack_trk == fault_ack_trk);
    assert (gold_home_busy == fault_home_busy);
    assert (gold_reserve == fault_reserve);
    assert (gold_release == fault_release);
    assert (gold_release_count == fault_release_count);
    assert (gold_lookup_line == fault_lookup_line);
    assert (gold_victim_valid == fault_victim_valid);
    assert (gold_victim == fault_victim);
    assert (gold_recall_valid == fault_recall_valid);
    assert (gold_recall_entry == fault_recall_entry);
    assert (gold_abort_busy == fault_abort_busy);
    assert (gold_miss_err_valid == fault_miss_err_valid);
    assert (gold_miss_err_rec == fault_miss_err_rec);
    assert (gold_pipe_err_valid == fault_pipe_err_valid);
    assert (gold_pipe_err_rec == fault_pipe_err_rec);
    assert (gold_events == fault_events);
    assert (gold_lines_valid == fault_lines_valid);
  end

  // Hold the kill flags alike while their stage is valid. A flag of an empty stage may differ,
  // because only the valid stage reads it and the first stage clears or loads its flag on the
  // first clock after reset.
  always_comb begin
    assert (u_gold.s1_valid_q == u_fault.s1_valid_q);
    assert (u_gold.s2_valid_q == u_fault.s2_valid_q);
    assert (u_gold.s3_valid_q == u_fault.s3_valid_q);
    if (u_gold.s1_valid_q) assert (u_gold.s1_killed_q == u_fault.s1_killed_q);
    if (u_gold.s2_valid_q) assert (u_gold.s2_killed_q == u_fault.s2_killed_q);
    if (u_gold.s3_valid_q) assert (u_gold.s3_killed_q == u_fault.s3_killed_q);
  end

  // Hold every other register of the stages alike
  always_comb begin
    assert (u_gold.s1_q == u_fault.s1_q);
    assert (u_gold.bypass_valid_q == u_fault.bypass_valid_q);
    assert (u_gold.bypass_tags_q == u_fault.bypass_tags_q);
    assert (u_gold.s2_q == u_fault.s2_q);
    assert (u_gold.s2_access_q == u_fault.s2_access_q);
    assert (u_gold.s2_write_q == u_fault.s2_write_q);
    assert (u_gold.s3_write_next_q == u_fault.s3_write_next_q);
    assert (u_gold.s3_q == u_fault.s3_q);
    assert (u_gold.skid_valid_q == u_fault.skid_valid_q);
    assert (u_gold.release_count_q == u_fault.release_count_q);
    assert (u_gold.pipe_events_q == u_fault.pipe_events_q);
    assert (u_gold.u_pick.abort_pending_q == u_fault.u_pick.abort_pending_q);
    assert (u_gold.u_pick.recall_turn_q == u_fault.u_pick.recall_turn_q);
  end

  // Hold the line state and the miss table alike. The list fits the formal size, where the fill
  // buffer has no arbiter because there is one home.
  always_comb begin
    assert (u_gold.u_arrays.valid_q == u_fault.u_arrays.valid_q);
    assert (u_gold.u_arrays.dirty_q == u_fault.u_arrays.dirty_q);
    assert (u_gold.u_arrays.plru_q == u_fault.u_arrays.plru_q);
    assert (u_gold.u_miss.valid_q == u_fault.u_miss.valid_q);
    assert (u_gold.u_miss.kind_q == u_fault.u_miss.kind_q);
    assert (u_gold.u_miss.line_q == u_fault.u_miss.line_q);
    assert (u_gold.u_miss.reserved_q == u_fault.u_miss.reserved_q);
    assert (u_gold.u_miss.wb_wait_q == u_fault.u_miss.wb_wait_q);
    assert (u_gold.u_miss.wb_entry_q == u_fault.u_miss.wb_entry_q);
    assert (u_gold.u_miss.sent_q == u_fault.u_miss.sent_q);
    assert (u_gold.u_miss.beats_q == u_fault.u_miss.beats_q);
    assert (u_gold.u_miss.error_q == u_fault.u_miss.error_q);
    assert (u_gold.u_miss.aborted_q == u_fault.u_miss.aborted_q);
    assert (u_gold.u_miss.trk_q == u_fault.u_miss.trk_q);
    assert (u_gold.u_miss.ack_pending_q == u_fault.u_miss.ack_pending_q);
    assert (u_gold.u_miss.fill_picked_q == u_fault.u_miss.fill_picked_q);
    assert (u_gold.u_miss.head_q == u_fault.u_miss.head_q);
    assert (u_gold.u_miss.tail_q == u_fault.u_miss.tail_q);
    assert (u_gold.u_miss.cursor_q == u_fault.u_miss.cursor_q);
    assert (u_gold.u_miss.cursor_valid_q == u_fault.u_miss.cursor_valid_q);
    assert (u_gold.u_miss.age_q == u_fault.u_miss.age_q);
    assert (u_gold.u_miss.timeout_pending_q == u_fault.u_miss.timeout_pending_q);
    assert (u_gold.u_miss.retry_busy_q == u_fault.u_miss.retry_busy_q);
    assert (u_gold.u_miss.offer_lock_q == u_fault.u_miss.offer_lock_q);
    assert (u_gold.u_miss.offer_entry_q == u_fault.u_miss.offer_entry_q);
    assert (u_gold.u_miss.ack_lock_q == u_fault.u_miss.ack_lock_q);
    assert (u_gold.u_miss.ack_entry_q == u_fault.u_miss.ack_entry_q);
    assert (u_gold.u_miss.rsp_pending_q == u_fault.u_miss.rsp_pending_q);
    assert (u_gold.u_miss.rsp_id_q == u_fault.u_miss.rsp_id_q);
    assert (u_gold.u_miss.u_tags.line_q == u_fault.u_miss.u_tags.line_q);
    assert (u_gold.u_miss.u_tags.beat_q == u_fault.u_miss.u_tags.beat_q);
    assert (u_gold.u_miss.u_tags.store_q == u_fault.u_miss.u_tags.store_q);
    assert (u_gold.u_miss.u_tags.next_q == u_fault.u_miss.u_tags.next_q);
    assert (u_gold.u_miss.u_tags.parked_q == u_fault.u_miss.u_tags.parked_q);
    assert (u_gold.u_miss.u_tags.park_head_q == u_fault.u_miss.u_tags.park_head_q);
    assert (u_gold.u_miss.u_tags.park_tail_q == u_fault.u_miss.u_tags.park_tail_q);
  end

  for (genvar home = 0; home < RC_HOMES; home++) begin : g_home
    always_comb begin
      assert (u_gold.u_arrays.lines_q[home] == u_fault.u_arrays.lines_q[home]);
    end
  end

  // Registers without a reset are one chip's state, so they start alike and must stay alike
  logic data_alike;

  assign data_alike = (u_gold.new_payload_s1_q == u_fault.new_payload_s1_q)
      && (u_gold.line_s2_q == u_fault.line_s2_q) && (u_gold.byte_en_s2_q == u_fault.byte_en_s2_q)
      && (u_gold.line_s3_q == u_fault.line_s3_q) && (u_gold.byte_en_s3_q == u_fault.byte_en_s3_q)
      && (u_gold.wb_data_s3_q == u_fault.wb_data_s3_q) && (u_gold.skid_q == u_fault.skid_q);

  always_comb begin
    if (!started_q) assume (data_alike);
    assert (data_alike);
  end

  // Start the RAM words and read registers alike and keep them so
  logic tag_alike;

  assign tag_alike = (u_gold.u_arrays.u_tag_ram.g_model.rd_data_q
      == u_fault.u_arrays.u_tag_ram.g_model.rd_data_q);

  always_comb begin
    if (!started_q) assume (tag_alike);
    assert (tag_alike);
  end

  for (genvar set = 0; set < RC_SETS; set++) begin : g_tag_word
    logic word_alike;

    assign word_alike = (u_gold.u_arrays.u_tag_ram.g_model.mem_q[set]
        == u_fault.u_arrays.u_tag_ram.g_model.mem_q[set]);

    always_comb begin
      if (!started_q) assume (word_alike);
      assert (word_alike);
    end
  end

  for (genvar way = 0; way < RC_WAYS; way++) begin : g_way
    for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
      logic read_alike;

      assign read_alike = (u_gold.u_arrays.g_way[way].g_beat[beat].u_data_ram.g_model.rd_data_q
          == u_fault.u_arrays.g_way[way].g_beat[beat].u_data_ram.g_model.rd_data_q)
          && (u_gold.u_arrays.g_way[way].g_beat[beat].u_poison_ram.g_model.rd_data_q
          == u_fault.u_arrays.g_way[way].g_beat[beat].u_poison_ram.g_model.rd_data_q);

      always_comb begin
        if (!started_q) assume (read_alike);
        assert (read_alike);
      end

      for (genvar set = 0; set < RC_SETS; set++) begin : g_word
        logic word_alike;

        assign word_alike = (u_gold.u_arrays.g_way[way].g_beat[beat].u_data_ram.g_model.mem_q[set]
            == u_fault.u_arrays.g_way[way].g_beat[beat].u_data_ram.g_model.mem_q[set])
            && (u_gold.u_arrays.g_way[way].g_beat[beat].u_poison_ram.g_model.mem_q[set]
            == u_fault.u_arrays.g_way[way].g_beat[beat].u_poison_ram.g_model.mem_q[set]);

        always_comb begin
          if (!started_q) assume (word_alike);
          assert (word_alike);
        end
      end
    end
  end

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_fill_beat
    logic read_alike;

    assign read_alike = (u_gold.u_miss.u_fill.g_beat[beat].u_beat_ram.g_model.rd_data_q
        == u_fault.u_miss.u_fill.g_beat[beat].u_beat_ram.g_model.rd_data_q);

    always_comb begin
      if (!started_q) assume (read_alike);
      assert (read_alike);
    end

    for (genvar entry = 0; entry < RC_MISS; entry++) begin : g_word
      logic word_alike;

      assign word_alike = (u_gold.u_miss.u_fill.g_beat[beat].u_beat_ram.g_model.mem_q[entry]
          == u_fault.u_miss.u_fill.g_beat[beat].u_beat_ram.g_model.mem_q[entry]);

      always_comb begin
        if (!started_q) assume (word_alike);
        assert (word_alike);
      end
    end
  end

  logic payload_alike;

  assign payload_alike = (u_gold.u_miss.u_tags.u_payload_ram.g_model.rd_data_q
      == u_fault.u_miss.u_tags.u_payload_ram.g_model.rd_data_q);

  always_comb begin
    if (!started_q) assume (payload_alike);
    assert (payload_alike);
  end

  for (genvar tag = 0; tag < RC_TAGS; tag++) begin : g_payload_word
    logic word_alike;

    assign word_alike = (u_gold.u_miss.u_tags.u_payload_ram.g_model.mem_q[tag]
        == u_fault.u_miss.u_tags.u_payload_ram.g_model.mem_q[tag]);

    always_comb begin
      if (!started_q) assume (word_alike);
      assert (word_alike);
    end
  end

`ifdef COVER_KILL
  // Reach the differing flags after reset and the places that read them. A victim in S3 with
  // its kill flag set needs three fills, deeper than this task looks, and is not covered.
  always_comb begin
    cover (rst_n && !u_gold.s1_valid_q && (u_gold.s1_killed_q != u_fault.s1_killed_q));
    cover (rst_n && !u_gold.s2_valid_q && (u_gold.s2_killed_q != u_fault.s2_killed_q));
    cover (rst_n && !u_gold.s3_valid_q && (u_gold.s3_killed_q != u_fault.s3_killed_q));
    cover (u_gold.s1_valid_q && u_gold.s1_killed_q && u_gold.req_miss_s1);
    cover (u_gold.s1_go && u_gold.s1_killed_q && u_gold.recall_wb_s1);
    cover (u_gold.s1_go && u_gold.s1_killed_q && !u_gold.abort_s1);
    cover (u_gold.s3_valid_q && u_gold.s3_killed_q && u_gold.s3_q.answer);
  end
`endif

endmodule
