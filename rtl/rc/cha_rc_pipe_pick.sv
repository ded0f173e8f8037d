// Region cache operation pick

module cha_rc_pipe_pick
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          pipe_pick_enable_s0_i,
    input  logic           [RC_HOMES-1:0] home_abort_i,
    input  logic                          cdc_pipe_req_valid_i,
    input  cha_rc_acc_op_e                cdc_pipe_req_opcode_i,
    input  cha_rc_tag_t                   cdc_pipe_req_tag_i,
    input  logic           [  ADDR_W-1:0] cdc_pipe_req_addr_i,
    input  logic                          home_pipe_recall_valid_i,
    input  cha_rc_recall_t                home_pipe_recall_i,
    input  logic                          miss_pipe_fill_valid_s0_i,
    input  cha_rc_cand_t                  miss_pipe_fill_s0_i,
    input  logic                          pipe_pick_fill_second_s0_i,
    input  cha_rc_tag_t                   miss_pipe_fill_second_tag_s0_i,
    input  logic                          miss_pipe_fill_second_beat_s0_i,
    input  logic                          miss_pipe_replay_valid_s0_i,
    input  logic                          miss_pipe_replay_error_s0_i,
    input  cha_rc_cand_t                  miss_pipe_replay_s0_i,
    input  logic                          miss_pipe_retry_valid_s0_i,
    input  cha_rc_cand_t                  miss_pipe_retry_s0_i,
    input  logic                          miss_pipe_recall_blocked_s0_i,
    output logic                          pick_take_abort_s0_o,
    output logic                          pick_take_fill_s0_o,
    output logic                          pick_take_recall_s0_o,
    output logic                          pick_take_replay_s0_o,
    output logic                          pick_take_retry_s0_o,
    output logic                          pick_take_new_s0_o,
    output logic                          pick_take_any_s0_o,
    output cha_rc_s1_op_t                 pick_op_s0_o,
    output logic           [RC_HOMES-1:0] pick_abort_pending_o
);

  logic [RC_HOMES-1:0] abort_pending_q;
  logic abort_any;
  cha_rc_home_t abort_home;
  logic recall_ok;
  logic fill_first;
  logic recall_first;
  logic recall_turn_q;

  always_comb begin
    abort_any  = (abort_pending_q != '0);
    abort_home = '0;
    for (int h = RC_HOMES - 1; h >= 0; h--) begin
      if (abort_pending_q[h]) abort_home = cha_rc_home_t'(h);
    end
  end

  // Pick aborts first, then fills and recalls in turn, replays, parked retries and new requests.
  // A recall held by an acknowledged miss lets that entry's fill go first.
  assign recall_ok = home_pipe_recall_valid_i && !miss_pipe_recall_blocked_s0_i;
  assign fill_first = miss_pipe_fill_valid_s0_i && (miss_pipe_recall_blocked_s0_i || !recall_ok || !recall_turn_q);
  assign recall_first = recall_ok && !fill_first;

  assign pick_take_abort_s0_o = pipe_pick_enable_s0_i && abort_any;
  assign pick_take_fill_s0_o = pipe_pick_enable_s0_i && !abort_any && fill_first;
  assign pick_take_recall_s0_o = pipe_pick_enable_s0_i && !abort_any && recall_first;
  assign pick_take_replay_s0_o = pipe_pick_enable_s0_i && !abort_any && !fill_first && !recall_first && miss_pipe_replay_valid_s0_i;
  assign pick_take_retry_s0_o = pipe_pick_enable_s0_i && !abort_any && !fill_first && !recall_first && !miss_pipe_replay_valid_s0_i
      && miss_pipe_retry_valid_s0_i;
  assign pick_take_new_s0_o = pipe_pick_enable_s0_i && !abort_any && !fill_first && !recall_first && !miss_pipe_replay_valid_s0_i
      && !miss_pipe_retry_valid_s0_i && cdc_pipe_req_valid_i;
  assign pick_take_any_s0_o = pick_take_abort_s0_o || pick_take_fill_s0_o || pick_take_recall_s0_o || pick_take_replay_s0_o || pick_take_retry_s0_o || pick_take_new_s0_o;

  cha_rc_cand_t cand_s0;

  assign cand_s0 = pick_take_fill_s0_o ? miss_pipe_fill_s0_i : pick_take_replay_s0_o ? miss_pipe_replay_s0_i : miss_pipe_retry_s0_i;

  always_comb begin
    pick_op_s0_o = '0;
    if (pick_take_abort_s0_o) begin
      pick_op_s0_o.op   = PIPE_OP_ABORT;
      pick_op_s0_o.home = abort_home;
    end else if (pick_take_fill_s0_o || pick_take_replay_s0_o || pick_take_retry_s0_o) begin
      pick_op_s0_o.op = pick_take_fill_s0_o ? PIPE_OP_FILL : pick_take_retry_s0_o ? PIPE_OP_RETRY
          : miss_pipe_replay_error_s0_i ? PIPE_OP_ERROR : PIPE_OP_REPLAY;
      pick_op_s0_o.entry = cand_s0.entry;
      pick_op_s0_o.tag = cand_s0.tag;
      pick_op_s0_o.line = cand_s0.line;
      pick_op_s0_o.beat = cand_s0.beat;
      pick_op_s0_o.opcode = cand_s0.opcode;
      pick_op_s0_o.home = rc_line_home(cand_s0.line);
      pick_op_s0_o.second = pick_take_fill_s0_o && pipe_pick_fill_second_s0_i;
      pick_op_s0_o.second_tag = miss_pipe_fill_second_tag_s0_i;
      pick_op_s0_o.second_beat = miss_pipe_fill_second_beat_s0_i;
    end else if (pick_take_recall_s0_o) begin
      pick_op_s0_o.op   = PIPE_OP_RECALL;
      pick_op_s0_o.line = home_pipe_recall_i.line;
      pick_op_s0_o.home = home_pipe_recall_i.home;
      pick_op_s0_o.trk  = home_pipe_recall_i.trk_id;
    end else if (pick_take_new_s0_o) begin
      pick_op_s0_o.op = PIPE_OP_NEW;
      pick_op_s0_o.tag = cdc_pipe_req_tag_i;
      pick_op_s0_o.line = rc_addr_line(cdc_pipe_req_addr_i);
      pick_op_s0_o.beat = rc_addr_beat(cdc_pipe_req_addr_i);
      pick_op_s0_o.opcode = cdc_pipe_req_opcode_i;
      pick_op_s0_o.home = rc_line_home(rc_addr_line(cdc_pipe_req_addr_i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= '0;
      recall_turn_q   <= 1'b0;
    end else begin
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        if (home_abort_i[h]) abort_pending_q[h] <= 1'b1;
        else if (pick_take_abort_s0_o && (abort_home == cha_rc_home_t'(h)))
          abort_pending_q[h] <= 1'b0;
      end
      if (pick_take_fill_s0_o) recall_turn_q <= 1'b1;
      else if (pick_take_recall_s0_o) recall_turn_q <= 1'b0;
    end
  end

  assign pick_abort_pending_o = abort_pending_q;

endmodule
