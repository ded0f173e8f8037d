// Host port driver

module cha_tb_host
  import cha_pkg::*;
  import cha_tb_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output cha_req_t req_o,
    input  logic     snp_valid_i,
    output logic     snp_ready_o,
    input  cha_snp_t snp_i,
    output logic     rsp_in_valid_o,
    input  logic     rsp_in_ready_i,
    output cha_rsp_t rsp_in_o,
    input  logic     rsp_out_valid_i,
    output logic     rsp_out_ready_o,
    input  cha_rsp_t rsp_out_i,
    output logic     dat_in_valid_o,
    input  logic     dat_in_ready_i,
    output cha_dat_t dat_in_o,
    input  logic     dat_out_valid_i,
    output logic     dat_out_ready_o,
    input  cha_dat_t dat_out_i
);

  int rsp_index;
  int dat_index;
  int unsigned snp_low_run;
  int unsigned rsp_low_run;
  int unsigned dat_low_run;
  int unsigned snp_burst;
  int unsigned rsp_burst;
  int unsigned dat_burst;

  initial begin
    req_valid_o = 1'b0;
    req_o = '0;
    snp_ready_o = 1'b0;
    rsp_in_valid_o = 1'b0;
    rsp_in_o = '0;
    rsp_out_ready_o = 1'b0;
    dat_in_valid_o = 1'b0;
    dat_in_o = '0;
    dat_out_ready_o = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_o <= 1'b0;
      snp_ready_o <= 1'b0;
      rsp_in_valid_o <= 1'b0;
      rsp_out_ready_o <= 1'b0;
      dat_in_valid_o <= 1'b0;
      dat_out_ready_o <= 1'b0;
      if (host != null && host.keep_through_reset && host.req_q.size() != 0) begin
        req_valid_o <= 1'b1;
        req_o <= host.req_q[0];
      end else if (host != null) host.reset();
    end else begin
      // Take what the home sent
      if (snp_valid_i && snp_ready_o) host.on_snoop(snp_i);
      if (rsp_out_valid_i && rsp_out_ready_o) host.on_rsp(rsp_out_i);
      if (dat_out_valid_i && dat_out_ready_o) host.on_dat(dat_out_i);

      // Retire what the home took
      if (req_valid_o && req_ready_i) void'(host.req_q.pop_front());
      if (rsp_in_valid_o && rsp_in_ready_i) host.rsp_q.delete(rsp_index);
      if (dat_in_valid_o && dat_in_ready_i) host.dat_q.delete(dat_index);

      host.random_step();

      // Present the next request; a request once valid stays until taken
      req_valid_o <= host.req_q.size() != 0;
      if (host.req_q.size() != 0) req_o <= host.req_q[0];

      // Keep a presented answer in place, otherwise pick the next one due
      if (!(rsp_in_valid_o && !rsp_in_ready_i)) begin
        rsp_index = host.pick_rsp();
        rsp_in_valid_o <= rsp_index >= 0;
        if (rsp_index >= 0) rsp_in_o <= host.rsp_q[rsp_index].msg;
      end
      if (!(dat_in_valid_o && !dat_in_ready_i)) begin
        dat_index = host.pick_dat();
        dat_in_valid_o <= dat_index >= 0;
        if (dat_index >= 0) dat_in_o <= host.dat_q[dat_index].msg;
      end

      // Random backpressure on every channel the host receives
      snp_ready_o <= host.next_ready(host.snp_ready_pct, snp_low_run, snp_burst);
      rsp_out_ready_o <= host.next_ready(host.rsp_ready_pct, rsp_low_run, rsp_burst);
      dat_out_ready_o <= host.next_ready(host.dat_ready_pct, dat_low_run, dat_burst);
    end
  end

endmodule
