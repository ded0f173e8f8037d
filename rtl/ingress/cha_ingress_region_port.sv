// Ingress region request port

module cha_ingress_region_port
  import cha_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 init_done_i,
    input  cha_region_state_e                    state_i,
    input  cha_epoch_t                           epoch_i,
    input  logic                                 credit_refill_i,
    input  logic                                 req_valid_i,
    input  cha_req_t                             req_i,
    output logic                                 req_stale_drop_o,
    output logic                                 req_isolated_drop_o,
    output logic                                 head_valid_o,
    output cha_req_t                             head_o,
    input  logic                                 head_pop_i,
    output logic                                 credit_o,
    input  logic                                 rsp_stale_drop_i,
    input  logic                                 rsp_isolated_drop_i,
    input  logic                                 dat_stale_drop_i,
    input  logic                                 dat_isolated_drop_i,
    output logic              [DROP_COUNT_W-1:0] stale_drop_o,
    output logic              [DROP_COUNT_W-1:0] isolated_drop_o,
    output logic                                 fifo_push_o,
    output logic                                 fifo_overflow_o,
    output logic              [    CREDIT_W-1:0] fifo_count_o
);

  logic gate_open;
  logic region_active;
  logic region_failed;
  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic [CREDIT_W-1:0] credit_owed_q;
  logic [CREDIT_W-1:0] credit_owed_d;
  logic [CREDIT_W:0] credit_owed_sum;

  // Isolation gate and epoch check
  assign region_active = (state_i == REGION_ACTIVE);
  assign region_failed = (state_i == REGION_FAILED);
  assign gate_open = init_done_i && (region_active || (state_i == REGION_QUIESCING));
  assign req_isolated_drop_o = req_valid_i && !gate_open;
  assign req_stale_drop_o = req_valid_i && gate_open && (req_i.epoch != epoch_i);
  assign fifo_push_o = req_valid_i && gate_open && (req_i.epoch == epoch_i);
  assign fifo_overflow_o = fifo_push_o && !fifo_push_ready;

  // Request FIFO, one entry per credit
  // The FIFO is flushed while the region is failed because its own requests get no answers.
  cha_fifo #(
      .T    (cha_req_t),
      .DEPTH(REGION_CREDITS)
  ) u_req_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (region_failed),
      .push_valid_i(fifo_push_o),
      .push_ready_o(fifo_push_ready),
      .push_data_i (req_i),
      .pop_valid_o (fifo_pop_valid),
      .pop_ready_i (head_pop_i),
      .pop_data_o  (head_o),
      .count_o     (fifo_count_o)
  );

  assign head_valid_o = fifo_pop_valid && !region_failed;

  // Credit return
  assign credit_o = init_done_i && region_active && (credit_owed_q != '0);

  always_comb begin
    credit_owed_sum = {1'b0, credit_owed_q} - (CREDIT_W + 1)'(credit_o)
        + (CREDIT_W + 1)'(head_pop_i && region_active);
    if (credit_refill_i) begin
      credit_owed_d = CREDIT_W'(REGION_CREDITS);
    end else if (!region_active) begin
      credit_owed_d = '0;
    end else if (credit_owed_sum > (CREDIT_W + 1)'(REGION_CREDITS)) begin
      credit_owed_d = CREDIT_W'(REGION_CREDITS);
    end else begin
      credit_owed_d = credit_owed_sum[CREDIT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_owed_q <= '0;
    end else begin
      credit_owed_q <= credit_owed_d;
    end
  end

  // Count the drops of this cycle, one per channel
  assign stale_drop_o = DROP_COUNT_W'(req_stale_drop_o) + DROP_COUNT_W'(rsp_stale_drop_i)
      + DROP_COUNT_W'(dat_stale_drop_i);
  assign isolated_drop_o = DROP_COUNT_W'(req_isolated_drop_o) + DROP_COUNT_W'(rsp_isolated_drop_i)
      + DROP_COUNT_W'(dat_isolated_drop_i);

endmodule
