// Region cache pipeline checker

module cha_rc_pipe_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            cdc_pipe_req_valid_i,
    input logic                                            pipe_cdc_req_ready_o,
    input cha_rc_acc_req_t                                 cdc_pipe_req_i,
    input logic                                            pipe_cdc_rsp_valid_o,
    input cha_rc_acc_rsp_t                                 pipe_cdc_rsp_o,
    input logic                                            home_pipe_recall_valid_i,
    input logic                                            pipe_home_recall_ready_o,
    input cha_rc_recall_t                                  home_pipe_recall_i,
    input logic                                            pipe_home_answer_valid_o,
    input cha_rc_recall_answer_t                           pipe_home_answer_o,
    input logic                  [RC_HOMES-1:0]            miss_home_req_valid_o,
    input logic                  [RC_HOMES-1:0]            home_miss_req_ready_i,
    input cha_rc_miss_req_t      [RC_HOMES-1:0]            miss_home_req_o,
    input logic                  [RC_HOMES-1:0]            home_miss_dat_valid_i,
    input logic                  [RC_HOMES-1:0]            miss_home_dat_ready_o,
    input cha_dat_t              [RC_HOMES-1:0]            home_miss_dat_i,
    input logic                                            pipe_regs_err_valid_o,
    input cha_rc_err_rec_t                                 pipe_regs_err_rec_o,
    input logic                                            pipe_wb_victim_valid_o,
    input cha_rc_victim_t                                  pipe_wb_victim_o,
    input logic                  [RC_HOMES-1:0]            home_abort_i,
    input logic                                            s1_valid_q,
    input logic                                            s1_go,
    input logic                                            s1_stall,
    input logic                                            take_any,
    input logic                                            take_abort,
    input logic                                            take_fill,
    input logic                                            take_recall,
    input logic                                            take_replay,
    input logic                                            take_retry,
    input logic                                            take_new,
    input logic                                            abort_s1,
    input logic                                            killed_s1,
    input cha_rc_s1_op_t                                   s1_q,
    input cha_rc_home_t                                    home_s1,
    input logic                                            is_recall_s1,
    input logic                                            array_hit_s1,
    input logic                                            recall_wb_s1,
    input logic                                            cam_miss_s1,
    input cha_rc_miss_idx_t                                cam_entry_s1,
    input cha_rc_miss_update_t                             miss_update,
    input logic                  [ RC_WAYS-1:0]            hit_vector_s1,
    input logic                                            tag_wr_en_s1,
    input cha_rc_way_t                                     fill_way_s1,
    input cha_rc_set_t                                     set_s1,
    input cha_rc_ctag_t                                    ctag_s1,
    input logic                                            state_wr_s1,
    input logic                  [ RC_WAYS-1:0]            new_valid_s1,
    input logic                  [ RC_WAYS-1:0]            valid_s1,
    input logic                  [ RC_WAYS-1:0][BEATS-1:0] data_en_s2,
    input logic                  [ RC_WAYS-1:0][BEATS-1:0] data_we_s3,
    input logic                                            second_valid_s3,
    input logic                                            skid_valid_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes
  a_req_ready_with_valid :
  assert property (pipe_cdc_req_ready_o |-> cdc_pipe_req_valid_i);
  a_recall_ready_with_valid :
  assert property (pipe_home_recall_ready_o |-> home_pipe_recall_valid_i);
  a_req_held :
  assert property (cdc_pipe_req_valid_i && !pipe_cdc_req_ready_o
                   |=> cdc_pipe_req_valid_i && $stable(
      cdc_pipe_req_i
  ));
  // A waiting recall is dropped in the cycle its home aborts
  a_recall_held :
  assert property (home_pipe_recall_valid_i && !pipe_home_recall_ready_o && !home_abort_i[home_pipe_recall_i.home]
                   |=> home_abort_i[$past(
      home_pipe_recall_i.home
  )] || (home_pipe_recall_valid_i && $stable(
      home_pipe_recall_i
  )));

  // One operation a cycle, and none while S1 holds
  a_one_take :
  assert property ($onehot0(
      {take_abort, take_fill, take_recall, take_replay, take_retry, take_new}
  ));
  a_no_take_in_stall :
  assert property (s1_valid_q && s1_stall |-> !take_any);
  a_abort_never_stalls :
  assert property (abort_s1 |-> !s1_stall);

  // A fill's second response never meets a held one
  a_skid_free_for_second :
  assert property (second_valid_s3 |-> !skid_valid_q);

  // A line is in one way at most
  a_one_way :
  assert property (s1_valid_q |-> $onehot0(hit_vector_s1));

  // S2 never uses a macro that S3 writes in the same cycle
  a_macro_free :
  assert property ((data_en_s2 & data_we_s3) == '0);

  // Recalls that find a miss entry waiting for its grant
  // Only a home that refused the line's writeback or evict and still counts it owned sends one,
  // and it recalls before it grants the line again, so no beat of the grant has come yet.
  logic open_miss_recall_s1;
  logic [RC_MISS-1:0] read_own_open_q;
  cha_rc_home_t [RC_MISS-1:0] read_own_home_q;
  logic [RC_MISS-1:0] grant_begun_q;

  assign open_miss_recall_s1 = s1_go && is_recall_s1 && !array_hit_s1 && !recall_wb_s1 && cam_miss_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_own_open_q <= '0;
      read_own_home_q <= '0;
      grant_begun_q   <= '0;
    end else begin
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (home_miss_dat_valid_i[h] && miss_home_dat_ready_o[h]
            && ((home_miss_dat_i[h].txn_id >> RC_MISS_W) == '0)
            && read_own_open_q[cha_rc_miss_idx_t'(home_miss_dat_i[h].txn_id)]
            && (read_own_home_q[cha_rc_miss_idx_t'(home_miss_dat_i[h].txn_id)] == cha_rc_home_t'(h)))
          grant_begun_q[cha_rc_miss_idx_t'(home_miss_dat_i[h].txn_id)] <= 1'b1;
      end
      if (miss_update.act inside {MISS_ACT_FILL, MISS_ACT_POP}) begin
        read_own_open_q[miss_update.entry] <= 1'b0;
        grant_begun_q[miss_update.entry]   <= 1'b0;
      end
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (miss_home_req_valid_o[h] && home_miss_req_ready_i[h]) begin
          read_own_open_q[miss_home_req_o[h].entry] <= 1'b1;
          read_own_home_q[miss_home_req_o[h].entry] <= cha_rc_home_t'(h);
          grant_begun_q[miss_home_req_o[h].entry]   <= 1'b0;
        end
      end
    end
  end

  a_open_miss_recall_before_grant :
  assert property (open_miss_recall_s1 |-> !grant_begun_q[cam_entry_s1]);

  // Log it, answer it without data, and leave the entry waiting
  a_open_miss_recall_kept :
  assert property (open_miss_recall_s1 |-> (miss_update.act == MISS_ACT_NONE) && !state_wr_s1);
  a_open_miss_recall_logged :
  assert property (open_miss_recall_s1 |=> pipe_regs_err_valid_o
                   && (pipe_regs_err_rec_o.code == RC_ERR_UNEXP_RECALL)
                   && (pipe_regs_err_rec_o.home == $past(
      home_s1
  )) && (pipe_regs_err_rec_o.line == $past(
      s1_q.line
  )) && (pipe_regs_err_rec_o.id == $past(
      s1_q.trk
  )));
  a_recall_logged_on_open_miss :
  assert property (pipe_regs_err_valid_o |-> $past(open_miss_recall_s1));

  logic [RC_HOMES-1:0][2**TXN_ID_W-1:0] bare_answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bare_answer_q <= '0;
    end else begin
      if (pipe_home_answer_valid_o)
        bare_answer_q[pipe_home_answer_o.home][pipe_home_answer_o.trk_id] <= 1'b0;
      if (open_miss_recall_s1 && !killed_s1) bare_answer_q[home_s1][s1_q.trk] <= 1'b1;
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (home_abort_i[h]) bare_answer_q[h] <= '0;
      end
    end
  end

  a_open_miss_recall_bare :
  assert property (pipe_home_answer_valid_o && bare_answer_q[pipe_home_answer_o.home][pipe_home_answer_o.trk_id]
                   |-> !pipe_home_answer_o.with_data);
  c_open_miss_recall :
  cover property (open_miss_recall_s1);

  // Every accepted request gets exactly one response
  logic [RC_TAGS-1:0] tag_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (pipe_cdc_rsp_valid_o) tag_busy_q[pipe_cdc_rsp_o.tag] <= 1'b0;
      if (pipe_cdc_req_ready_o) tag_busy_q[cdc_pipe_req_i.tag] <= 1'b1;
    end
  end

  a_new_tag_idle :
  assert property (pipe_cdc_req_ready_o |-> !tag_busy_q[cdc_pipe_req_i.tag]
                   || (pipe_cdc_rsp_valid_o && (pipe_cdc_rsp_o.tag == cdc_pipe_req_i.tag)));
  a_response_for_busy_tag :
  assert property (pipe_cdc_rsp_valid_o |-> tag_busy_q[pipe_cdc_rsp_o.tag]);
  a_store_response_empty :
  assert property (pipe_cdc_rsp_valid_o && (pipe_cdc_rsp_o.opcode == ACC_STORE)
                   |-> (pipe_cdc_rsp_o.data == '0) && (pipe_cdc_rsp_o.poison == '0));

  // One answer per recall taken, unless its home is aborted first
  localparam int unsigned COUNT_W = 4;
  logic [RC_HOMES-1:0][COUNT_W-1:0] recalls_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recalls_open_q <= '0;
    end else begin
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (home_abort_i[h]) begin
          recalls_open_q[h] <= '0;
        end else begin
          recalls_open_q[h] <= recalls_open_q[h]
              + COUNT_W'(pipe_home_recall_ready_o && (home_pipe_recall_i.home == cha_rc_home_t'(h)))
              - COUNT_W'(pipe_home_answer_valid_o && (pipe_home_answer_o.home == cha_rc_home_t'(h)));
        end
      end
    end
  end

  a_answer_for_open_recall :
  assert property (pipe_home_answer_valid_o |-> recalls_open_q[pipe_home_answer_o.home] != '0);
  a_no_answer_after_abort :
  assert property (pipe_home_answer_valid_o |-> !home_abort_i[pipe_home_answer_o.home]);
  a_no_victim_after_abort :
  assert property (pipe_wb_victim_valid_o |-> !home_abort_i[rc_line_home(pipe_wb_victim_o.line)]);

  // A shadow of the tags and valid bits: no read-own for a line held in the array
  cha_rc_ctag_t shadow_tag[RC_SETS][RC_WAYS];
  logic [RC_SETS-1:0][RC_WAYS-1:0] shadow_valid_q;

  always_ff @(posedge clk) begin
    if (tag_wr_en_s1) shadow_tag[set_s1][fill_way_s1] <= ctag_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else begin
      if (state_wr_s1) shadow_valid_q[set_s1] <= new_valid_s1;
      if (abort_s1) begin
        for (int unsigned set = 0; set < RC_SETS; set++) begin
          if (rc_set_home(cha_rc_set_t'(set)) == home_s1) shadow_valid_q[set] <= '0;
        end
      end
    end
  end

  a_state_matches_shadow :
  assert property (s1_valid_q |-> valid_s1 == shadow_valid_q[set_s1]);

  for (genvar h = 0; h < RC_HOMES; h++) begin : g_home
    a_read_own_not_held :
    assert property (miss_home_req_valid_o[h] && home_miss_req_ready_i[h] |-> !line_held(
        miss_home_req_o[h].line
    ));
    a_read_own_home :
    assert property (miss_home_req_valid_o[h] |-> rc_line_home(
        miss_home_req_o[h].line
    ) == cha_rc_home_t'(h));
  end

  function automatic logic line_held(cha_line_t line);
    for (int unsigned way = 0; way < RC_WAYS; way++) begin
      if (shadow_valid_q[rc_line_set(
              line
          )][way] && (shadow_tag[rc_line_set(
              line
          )][way] == rc_line_ctag(
              line
          )))
        return 1'b1;
    end
    return 1'b0;
  endfunction

endmodule

bind cha_rc_pipe cha_rc_pipe_checker u_cha_rc_pipe_checker (.*);
