// Region wrapper port driver

module cha_tb_region
  import cha_pkg::*;
  import cha_tb_pkg::*;
#(
    parameter int unsigned REGION = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   req_valid_o,
    output cha_req_t               req_o,
    input  logic                   credit_i,
    input  logic     [EPOCH_W-1:0] epoch_i,
    input  logic                   snp_valid_i,
    output logic                   snp_ready_o,
    input  cha_snp_t               snp_i,
    output logic                   rsp_in_valid_o,
    input  logic                   rsp_in_ready_i,
    output cha_rsp_t               rsp_in_o,
    input  logic                   rsp_out_valid_i,
    output logic                   rsp_out_ready_o,
    input  cha_rsp_t               rsp_out_i,
    output logic                   dat_in_valid_o,
    input  logic                   dat_in_ready_i,
    output cha_dat_t               dat_in_o,
    input  logic                   dat_out_valid_i,
    output logic                   dat_out_ready_o,
    input  cha_dat_t               dat_out_i
);

  logic [EPOCH_W-1:0] epoch_q;
  logic req_valid_reg;
  cha_req_t req_reg;
  bit epoch_request_armed;
  cha_req_t epoch_request;
  logic epoch_request_due;
  longint unsigned epoch_request_cycle;
  int rsp_index;
  int dat_index;
  cha_rsp_t rsp_next;
  cha_dat_t dat_next;
  cha_req_t req_next;
  bit force_request;
  cha_req_t forced_request;
  int unsigned snp_low_run;
  int unsigned rsp_low_run;
  int unsigned dat_low_run;
  int unsigned snp_burst;
  int unsigned rsp_burst;
  int unsigned dat_burst;

  initial begin
    req_valid_reg = 1'b0;
    req_reg = '0;
    epoch_request_armed = 0;
    epoch_request_cycle = 0;
    snp_ready_o = 1'b0;
    rsp_in_valid_o = 1'b0;
    rsp_in_o = '0;
    rsp_out_ready_o = 1'b0;
    dat_in_valid_o = 1'b0;
    dat_in_o = '0;
    dat_out_ready_o = 1'b0;
    epoch_q = '0;
    force_request = 0;
  end

  // Send one request with no credit and the given epoch, for drop tests
  task automatic send_forced(cha_req_t req);
    forced_request = req;
    force_request  = 1;
  endtask

  // Present one request in the first cycle of the next epoch, without a credit
  task automatic send_at_epoch_change(cha_req_t req);
    epoch_request = req;
    epoch_request_armed = 1;
  endtask

  // The armed request follows epoch_i within the cycle, as a region whose valid was
  // registered before it saw the new epoch would present it
  assign epoch_request_due = epoch_request_armed && rst_n && epoch_i != epoch_q;
  assign req_valid_o = req_valid_reg || epoch_request_due;
  assign req_o = epoch_request_due ? epoch_request : req_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      epoch_request_armed = 0;
      snp_ready_o <= 1'b0;
      rsp_in_valid_o <= 1'b0;
      rsp_out_ready_o <= 1'b0;
      dat_in_valid_o <= 1'b0;
      dat_out_ready_o <= 1'b0;
      epoch_q <= '0;
      if (region[REGION] != null) region[REGION].reset();
    end else begin
      if (epoch_request_due) begin
        if (req_valid_reg)
          fail($sformatf("region %0d: two requests in one cycle (testbench)", REGION));
        epoch_request_armed = 0;
        epoch_request_cycle = cycle;
      end

      // Credits: zero on an epoch change, then count this cycle's pulse
      if (epoch_i != epoch_q) region[REGION].credits = 0;
      epoch_q <= epoch_i;
      if (credit_i) begin
        if (region[REGION].credit_debt != 0) region[REGION].credit_debt--;
        else region[REGION].credits++;
        region[REGION].credit_pulses++;
      end
      if (region[REGION].credits > REGION_CREDITS)
        fail($sformatf(
             "region %0d holds %0d credits, more than %0d",
             REGION,
             region[REGION].credits,
             REGION_CREDITS
             ));

      // Take what the home sent
      if (!region[REGION].vanish) begin
        if (snp_valid_i && snp_ready_o) region[REGION].on_snoop(snp_i);
        if (rsp_out_valid_i && rsp_out_ready_o) region[REGION].on_rsp(rsp_out_i);
        if (dat_out_valid_i && dat_out_ready_o) region[REGION].on_dat(dat_out_i);
      end

      // Retire what the home took
      if (rsp_in_valid_o && rsp_in_ready_i) region[REGION].rsp_q.delete(rsp_index);
      if (dat_in_valid_o && dat_in_ready_i) region[REGION].dat_q.delete(dat_index);

      region[REGION].random_step();

      // Send a request only with a credit; every message carries the current epoch
      if (force_request) begin
        req_valid_reg <= 1'b1;
        req_reg <= forced_request;
        force_request = 0;
      end else if (region[REGION].forced_q.size() != 0) begin
        req_valid_reg <= 1'b1;
        req_reg <= region[REGION].forced_q.pop_front();
      end else if (region[REGION].req_q.size() != 0 && (region[REGION].credits != 0 ||
                   region[REGION].credit_fault != 0) && !region[REGION].vanish) begin
        req_next = region[REGION].req_q.pop_front();
        req_next.epoch = epoch_i;
        if (region[REGION].credits != 0) region[REGION].credits--;
        else region[REGION].credit_fault--;
        if (region[REGION].failed) region[REGION].complete(req_next.txn_id);
        req_valid_reg <= 1'b1;
        req_reg <= req_next;
      end else begin
        req_valid_reg <= 1'b0;
      end

      if (!(rsp_in_valid_o && !rsp_in_ready_i)) begin
        rsp_index = region[REGION].vanish ? -1 : region[REGION].pick_rsp();
        rsp_in_valid_o <= rsp_index >= 0;
        if (rsp_index >= 0) begin
          rsp_next = region[REGION].rsp_q[rsp_index].msg;
          if (!region[REGION].rsp_q[rsp_index].raw_epoch) rsp_next.epoch = epoch_i;
          rsp_in_o <= rsp_next;
        end
      end
      if (!(dat_in_valid_o && !dat_in_ready_i)) begin
        dat_index = region[REGION].vanish ? -1 : region[REGION].pick_dat();
        dat_in_valid_o <= dat_index >= 0;
        if (dat_index >= 0) begin
          dat_next = region[REGION].dat_q[dat_index].msg;
          if (!region[REGION].dat_q[dat_index].raw_epoch) dat_next.epoch = epoch_i;
          dat_in_o <= dat_next;
        end
      end

      snp_ready_o <= !region[REGION].vanish && region[REGION].next_ready(
          region[REGION].snp_ready_pct, snp_low_run, snp_burst
      );
      rsp_out_ready_o <= !region[REGION].vanish && region[REGION].next_ready(
          region[REGION].rsp_ready_pct, rsp_low_run, rsp_burst
      );
      dat_out_ready_o <= !region[REGION].vanish && region[REGION].next_ready(
          region[REGION].dat_ready_pct, dat_low_run, dat_burst
      );
    end
  end

endmodule
