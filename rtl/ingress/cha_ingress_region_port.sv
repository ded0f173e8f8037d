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
    output logic                                 req_credit_drop_o,
    output logic                                 head_valid_o,
    output cha_req_t                             head_o,
    input  logic                                 head_pop_i,
    output logic                                 credit_o,
    output logic              [    CREDIT_W-1:0] credit_count_o,
    output logic              [    CREDIT_W-1:0] return_owed_o,
    input  logic                                 rsp_stale_drop_i,
    input  logic                                 rsp_isolated_drop_i,
    input  logic                                 dat_stale_drop_i,
    input  logic                                 dat_isolated_drop_i,
    output logic              [DROP_COUNT_W-1:0] stale_drop_o,
    output logic              [DROP_COUNT_W-1:0] isolated_drop_o,
    output logic                                 fifo_push_o,
    output logic              [    CREDIT_W-1:0] fifo_count_o
);

  logic gate_open;
  logic region_active;
  logic region_live;
  logic region_failed;
  logic req_checked;
  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic [CREDIT_W-1:0] credit_count;
  logic [CREDIT_W-1:0] credit_count_q;
  logic credit_count_load;
  logic credit_return;
  logic [CREDIT_W-1:0] refill_owed_q;
  logic [CREDIT_W-1:0] refill_owed_d;
  logic [CREDIT_W-1:0] return_owed_q;
  logic [CREDIT_W-1:0] return_owed_d;

  // Isolation gate and epoch check
  assign region_active = (state_i == REGION_ACTIVE);
  assign region_failed = (state_i == REGION_FAILED);
  assign region_live = region_active || (state_i == REGION_QUIESCING);
  assign gate_open = init_done_i && region_live;
  assign req_isolated_drop_o = req_valid_i && !gate_open;
  assign req_stale_drop_o = req_valid_i && gate_open && (req_i.epoch != epoch_i);
  assign req_checked = req_valid_i && gate_open && (req_i.epoch == epoch_i);

  // Credit check against the count as it stands in this cycle
  // The count is already full in the cycle the enable's epoch appears and already zero in the
  // cycle the region is isolated or fails, so neither waits for the register.
  always_comb begin
    if (!region_live) begin
      credit_count = '0;
    end else if (credit_refill_i) begin
      credit_count = CREDIT_W'(REGION_CREDITS);
    end else begin
      credit_count = credit_count_q;
    end
  end

  assign fifo_push_o = req_checked && (credit_count != '0) && fifo_push_ready;
  assign req_credit_drop_o = req_checked && !fifo_push_o;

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

  // Credit return, the enable's pulses first
  // Only pulses for requests that left the FIFO add to the count, because the enable loaded it
  // full. Pulses still owed when the region leaves the active state are never sent.
  assign credit_o = init_done_i && region_active
      && ((refill_owed_q != '0) || (return_owed_q != '0));
  assign credit_return = credit_o && (refill_owed_q == '0);

  always_comb begin
    if (credit_refill_i) begin
      refill_owed_d = CREDIT_W'(REGION_CREDITS);
      return_owed_d = '0;
    end else if (!region_active) begin
      refill_owed_d = '0;
      return_owed_d = '0;
    end else begin
      refill_owed_d = refill_owed_q - CREDIT_W'(credit_o && !credit_return);
      return_owed_d = return_owed_q + CREDIT_W'(head_pop_i) - CREDIT_W'(credit_return);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_owed_q <= '0;
      return_owed_q <= '0;
    end else begin
      refill_owed_q <= refill_owed_d;
      return_owed_q <= return_owed_d;
    end
  end

  // Count the credits the region holds
  assign credit_count_load = credit_refill_i || !region_live || fifo_push_o || credit_return;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
    end else if (credit_count_load) begin
      credit_count_q <= credit_count - CREDIT_W'(fifo_push_o) + CREDIT_W'(credit_return);
    end
  end

  assign credit_count_o = credit_count;
  assign return_owed_o = return_owed_q;

  // Count the drops of this cycle, one per channel
  assign stale_drop_o = DROP_COUNT_W'(req_stale_drop_o) + DROP_COUNT_W'(rsp_stale_drop_i)
      + DROP_COUNT_W'(dat_stale_drop_i);
  assign isolated_drop_o = DROP_COUNT_W'(req_isolated_drop_o) + DROP_COUNT_W'(rsp_isolated_drop_i)
      + DROP_COUNT_W'(dat_isolated_drop_i);

endmodule
