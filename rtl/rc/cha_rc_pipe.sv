// Region cache pipeline

module cha_rc_pipe
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accelerator requests and responses
    input  logic            cdc_pipe_req_valid_i,
    output logic            pipe_cdc_req_ready_o,
    input  cha_rc_acc_req_t cdc_pipe_req_i,
    output logic            pipe_cdc_rsp_valid_o,
    output cha_rc_acc_rsp_t pipe_cdc_rsp_o,

    // Recalls and their answers
    input  logic                  home_pipe_recall_valid_i,
    output logic                  pipe_home_recall_ready_o,
    input  cha_rc_recall_t        home_pipe_recall_i,
    output logic                  pipe_home_answer_valid_o,
    output cha_rc_recall_answer_t pipe_home_answer_o,

    // Miss table and home ports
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

    // Writeback table
    input  logic                            wb_pipe_reserve_ok_i,
    output logic                            pipe_wb_reserve_o,
    output logic                            pipe_wb_release_o,
    output logic              [RC_MISS_W:0] pipe_wb_release_count_o,
    output cha_line_t                       pipe_wb_lookup_line_o,
    input  logic                            wb_pipe_lookup_hit_i,
    input  cha_rc_wb_idx_t                  wb_pipe_lookup_entry_i,
    input  logic                            wb_pipe_lookup_writeback_i,
    input  logic                            wb_miss_free_valid_i,
    input  cha_rc_wb_idx_t                  wb_miss_free_entry_i,
    output logic                            pipe_wb_victim_valid_o,
    output cha_rc_victim_t                  pipe_wb_victim_o,
    output logic                            pipe_wb_recall_valid_o,
    output cha_rc_wb_idx_t                  pipe_wb_recall_entry_o,
    input  cha_rc_line_data_t               wb_pipe_recall_data_i,

    // Abort, timeouts, errors, events and status
    input  logic            [RC_HOMES-1:0]                 home_abort_i,
    output logic            [RC_HOMES-1:0]                 pipe_regs_abort_busy_o,
    input  logic                                           regs_all_timeout_tick_i,
    output logic            [RC_HOMES-1:0]                 miss_regs_err_valid_o,
    output cha_rc_err_rec_t [RC_HOMES-1:0]                 miss_regs_err_rec_o,
    output logic                                           pipe_regs_err_valid_o,
    output cha_rc_err_rec_t                                pipe_regs_err_rec_o,
    output cha_rc_events_t                                 pipe_regs_events_o,
    output logic            [RC_HOMES-1:0][RC_LINES_W-1:0] pipe_regs_lines_valid_o
);

  typedef logic [RC_WAYS-1:0][BEATS-1:0] macro_mask_t;

  // Operation in S2 and S3
  typedef struct packed {
    cha_rc_home_t home;
    cha_rc_set_t set;
    cha_rc_way_t way;
    logic beat;
    logic respond;
    cha_rc_acc_op_e opcode;
    cha_rc_tag_t tag;
    logic error;
    logic load_array;
    logic load_fill;
    logic merge_store;
    logic [BEATS-1:0] s3_write_beats;
    logic victim_valid;
    logic victim_dirty;
    cha_line_t victim_line;
    logic release_reserve;
    logic answer;
    logic answer_data;
    logic answer_from_wb;
    logic [TXN_ID_W-1:0] trk;
    logic abort_error;
    logic second;
    cha_rc_tag_t second_tag;
    logic second_beat;
  } late_op_t;

  // Connect the miss table and the arrays

  logic miss_fill_valid;
  cha_rc_cand_t miss_fill;
  logic miss_fill_second;
  cha_rc_tag_t miss_fill_second_tag;
  logic miss_fill_second_beat;
  logic fill_second_ok;
  logic miss_replay_valid;
  logic miss_replay_error;
  cha_rc_cand_t miss_replay;
  logic miss_retry_valid;
  cha_rc_cand_t miss_retry;
  logic recall_blocked;
  logic take_fill;
  logic take_replay;
  logic take_retry;
  logic take_new;
  logic take_recall;
  cha_rc_payload_t waiting_payload_s1;
  cha_rc_line_data_t fill_line_s1;
  logic cam_hit_s1;
  logic cam_miss_s1;
  cha_rc_miss_idx_t cam_entry_s1;
  logic park_hit_s1;
  logic error_hit_s1;
  logic parked_s1;
  logic free_s1;
  logic entry_replay_s1;
  logic entry_aborted_s1;
  cha_rc_miss_update_t miss_update;
  logic [RC_MISS_W:0] miss_release_count;
  cha_rc_events_t miss_events;
  logic [RC_HOMES-1:0] miss_abort_busy;
  logic [RC_HOMES-1:0] miss_abort_wait;
  cha_rc_s1_op_t s1_q;
  logic s1_valid_q;
  cha_rc_home_t home_s1;

  cha_rc_miss u_miss (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .pipe_miss_new_valid_s0_i       (take_new),
      .pipe_miss_new_req_s0_i         (cdc_pipe_req_i),
      .miss_pipe_fill_valid_s0_o      (miss_fill_valid),
      .miss_pipe_fill_s0_o            (miss_fill),
      .miss_pipe_fill_second_s0_o     (miss_fill_second),
      .miss_pipe_fill_second_tag_s0_o (miss_fill_second_tag),
      .miss_pipe_fill_second_beat_s0_o(miss_fill_second_beat),
      .miss_pipe_replay_valid_s0_o    (miss_replay_valid),
      .miss_pipe_replay_error_s0_o    (miss_replay_error),
      .miss_pipe_replay_s0_o          (miss_replay),
      .miss_pipe_retry_valid_s0_o     (miss_retry_valid),
      .miss_pipe_retry_s0_o           (miss_retry),
      .pipe_miss_recall_valid_s0_i    (home_pipe_recall_valid_i),
      .pipe_miss_recall_line_s0_i     (home_pipe_recall_i.line),
      .miss_pipe_recall_blocked_s0_o  (recall_blocked),
      .pipe_miss_take_fill_s0_i       (take_fill),
      .pipe_miss_take_replay_s0_i     (take_replay),
      .pipe_miss_take_retry_s0_i      (take_retry),
      .miss_pipe_payload_s1_o         (waiting_payload_s1),
      .miss_pipe_fill_line_s1_o       (fill_line_s1),
      .pipe_miss_lookup_line_s1_i     (s1_q.line),
      .miss_pipe_cam_hit_s1_o         (cam_hit_s1),
      .miss_pipe_cam_miss_s1_o        (cam_miss_s1),
      .miss_pipe_cam_entry_s1_o       (cam_entry_s1),
      .miss_pipe_park_hit_s1_o        (park_hit_s1),
      .miss_pipe_error_hit_s1_o       (error_hit_s1),
      .miss_pipe_parked_s1_o          (parked_s1),
      .miss_pipe_free_s1_o            (free_s1),
      .pipe_miss_entry_s1_i           (s1_q.entry),
      .miss_pipe_entry_replay_s1_o    (entry_replay_s1),
      .miss_pipe_entry_aborted_s1_o   (entry_aborted_s1),
      .pipe_miss_update_s1_i          (miss_update),
      .pipe_miss_abort_home_s1_i      (home_s1),
      .pipe_miss_abort_wait_i         (miss_abort_wait),
      .wb_pipe_lookup_hit_i           (wb_pipe_lookup_hit_i),
      .wb_pipe_lookup_entry_i         (wb_pipe_lookup_entry_i),
      .wb_pipe_reserve_ok_i           (wb_pipe_reserve_ok_i),
      .miss_wb_reserve_o              (pipe_wb_reserve_o),
      .miss_wb_release_count_o        (miss_release_count),
      .wb_miss_free_valid_i           (wb_miss_free_valid_i),
      .wb_miss_free_entry_i           (wb_miss_free_entry_i),
      .miss_home_req_valid_o          (miss_home_req_valid_o),
      .home_miss_req_ready_i          (home_miss_req_ready_i),
      .miss_home_req_o                (miss_home_req_o),
      .home_tbl_rsp_valid_i           (home_tbl_rsp_valid_i),
      .home_tbl_rsp_i                 (home_tbl_rsp_i),
      .home_miss_dat_valid_i          (home_miss_dat_valid_i),
      .miss_home_dat_ready_o          (miss_home_dat_ready_o),
      .home_miss_dat_i                (home_miss_dat_i),
      .miss_home_ack_valid_o          (miss_home_ack_valid_o),
      .home_miss_ack_ready_i          (home_miss_ack_ready_i),
      .miss_home_ack_trk_o            (miss_home_ack_trk_o),
      .miss_home_busy_o               (miss_home_busy_o),
      .regs_all_timeout_tick_i        (regs_all_timeout_tick_i),
      .miss_regs_err_valid_o          (miss_regs_err_valid_o),
      .miss_regs_err_rec_o            (miss_regs_err_rec_o),
      .miss_regs_events_o             (miss_events),
      .miss_pipe_abort_busy_o         (miss_abort_busy)
  );

  logic tag_rd_en_s0;
  cha_rc_set_t tag_rd_set_s0;
  cha_rc_ctag_t [RC_WAYS-1:0] arr_tags_s1;
  logic tag_wr_en_s1;
  cha_rc_way_t fill_way_s1;
  logic [RC_WAYS-1:0] valid_s1;
  logic [RC_WAYS-1:0] dirty_s1;
  logic [RC_PLRU_W-1:0] plru_s1;
  logic state_wr_s1;
  logic [RC_WAYS-1:0] new_valid_s1;
  logic [RC_WAYS-1:0] new_dirty_s1;
  logic [RC_PLRU_W-1:0] new_plru_s1;
  logic abort_s1;
  macro_mask_t data_en_s2;
  logic data_we_s2;
  cha_rc_line_data_t line_s2_q;
  macro_mask_t data_we_s3;
  cha_rc_line_data_t write_s3;
  logic [RC_WAYS-1:0][BEATS-1:0][DATA_W-1:0] arr_data_s3;
  logic [RC_WAYS-1:0][BEATS-1:0][POISON_W-1:0] arr_poison_s3;
  late_op_t s2_q;
  late_op_t s3_q;
  logic s2_valid_q;
  logic s3_valid_q;

  cha_rc_arrays u_arrays (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_arr_tag_rd_en_s0_i  (tag_rd_en_s0),
      .pipe_arr_tag_rd_set_s0_i (tag_rd_set_s0),
      .arr_pipe_tags_s1_o       (arr_tags_s1),
      .pipe_arr_tag_wr_en_s1_i  (tag_wr_en_s1),
      .pipe_arr_tag_wr_set_s1_i (rc_line_set(s1_q.line)),
      .pipe_arr_tag_wr_way_s1_i (fill_way_s1),
      .pipe_arr_tag_wr_ctag_s1_i(rc_line_ctag(s1_q.line)),
      .pipe_arr_state_set_s1_i  (rc_line_set(s1_q.line)),
      .arr_pipe_valid_s1_o      (valid_s1),
      .arr_pipe_dirty_s1_o      (dirty_s1),
      .arr_pipe_plru_s1_o       (plru_s1),
      .pipe_arr_state_wr_s1_i   (state_wr_s1),
      .pipe_arr_valid_s1_i      (new_valid_s1),
      .pipe_arr_dirty_s1_i      (new_dirty_s1),
      .pipe_arr_plru_s1_i       (new_plru_s1),
      .pipe_arr_clear_s1_i      (abort_s1),
      .pipe_arr_clear_home_s1_i (home_s1),
      .pipe_arr_data_en_s2_i    (data_en_s2),
      .pipe_arr_data_we_s2_i    (data_we_s2),
      .pipe_arr_data_set_s2_i   (s2_q.set),
      .pipe_arr_data_wr_s2_i    (line_s2_q.data),
      .pipe_arr_poison_wr_s2_i  (line_s2_q.poison),
      .pipe_arr_data_we_s3_i    (data_we_s3),
      .pipe_arr_data_set_s3_i   (s3_q.set),
      .pipe_arr_data_wr_s3_i    (write_s3.data),
      .pipe_arr_poison_wr_s3_i  (write_s3.poison),
      .arr_pipe_data_s3_o       (arr_data_s3),
      .arr_pipe_poison_s3_o     (arr_poison_s3),
      .arr_regs_lines_valid_o   (pipe_regs_lines_valid_o)
  );

  // S0: pick one operation

  logic s1_stall;
  logic s1_go;
  logic s0_enable;
  logic take_abort;
  logic take_any;
  logic [RC_HOMES-1:0] abort_pending;
  cha_rc_s1_op_t s0_op;

  assign s1_go = s1_valid_q && !s1_stall;
  assign s0_enable = !(s1_valid_q && s1_stall) && !abort_s1;

  cha_rc_pipe_pick u_pick (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .pipe_pick_enable_s0_i          (s0_enable),
      .home_abort_i                   (home_abort_i),
      .cdc_pipe_req_valid_i           (cdc_pipe_req_valid_i),
      .cdc_pipe_req_opcode_i          (cdc_pipe_req_i.opcode),
      .cdc_pipe_req_tag_i             (cdc_pipe_req_i.tag),
      .cdc_pipe_req_addr_i            (cdc_pipe_req_i.addr),
      .home_pipe_recall_valid_i       (home_pipe_recall_valid_i),
      .home_pipe_recall_i             (home_pipe_recall_i),
      .miss_pipe_fill_valid_s0_i      (miss_fill_valid),
      .miss_pipe_fill_s0_i            (miss_fill),
      .pipe_pick_fill_second_s0_i     (fill_second_ok),
      .miss_pipe_fill_second_tag_s0_i (miss_fill_second_tag),
      .miss_pipe_fill_second_beat_s0_i(miss_fill_second_beat),
      .miss_pipe_replay_valid_s0_i    (miss_replay_valid),
      .miss_pipe_replay_error_s0_i    (miss_replay_error),
      .miss_pipe_replay_s0_i          (miss_replay),
      .miss_pipe_retry_valid_s0_i     (miss_retry_valid),
      .miss_pipe_retry_s0_i           (miss_retry),
      .miss_pipe_recall_blocked_s0_i  (recall_blocked),
      .pick_take_abort_s0_o           (take_abort),
      .pick_take_fill_s0_o            (take_fill),
      .pick_take_recall_s0_o          (take_recall),
      .pick_take_replay_s0_o          (take_replay),
      .pick_take_retry_s0_o           (take_retry),
      .pick_take_new_s0_o             (take_new),
      .pick_take_any_s0_o             (take_any),
      .pick_op_s0_o                   (s0_op),
      .pick_abort_pending_o           (abort_pending)
  );

  // Hold the miss table's messages to a home from its abort until S1 has applied it
  always_comb begin
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      miss_abort_wait[h] = home_abort_i[h] || abort_pending[h]
          || (abort_s1 && (home_s1 == cha_rc_home_t'(h)));
    end
  end

  assign pipe_cdc_req_ready_o = take_new;
  assign pipe_home_recall_ready_o = take_recall;
  assign tag_rd_en_s0 = take_any && !take_abort;
  assign tag_rd_set_s0 = rc_line_set(s0_op.line);

  // Load S1, marking an operation killed when its home is aborted in flight
  logic s1_killed_q;
  cha_rc_payload_t new_payload_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
      s1_killed_q <= 1'b0;
    end else if (take_any) begin
      s1_valid_q <= 1'b1;
      s1_q <= s0_op;
      s1_killed_q <= home_abort_i[home_index(s0_op.home)] && !take_abort;
    end else if (s1_go || !s1_valid_q) begin
      s1_valid_q  <= 1'b0;
      s1_killed_q <= 1'b0;
    end else begin
      s1_killed_q <= s1_killed_q || home_abort_i[home_index(home_s1)];
    end
  end

  always_ff @(posedge clk) begin
    if (take_new) begin
      new_payload_s1_q.byte_en <= cdc_pipe_req_i.byte_en;
      new_payload_s1_q.data <= cdc_pipe_req_i.data;
    end
  end

  // S1: compare tags, look up the miss and writeback tables, decide

  cha_rc_set_t set_s1;
  cha_rc_ctag_t ctag_s1;
  logic bypass_valid_q;
  cha_rc_ctag_t [RC_WAYS-1:0] bypass_tags_q;
  cha_rc_ctag_t [RC_WAYS-1:0] tags_s1;
  cha_rc_ctag_t [RC_WAYS-1:0] written_tags_s1;
  logic [RC_WAYS-1:0] hit_vector_s1;
  logic array_hit_s1;
  cha_rc_way_t hit_way_s1;
  logic killed_s1;
  cha_rc_payload_t payload_s1;

  assign set_s1 = rc_line_set(s1_q.line);
  assign home_s1 = s1_q.home;
  assign ctag_s1 = rc_line_ctag(s1_q.line);
  assign killed_s1 = s1_killed_q || home_abort_i[home_index(home_s1)];
  assign payload_s1 = (s1_q.op == PIPE_OP_NEW) ? new_payload_s1_q : waiting_payload_s1;

  // A fill's tag write is not yet readable by the operation right behind it
  assign tags_s1 = bypass_valid_q ? bypass_tags_q : arr_tags_s1;

  always_comb begin
    hit_way_s1 = '0;
    for (int unsigned way = 0; way < RC_WAYS; way++) begin
      hit_vector_s1[way] = valid_s1[way] && (tags_s1[way] == ctag_s1);
      if (hit_vector_s1[way]) hit_way_s1 = hit_way_s1 | cha_rc_way_t'(way);
    end
  end

  assign array_hit_s1 = (hit_vector_s1 != '0);

  // Pick the victim way, an invalid way first, otherwise the pseudo-LRU way
  logic [RC_WAYS-1:0] invalid_s1;
  logic any_invalid_s1;
  cha_rc_way_t invalid_way_s1;
  cha_rc_way_t plru_way_s1;
  logic touch_s1;
  cha_rc_way_t touch_way_s1;

  always_comb begin
    invalid_s1 = ~valid_s1;
    any_invalid_s1 = (invalid_s1 != '0);
    invalid_way_s1 = '0;
    for (int way = RC_WAYS - 1; way >= 0; way--) begin
      if (invalid_s1[way]) invalid_way_s1 = cha_rc_way_t'(way);
    end
  end

  cha_rc_plru u_plru (
      .plru_i       (plru_s1),
      .touch_valid_i(touch_s1),
      .touch_way_i  (touch_way_s1),
      .victim_way_o (plru_way_s1),
      .plru_o       (new_plru_s1)
  );

  assign fill_way_s1 = any_invalid_s1 ? invalid_way_s1 : plru_way_s1;

  // Decide the operation
  logic is_fill_s1;
  logic is_recall_s1;
  logic is_error_s1;
  logic is_request_s1;
  logic is_retry_s1;
  logic req_parked_line_s1;
  logic req_join_s1;
  logic req_hit_s1;
  logic req_miss_s1;
  logic req_alloc_s1;
  logic req_park_s1;
  logic replay_live_s1;
  logic replay_hit_s1;
  logic replay_remiss_s1;
  logic complete_hit_s1;
  logic store_s1;
  logic full_store_s1;
  logic empty_store_s1;
  logic head_writes_s1;
  logic recall_hit_s1;
  logic recall_dirty_s1;
  logic recall_wb_s1;
  logic recall_unexpected_s1;
  logic victim_valid_s1;
  logic victim_dirty_s1;
  cha_line_t victim_line_s1;

  assign is_fill_s1 = s1_valid_q && (s1_q.op == PIPE_OP_FILL);
  assign is_recall_s1 = s1_valid_q && (s1_q.op == PIPE_OP_RECALL);
  assign is_error_s1 = s1_valid_q && (s1_q.op == PIPE_OP_ERROR);
  assign is_retry_s1 = s1_valid_q && (s1_q.op == PIPE_OP_RETRY);
  assign is_request_s1 = is_retry_s1 || (s1_valid_q && (s1_q.op == PIPE_OP_NEW));
  assign abort_s1 = s1_valid_q && (s1_q.op == PIPE_OP_ABORT);

  // Park a new request behind a parked one of its line, or while its line drains error
  // responses, to keep the line's order. A retry that meets such an entry stays parked.
  assign req_parked_line_s1 = (!is_retry_s1 && park_hit_s1) || error_hit_s1;
  assign req_join_s1 = is_request_s1 && !req_parked_line_s1 && cam_hit_s1;
  assign req_hit_s1 = is_request_s1 && !req_parked_line_s1 && !cam_hit_s1 && array_hit_s1;
  assign req_miss_s1 = is_request_s1 && !req_parked_line_s1 && !cam_hit_s1 && !array_hit_s1;
  // A request of a home aborted in flight parks instead of taking an entry that the abort would
  // end, and takes one after the abort like the other parked requests.
  assign req_alloc_s1 = req_miss_s1 && free_s1 && (is_retry_s1 || !parked_s1) && !killed_s1;
  assign req_park_s1 = is_request_s1 && !is_retry_s1 && (req_parked_line_s1 || (req_miss_s1 && !req_alloc_s1));

  // Leave a replay in its entry's list when the entry has missed again
  assign replay_live_s1 = s1_valid_q && (s1_q.op == PIPE_OP_REPLAY) && entry_replay_s1;
  assign replay_hit_s1 = replay_live_s1 && array_hit_s1;
  assign replay_remiss_s1 = replay_live_s1 && !array_hit_s1;

  assign complete_hit_s1 = req_hit_s1 || replay_hit_s1;
  assign store_s1 = (s1_q.opcode == ACC_STORE);
  assign full_store_s1 = store_s1 && (payload_s1.byte_en == '1);
  assign empty_store_s1 = store_s1 && (payload_s1.byte_en == '0);
  assign head_writes_s1 = store_s1 && !empty_store_s1;

  assign recall_hit_s1 = is_recall_s1 && array_hit_s1;
  assign recall_dirty_s1 = recall_hit_s1 && dirty_s1[hit_way_s1];
  assign recall_wb_s1 = is_recall_s1 && !array_hit_s1 && wb_pipe_lookup_hit_i
      && !(wb_miss_free_valid_i && (wb_miss_free_entry_i == wb_pipe_lookup_entry_i));
  assign recall_unexpected_s1 = is_recall_s1 && !array_hit_s1 && !recall_wb_s1 && cam_miss_s1;

  assign victim_valid_s1 = is_fill_s1 && valid_s1[fill_way_s1];
  assign victim_dirty_s1 = victim_valid_s1 && dirty_s1[fill_way_s1];
  assign victim_line_s1 = {tags_s1[fill_way_s1], set_s1};

  // Stall while the line is a victim not yet in the writeback table, or while S2 would use
  // a macro that S3 writes in the same cycle
  logic victim_conflict_s1;
  macro_mask_t use_s1;
  macro_mask_t s3_write_next_q;
  logic hazard_s1;

  assign victim_conflict_s1 = (is_request_s1 || is_recall_s1 || (s1_valid_q && (s1_q.op == PIPE_OP_REPLAY)))
      && ((s2_valid_q && s2_q.victim_valid && (s2_q.victim_line == s1_q.line))
       || (s3_valid_q && s3_q.victim_valid && (s3_q.victim_line == s1_q.line)));

  always_comb begin
    use_s1 = '0;
    if (complete_hit_s1 && !empty_store_s1) use_s1[hit_way_s1][s1_q.beat] = 1'b1;
    if (is_fill_s1) use_s1[fill_way_s1] = '1;
    if (recall_dirty_s1) use_s1[hit_way_s1] = '1;
  end

  assign hazard_s1 = ((use_s1 & s3_write_next_q) != '0);
  assign s1_stall = s1_valid_q && (victim_conflict_s1 || hazard_s1);

  // Write line state and pseudo-LRU at the end of S1
  assign touch_s1 = complete_hit_s1 || is_fill_s1;
  assign touch_way_s1 = is_fill_s1 ? fill_way_s1 : hit_way_s1;
  assign state_wr_s1 = s1_go && (complete_hit_s1 || is_fill_s1 || recall_hit_s1);
  assign tag_wr_en_s1 = s1_go && is_fill_s1;

  always_comb begin
    new_valid_s1 = valid_s1;
    new_dirty_s1 = dirty_s1;
    if (complete_hit_s1 && head_writes_s1) new_dirty_s1[hit_way_s1] = 1'b1;
    if (is_fill_s1) begin
      new_valid_s1[fill_way_s1] = 1'b1;
      new_dirty_s1[fill_way_s1] = head_writes_s1;
    end
    if (recall_hit_s1) begin
      new_valid_s1[hit_way_s1] = 1'b0;
      new_dirty_s1[hit_way_s1] = 1'b0;
    end
  end

  always_comb begin
    written_tags_s1 = tags_s1;
    written_tags_s1[fill_way_s1] = ctag_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_q <= 1'b0;
      bypass_tags_q  <= '0;
    end else if (take_any) begin
      bypass_valid_q <= tag_wr_en_s1 && (tag_rd_set_s0 == set_s1);
      bypass_tags_q  <= written_tags_s1;
    end
  end

  // Update the miss table
  always_comb begin
    miss_update = '0;
    miss_update.act = MISS_ACT_NONE;
    miss_update.tag = s1_q.tag;
    miss_update.line = s1_q.line;
    miss_update.entry = s1_q.entry;
    if (s1_go) begin
      if (abort_s1) miss_update.act = MISS_ACT_ABORT;
      else if (is_fill_s1) miss_update.act = MISS_ACT_FILL;
      else if (is_error_s1 || replay_hit_s1) miss_update.act = MISS_ACT_POP;
      else if (replay_remiss_s1) miss_update.act = MISS_ACT_REMISS;
      else if (req_join_s1) begin
        miss_update.act   = MISS_ACT_JOIN;
        miss_update.entry = cam_entry_s1;
      end else if (req_alloc_s1) miss_update.act = MISS_ACT_ALLOC;
      else if (req_park_s1) miss_update.act = MISS_ACT_PARK;
      miss_update.retry_done = is_retry_s1;
      miss_update.unpark = is_retry_s1 && (req_join_s1 || req_hit_s1 || req_alloc_s1);
      miss_update.second = is_fill_s1 && s1_q.second;
    end
  end

  assign pipe_wb_lookup_line_o  = s1_q.line;
  assign pipe_wb_recall_valid_o = s1_go && recall_wb_s1 && !killed_s1;
  assign pipe_wb_recall_entry_o = wb_pipe_lookup_entry_i;

  // Merge the oldest waiter's store into the fill data
  cha_rc_line_data_t fill_merged_s1;
  logic [DATA_W-1:0] store_mask_s1;

  assign store_mask_s1 = expand_bytes(payload_s1.byte_en);

  always_comb begin
    fill_merged_s1 = fill_line_s1;
    if (head_writes_s1) begin
      fill_merged_s1.data[s1_q.beat] = (fill_line_s1.data[s1_q.beat] & ~store_mask_s1)
          | (payload_s1.data & store_mask_s1);
      fill_merged_s1.poison[s1_q.beat] =
          merge_poison(fill_line_s1.poison[s1_q.beat], '0, payload_s1.byte_en);
    end
  end

  // S2: data array access and the writeback table's recall data

  late_op_t s2_next;
  macro_mask_t s2_access_next;
  logic s2_write_next;
  logic s2_killed_q;
  macro_mask_t s2_access_q;
  logic s2_write_q;
  logic [BE_W-1:0] byte_en_s2_q;

  always_comb begin
    s2_next = '0;
    s2_next.home = home_s1;
    s2_next.set = set_s1;
    s2_next.way = is_fill_s1 ? fill_way_s1 : hit_way_s1;
    s2_next.beat = s1_q.beat;
    s2_next.respond = complete_hit_s1 || is_fill_s1 || is_error_s1;
    s2_next.opcode = s1_q.opcode;
    s2_next.tag = s1_q.tag;
    s2_next.error = is_error_s1;
    s2_next.load_array = complete_hit_s1 && !store_s1;
    s2_next.load_fill = is_fill_s1 && !store_s1;
    s2_next.merge_store = complete_hit_s1 && head_writes_s1 && !full_store_s1;
    s2_next.victim_valid = victim_valid_s1;
    s2_next.victim_dirty = victim_dirty_s1;
    s2_next.victim_line = victim_line_s1;
    s2_next.release_reserve = is_fill_s1 && !victim_valid_s1;
    s2_next.answer = is_recall_s1;
    s2_next.answer_data = recall_dirty_s1 || (recall_wb_s1 && wb_pipe_lookup_writeback_i);
    s2_next.answer_from_wb = recall_wb_s1;
    s2_next.trk = s1_q.trk;
    s2_next.abort_error = is_error_s1 && entry_aborted_s1;
    s2_next.second = is_fill_s1 && s1_q.second;
    s2_next.second_tag = s1_q.second_tag;
    s2_next.second_beat = s1_q.second_beat;
    if (s2_next.merge_store) s2_next.s3_write_beats[s1_q.beat] = 1'b1;
    if (victim_dirty_s1) s2_next.s3_write_beats = '1;
  end

  // Select the macros of S2, written by full stores and fills without a dirty victim
  always_comb begin
    s2_access_next = use_s1;
    s2_write_next  = (complete_hit_s1 && full_store_s1) || (is_fill_s1 && !victim_dirty_s1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_q <= '0;
      s2_killed_q <= 1'b0;
      s2_access_q <= '0;
      s2_write_q <= 1'b0;
      s3_write_next_q <= '0;
    end else begin
      s2_valid_q <= s1_go && !abort_s1;
      s2_q <= s2_next;
      s2_killed_q <= killed_s1;
      s2_access_q <= s1_go ? s2_access_next : '0;
      s2_write_q <= s2_write_next;
      s3_write_next_q <= '0;
      if (s1_go) begin
        for (int unsigned beat = 0; beat < BEATS; beat++) begin
          s3_write_next_q[s2_next.way][beat] <= s2_next.s3_write_beats[beat];
        end
      end
    end
  end

  // Carry the fill line or the store data
  always_ff @(posedge clk) begin
    if (s1_go) begin
      if (is_fill_s1) begin
        line_s2_q <= fill_merged_s1;
      end else begin
        for (int unsigned beat = 0; beat < BEATS; beat++) begin
          line_s2_q.data[beat]   <= payload_s1.data;
          line_s2_q.poison[beat] <= '0;
        end
      end
      byte_en_s2_q <= payload_s1.byte_en;
    end
  end

  assign data_en_s2 = s2_access_q;
  assign data_we_s2 = s2_write_q;

  // S3: merge writes, responses, recall answers and victims

  logic s3_killed_q;
  logic killed_s3;
  cha_rc_line_data_t line_s3_q;
  cha_rc_line_data_t wb_data_s3_q;
  logic [BE_W-1:0] byte_en_s3_q;
  cha_rc_line_data_t array_line_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_q <= '0;
      s3_killed_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_q <= s2_q;
      s3_killed_q <= s2_killed_q || home_abort_i[home_index(s2_q.home)];
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      line_s3_q <= line_s2_q;
      byte_en_s3_q <= byte_en_s2_q;
      if (s2_q.answer_from_wb) wb_data_s3_q <= wb_pipe_recall_data_i;
    end
  end

  assign killed_s3 = s3_killed_q || home_abort_i[home_index(s3_q.home)];

  always_comb begin
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      array_line_s3.data[beat]   = arr_data_s3[s3_q.way][beat];
      array_line_s3.poison[beat] = arr_poison_s3[s3_q.way][beat];
    end
  end

  // Write a merged partial store, or a fill after its victim was read
  logic [DATA_W-1:0] merge_mask_s3;

  assign merge_mask_s3 = expand_bytes(byte_en_s3_q);

  always_comb begin
    data_we_s3 = '0;
    write_s3   = line_s3_q;
    if (s3_valid_q) data_we_s3[s3_q.way] = s3_q.s3_write_beats;
    if (s3_q.merge_store) begin
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        write_s3.data[beat] = (array_line_s3.data[beat] & ~merge_mask_s3)
            | (line_s3_q.data[beat] & merge_mask_s3);
        write_s3.poison[beat] = merge_poison(array_line_s3.poison[beat], '0, byte_en_s3_q);
      end
    end
  end

  // Build the accelerator responses of S3, a fill's second load after its first
  cha_rc_acc_rsp_t first_rsp_s3;
  cha_rc_acc_rsp_t second_rsp_s3;
  logic first_valid_s3;
  logic second_valid_s3;

  always_comb begin
    first_valid_s3 = s3_valid_q && s3_q.respond;
    first_rsp_s3 = '0;
    first_rsp_s3.opcode = s3_q.opcode;
    first_rsp_s3.tag = s3_q.tag;
    first_rsp_s3.error = s3_q.error;
    if (s3_q.load_array) begin
      first_rsp_s3.data   = array_line_s3.data[s3_q.beat];
      first_rsp_s3.poison = array_line_s3.poison[s3_q.beat];
    end else if (s3_q.load_fill) begin
      first_rsp_s3.data   = line_s3_q.data[s3_q.beat];
      first_rsp_s3.poison = line_s3_q.poison[s3_q.beat];
    end
    second_valid_s3 = s3_valid_q && s3_q.second;
    second_rsp_s3 = '0;
    second_rsp_s3.opcode = ACC_LOAD;
    second_rsp_s3.tag = s3_q.second_tag;
    second_rsp_s3.data = line_s3_q.data[s3_q.second_beat];
    second_rsp_s3.poison = line_s3_q.poison[s3_q.second_beat];
  end

  // Send one response a cycle. The skid register holds the response that cannot leave yet, and
  // no fill takes a second load until the register is empty and no such fill is in S1 to S3,
  // so the register never has to hold two.
  logic skid_valid_q;
  cha_rc_acc_rsp_t skid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= first_valid_s3;
    end else begin
      skid_valid_q <= first_valid_s3 && second_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_valid_q) skid_q <= first_rsp_s3;
    else skid_q <= second_rsp_s3;
  end

  assign pipe_cdc_rsp_valid_o = skid_valid_q || first_valid_s3;
  assign pipe_cdc_rsp_o = skid_valid_q ? skid_q : first_rsp_s3;
  assign fill_second_ok = miss_fill_second && !skid_valid_q && !(s1_valid_q && s1_q.second)
      && !(s2_valid_q && s2_q.second) && !(s3_valid_q && s3_q.second);

  // Answer the recall, unless its home was aborted since it was taken
  always_comb begin
    pipe_home_answer_valid_o = s3_valid_q && s3_q.answer && !killed_s3;
    pipe_home_answer_o.home = s3_q.home;
    pipe_home_answer_o.trk_id = s3_q.trk;
    pipe_home_answer_o.with_data = s3_q.answer_data;
    pipe_home_answer_o.line_data = '0;
    if (s3_q.answer_data)
      pipe_home_answer_o.line_data = s3_q.answer_from_wb ? wb_data_s3_q : array_line_s3;
  end

  // Send the victim to its reserved writeback entry, or give the reservation back
  logic release_s3;

  always_comb begin
    pipe_wb_victim_valid_o = s3_valid_q && s3_q.victim_valid && !killed_s3;
    pipe_wb_victim_o.line = s3_q.victim_line;
    pipe_wb_victim_o.dirty = s3_q.victim_dirty;
    pipe_wb_victim_o.line_data = s3_q.victim_dirty ? array_line_s3 : '0;
    release_s3 = s3_valid_q && (s3_q.release_reserve || (s3_q.victim_valid && killed_s3));
  end

  // Register the reservations given back, which keeps the release count off the inbound beat path
  logic [RC_MISS_W:0] release_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count_q <= '0;
    else release_count_q <= miss_release_count + (RC_MISS_W + 1)'(release_s3);
  end

  assign pipe_wb_release_count_o = release_count_q;
  assign pipe_wb_release_o = (release_count_q != '0);

  // Errors, events and status

  // Log a recall of a line that waits for its grant, which is answered as not held
  cha_rc_events_t pipe_events;
  cha_rc_events_t pipe_events_q;

  always_comb begin
    pipe_events = '0;
    pipe_events.hit = s1_go && complete_hit_s1;
  end

  // Register the pipeline's record and events; the miss table registers its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_regs_err_valid_o <= 1'b0;
      pipe_regs_err_rec_o <= '0;
      pipe_events_q <= '0;
    end else begin
      pipe_regs_err_valid_o <= s1_go && recall_unexpected_s1;
      pipe_regs_err_rec_o.code <= RC_ERR_UNEXP_RECALL;
      pipe_regs_err_rec_o.home <= home_s1;
      pipe_regs_err_rec_o.line <= s1_q.line;
      pipe_regs_err_rec_o.id <= s1_q.trk;
      pipe_events_q <= pipe_events;
    end
  end

  assign pipe_regs_events_o = pipe_events_q | miss_events;

  always_comb begin
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      pipe_regs_abort_busy_o[h] = abort_pending[h] || miss_abort_busy[h]
          || (abort_s1 && (home_s1 == cha_rc_home_t'(h)))
          || (s2_valid_q && s2_q.abort_error && (s2_q.home == cha_rc_home_t'(h)))
          || (s3_valid_q && s3_q.abort_error && (s3_q.home == cha_rc_home_t'(h)));
    end
  end

endmodule
