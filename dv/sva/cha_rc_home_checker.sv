// Region cache home port checker

module cha_rc_home_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    parameter int unsigned HOME = 0,
    parameter int unsigned ANSWER_DEPTH = RC_RECALL_DEPTH,
    localparam int unsigned RING = RC_RECALL_DEPTH + ANSWER_DEPTH,
    localparam int unsigned PTR_W = $clog2(RING) + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          req_valid_o,
    input cha_req_t                      req_o,
    input logic                          credit_i,
    input cha_epoch_t                    epoch_i,
    input logic                          snp_valid_i,
    input logic                          snp_ready_o,
    input cha_snp_t                      snp_i,
    input logic                          rsp_in_ready_o,
    input logic                          rsp_out_valid_o,
    input logic                          rsp_out_ready_i,
    input cha_rsp_t                      rsp_out_o,
    input logic                          dat_in_valid_i,
    input logic                          dat_in_ready_o,
    input cha_dat_t                      dat_in_i,
    input logic                          dat_out_valid_o,
    input logic                          dat_out_ready_i,
    input cha_dat_t                      dat_out_o,
    input logic                          recall_valid_o,
    input cha_rc_recall_t                recall_o,
    input logic                          recall_take_i,
    input logic                          miss_dat_valid_o,
    input logic                          miss_dat_ready_i,
    input cha_dat_t                      miss_dat_o,
    input logic                          miss_ack_valid_i,
    input logic                          miss_ack_ready_o,
    input logic           [TXN_ID_W-1:0] miss_ack_trk_i,
    input logic                          wb_data_valid_i,
    input logic                          wb_data_ready_o,
    input logic                          abort_o,
    input logic           [CREDIT_W-1:0] credit_count_o,
    input logic                          answer_mine,
    input logic                          answer_rsp_want,
    input logic                          answer_push_ready,
    input logic           [   PTR_W-1:0] queued,
    input logic                          port_open
);

  // Count credits by the region rules, from the port alone
  int credits_held;
  int credits_base;
  cha_epoch_t epoch_q;

  assign credits_base = (epoch_i != epoch_q) ? 0 : credits_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_held <= 0;
      epoch_q <= '0;
    end else begin
      credits_held <= credits_base + int'(credit_i) - int'(req_valid_o);
      epoch_q <= epoch_i;
    end
  end

  a_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_o |-> (credits_base > 0));

  a_req_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_o |-> (req_o.epoch == epoch_i));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(credit_count_o) <= int'(REGION_CREDITS));

  // The port's own count never exceeds the rules' count
  a_credit_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
    (epoch_i == epoch_q) |-> int'(credit_count_o) <= credits_base);

  // Valid and ready toward the home; an abort withdraws what is still presented
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_out_valid_o && !rsp_out_ready_i && !abort_o |=> abort_o || (rsp_out_valid_o && $stable(
      rsp_out_o
  )));

  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_out_valid_o && !dat_out_ready_i && !abort_o |=> abort_o || (dat_out_valid_o && $stable(
      dat_out_o
  )));

  a_abort_withdraws :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_o |=> !rsp_out_valid_o && !dat_out_valid_o);

  // A message carries the epoch of the cycle it is first presented
  a_rsp_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid_o && !$past(
      rsp_out_valid_o && !rsp_out_ready_i
  ) && (epoch_i == epoch_q) |-> (rsp_out_o.epoch == epoch_i));

  a_dat_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) dat_out_valid_o && !$past(
      dat_out_valid_o && !dat_out_ready_i
  ) && (epoch_i == epoch_q) && (dat_out_o.beat == 1'b0) |-> (dat_out_o.epoch == epoch_i));

  // Beats of a line back to back
  // An abort ends the pair, because it withdraws beat 1 even when beat 0 leaves in its cycle.
  logic dat_sent;
  assign dat_sent = dat_out_valid_o && dat_out_ready_i;

  a_beat_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_sent && (dat_out_o.beat == 1'b0) && !abort_o |=>
      dat_out_valid_o && (dat_out_o.beat == 1'b1)
      && (dat_out_o.trk_id == $past(
      dat_out_o.trk_id
  )));

  logic beat1_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_expected_q <= 1'b0;
    end else if (abort_o) begin
      beat1_expected_q <= 1'b0;
    end else if (dat_sent) begin
      beat1_expected_q <= (dat_out_o.beat == 1'b0);
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_sent |-> (dat_out_o.beat == beat1_expected_q));

  a_beat_byte_en :
  assert property (@(posedge clk) disable iff (!rst_n) dat_out_valid_o |-> (dat_out_o.byte_en == '1));

  // Valid and ready from the home
  a_snp_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_valid_i && !snp_ready_o |=> snp_valid_i && $stable(
      snp_i
  ));

  a_dat_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_in_valid_i && !dat_in_ready_o |=> dat_in_valid_i && $stable(
      dat_in_i
  ));

  // Recalls are taken whenever the queue has room
  a_snp_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_open && !snp_ready_o |-> (queued == PTR_W'(RC_RECALL_DEPTH)));

  a_rsp_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_ready_o == port_open);

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |->
    !snp_ready_o && !rsp_in_ready_o && !dat_in_ready_o && !req_valid_o && !rsp_out_valid_o
    && !dat_out_valid_o);

  // The answer buffer has room for every answer
  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) answer_mine |-> answer_push_ready);

  // The recall offer holds until the pipeline takes it
  a_recall_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    recall_valid_o && !recall_take_i |=> abort_o || (recall_valid_o && $stable(
      recall_o
  )));

  a_recall_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    recall_valid_o |-> (recall_o.home == cha_rc_home_t'(HOME)));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) recall_take_i |-> recall_valid_o);

  // Inbound data drains into the miss table
  // An abort empties the FIFO, because its beats belong to the entries the abort ends.
  a_miss_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_dat_valid_o && !miss_dat_ready_i && !abort_o |=> miss_dat_valid_o && $stable(
      miss_dat_o
  ));

  // One answer per recall, in the order the recalls were taken, with the recall's tracker
  localparam int unsigned ORDER_DEPTH = 2 * RING;
  logic [TXN_ID_W-1:0] order_trk_q[ORDER_DEPTH];
  int order_head_q;
  int order_count_q;
  logic answer_sent;
  logic snp_taken;

  assign snp_taken = snp_valid_i && snp_ready_o;
  assign answer_sent = rsp_out_valid_o && rsp_out_ready_i
      && ((rsp_out_o.opcode == RSP_SNP_ACK) || (rsp_out_o.opcode == RSP_SNP_ACK_DATA));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= 0;
      order_count_q <= 0;
    end else if (abort_o) begin
      order_head_q  <= 0;
      order_count_q <= 0;
    end else begin
      if (snp_taken) order_trk_q[(order_head_q+order_count_q)%ORDER_DEPTH] <= snp_i.trk_id;
      if (answer_sent && (order_count_q > 0)) order_head_q <= (order_head_q + 1) % ORDER_DEPTH;
      order_count_q <= order_count_q + int'(snp_taken) - int'(answer_sent && (order_count_q > 0));
    end
  end

  // An answer loaded before an abort may still leave after it
  logic drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (abort_o && rsp_out_valid_o && !rsp_out_ready_i) begin
      drain_q <= 1'b1;
    end else if (rsp_out_valid_o && rsp_out_ready_i) begin
      drain_q <= 1'b0;
    end
  end

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || abort_o || drain_q)
    answer_sent |-> (order_count_q > 0) && (rsp_out_o.trk_id == order_trk_q[order_head_q]));

  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= ORDER_DEPTH);

  // Recall answers go ahead of acknowledges
  a_ack_behind :
  assert property (@(posedge clk) disable iff (!rst_n) miss_ack_ready_o |-> !answer_rsp_want);

  // Reach the cases the port is about
  c_answer_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    answer_sent && (rsp_out_o.opcode == RSP_SNP_ACK_DATA));

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) !snp_ready_o);

  c_wb_data :
  cover property (@(posedge clk) disable iff (!rst_n) wb_data_valid_i && wb_data_ready_o);

  c_ack :
  cover property (@(posedge clk) disable iff (!rst_n) miss_ack_ready_o && (miss_ack_trk_i != '0));

  c_dat_in :
  cover property (@(posedge clk) disable iff (!rst_n) dat_in_valid_i && dat_in_ready_o);

endmodule

bind cha_rc_home_port cha_rc_home_checker #(
    .HOME        (HOME),
    .ANSWER_DEPTH(ANSWER_DEPTH)
) u_cha_rc_home_checker (.*);
