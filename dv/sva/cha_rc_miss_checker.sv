// Region cache miss table checker

module cha_rc_miss_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                [RC_HOMES-1:0]               miss_home_req_valid_o,
    input logic                [RC_HOMES-1:0]               home_miss_req_ready_i,
    input cha_rc_miss_req_t    [RC_HOMES-1:0]               miss_home_req_o,
    input logic                [RC_HOMES-1:0]               miss_home_ack_valid_o,
    input logic                [RC_HOMES-1:0]               home_miss_ack_ready_i,
    input logic                [RC_HOMES-1:0][TXN_ID_W-1:0] miss_home_ack_trk_o,
    input logic                [RC_HOMES-1:0]               home_miss_dat_valid_i,
    input logic                [RC_HOMES-1:0]               miss_home_dat_ready_o,
    input logic                                             pipe_miss_take_fill_s0_i,
    input logic                                             pipe_miss_take_replay_s0_i,
    input logic                                             pipe_miss_take_retry_s0_i,
    input logic                                             miss_pipe_fill_valid_s0_o,
    input logic                                             miss_pipe_replay_valid_s0_o,
    input logic                                             miss_pipe_retry_valid_s0_o,
    input logic                                             miss_wb_reserve_o,
    input logic                                             wb_pipe_reserve_ok_i,
    input cha_rc_miss_update_t                              pipe_miss_update_s1_i,
    input logic                [RC_HOMES-1:0]               pipe_miss_abort_wait_i,
    input logic                                             miss_pipe_free_s1_o,
    input cha_rc_miss_idx_t    [RC_HOMES-1:0]               offer_entry,
    input cha_rc_miss_idx_t    [RC_HOMES-1:0]               ack_entry,
    input cha_rc_miss_idx_t                                 fill_entry,
    input logic                [ RC_MISS-1:0]               valid_q,
    input cha_rc_entry_kind_e  [ RC_MISS-1:0]               kind_q,
    input cha_line_t           [ RC_MISS-1:0]               line_q,
    input logic                [ RC_MISS-1:0]               reserved_q,
    input logic                [ RC_MISS-1:0]               wb_wait_q,
    input logic                [ RC_MISS-1:0]               sent_q,
    input logic                [ RC_MISS-1:0][   BEATS-1:0] beats_q,
    input logic                [ RC_MISS-1:0]               error_q,
    input logic                [ RC_MISS-1:0]               ack_pending_q,
    input cha_rc_tag_t         [ RC_MISS-1:0]               head_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Outbound offers and acknowledges are held until taken or withdrawn by an abort
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_home
    a_read_own_held :
    assert property (miss_home_req_valid_o[h] && !home_miss_req_ready_i[h]
                     |=> pipe_miss_abort_wait_i[h] || (miss_home_req_valid_o[h] && $stable(
        miss_home_req_o[h]
    )));
    a_ack_held :
    assert property (miss_home_ack_valid_o[h] && !home_miss_ack_ready_i[h]
                     |=> pipe_miss_abort_wait_i[h] || (miss_home_ack_valid_o[h] && $stable(
        miss_home_ack_trk_o[h]
    )));

    // Nothing is offered to a home between its abort and the end of its entries
    a_quiet_in_abort :
    assert property (pipe_miss_abort_wait_i[h] |-> !miss_home_req_valid_o[h]
                     && !miss_home_ack_valid_o[h]);

    // A read-own goes with its writeback reservation, once no writeback entry holds the line
    a_read_own_ready :
    assert property (miss_home_req_valid_o[h] && home_miss_req_ready_i[h]
                     |-> valid_q[offer_entry[h]] && (kind_q[offer_entry[h]] == ENTRY_MISS)
                     && reserved_q[offer_entry[h]] && !wb_wait_q[offer_entry[h]]
                     && !sent_q[offer_entry[h]] && !ack_pending_q[offer_entry[h]]
                     && (miss_home_req_o[h].entry == offer_entry[h]));

    // No other entry holds the line of a read-own
    a_read_own_alone :
    assert property (miss_home_req_valid_o[h] && home_miss_req_ready_i[h] |-> entries_of_line(
        miss_home_req_o[h].line
    ) == 1);

    // Acknowledge only a grant whose two beats came without error, and once
    a_ack_after_beats :
    assert property (miss_home_ack_valid_o[h] && home_miss_ack_ready_i[h]
                     |-> valid_q[ack_entry[h]] && ack_pending_q[ack_entry[h]]);

    // Inbound beats wait only on another home's beat
    a_beat_taken :
    assert property (home_miss_dat_valid_i[h] && !miss_home_dat_ready_o[h]
                     |-> (home_miss_dat_valid_i & ~(RC_HOMES'(1) << h)) != '0);
  end

  function automatic int unsigned entries_of_line(cha_line_t line);
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < RC_MISS; e++) begin
      if (valid_q[e] && (kind_q[e] inside {ENTRY_MISS, ENTRY_REPLAY}) && (line_q[e] == line))
        count++;
    end
    return count;
  endfunction

  // One live entry per line
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned e = 0; e < RC_MISS; e++) begin
        if (valid_q[e] && (kind_q[e] inside {ENTRY_MISS, ENTRY_REPLAY})) begin
          a_line_unique :
          assert (entries_of_line(line_q[e]) == 1)
          else $error("two miss entries hold line %h", line_q[e]);
        end
      end
    end
  end

  // A fill op takes an entry with both beats of a grant
  a_fill_granted :
  assert property (pipe_miss_take_fill_s0_i |-> miss_pipe_fill_valid_s0_o && valid_q[fill_entry]
                   && (kind_q[fill_entry] == ENTRY_MISS) && (beats_q[fill_entry] == '1)
                   && !error_q[fill_entry]);

  // The acknowledge of a grant is set when its second beat arrives and stays until it leaves
  for (genvar e = 0; e < RC_MISS; e++) begin : g_entry
    a_ack_kept :
    assert property (ack_pending_q[e] && !(|(miss_home_ack_valid_o & home_miss_ack_ready_i)) |=> ack_pending_q[e]
                     || !valid_q[e] || (kind_q[e] == ENTRY_ERROR));
    a_done_waits_for_ack :
    assert property (valid_q[e] && (kind_q[e] == ENTRY_DONE) |-> ack_pending_q[e]);
  end
  a_replay_offered :
  assert property (pipe_miss_take_replay_s0_i |-> miss_pipe_replay_valid_s0_o);
  a_retry_offered :
  assert property (pipe_miss_take_retry_s0_i |-> miss_pipe_retry_valid_s0_o);
  a_one_take :
  assert property ($onehot0(
      {pipe_miss_take_fill_s0_i, pipe_miss_take_replay_s0_i, pipe_miss_take_retry_s0_i}
  ));

  // Reservations only while one is free
  a_reserve_ok :
  assert property (miss_wb_reserve_o |-> wb_pipe_reserve_ok_i);

  // List actions act on the head of a live entry
  a_alloc_free :
  assert property ((pipe_miss_update_s1_i.act == MISS_ACT_ALLOC) |-> miss_pipe_free_s1_o);
  a_pop_head :
  assert property ((pipe_miss_update_s1_i.act inside {MISS_ACT_FILL, MISS_ACT_POP, MISS_ACT_REMISS})
                   |-> valid_q[pipe_miss_update_s1_i.entry]
                   && (head_q[pipe_miss_update_s1_i.entry] == pipe_miss_update_s1_i.tag));
  a_join_live :
  assert property ((pipe_miss_update_s1_i.act == MISS_ACT_JOIN)
                   |-> valid_q[pipe_miss_update_s1_i.entry]
                   && (kind_q[pipe_miss_update_s1_i.entry] inside {ENTRY_MISS, ENTRY_REPLAY})
                   && (line_q[pipe_miss_update_s1_i.entry] == pipe_miss_update_s1_i.line));
  a_remiss_replays :
  assert property ((pipe_miss_update_s1_i.act == MISS_ACT_REMISS)
                   |-> (kind_q[pipe_miss_update_s1_i.entry] == ENTRY_REPLAY));

endmodule

bind cha_rc_miss cha_rc_miss_checker u_cha_rc_miss_checker (.*);
