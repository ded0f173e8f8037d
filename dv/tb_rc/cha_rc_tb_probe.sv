// Pipeline latency probe

module cha_rc_tb_probe
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pipe_req_valid_i,
    input logic                            pipe_req_ready_i,
    input cha_rc_acc_req_t                 pipe_req_i,
    input logic                            pipe_rsp_valid_i,
    input cha_rc_acc_rsp_t                 pipe_rsp_i,
    input logic           [RC_HOMES-1:0]   home_req_valid_i,
    input cha_req_t       [RC_HOMES-1:0]   home_req_i
);

  // Cycles from a request entering the pipeline to its response entering the crossing, and to
  // the read-own of its line on the home port
  longint unsigned now;
  longint unsigned entered[int unsigned];
  longint unsigned line_entered[cha_line_t];
  int unsigned response_latency_max;
  int unsigned read_own_latency_max;
  int unsigned responses;
  int unsigned read_owns;

  function automatic void clear();
    entered.delete();
    line_entered.delete();
    response_latency_max = 0;
    read_own_latency_max = 0;
    responses = 0;
    read_owns = 0;
  endfunction

  initial clear();

  always @(posedge clk) begin
    now++;
    if (rst_n) begin
      if (pipe_req_valid_i && pipe_req_ready_i) begin
        entered[int'(pipe_req_i.tag)] = now;
        if (!line_entered.exists(rc_addr_line(pipe_req_i.addr)))
          line_entered[rc_addr_line(pipe_req_i.addr)] = now;
      end
      if (pipe_rsp_valid_i && entered.exists(int'(pipe_rsp_i.tag))) begin
        responses++;
        if (now - entered[int'(pipe_rsp_i.tag)] > response_latency_max)
          response_latency_max = int'(now - entered[int'(pipe_rsp_i.tag)]);
        entered.delete(int'(pipe_rsp_i.tag));
      end
      for (int h = 0; h < RC_HOMES; h++)
        if (home_req_valid_i[h] && home_req_i[h].opcode == OP_READ_OWN
            && line_entered.exists(rc_addr_line(home_req_i[h].addr))) begin
          read_owns++;
          if (now - line_entered[rc_addr_line(home_req_i[h].addr)] > read_own_latency_max)
            read_own_latency_max = int'(now - line_entered[rc_addr_line(home_req_i[h].addr)]);
          line_entered.delete(rc_addr_line(home_req_i[h].addr));
        end
    end
  end

endmodule

// The crossing-to-pipeline signals of the top, named as the units' interfaces name them
bind cha_rc_top cha_rc_tb_probe u_cha_rc_tb_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .pipe_req_valid_i(cdc_pipe_req_valid),
    .pipe_req_ready_i(pipe_cdc_req_ready),
    .pipe_req_i      (cdc_pipe_req),
    .pipe_rsp_valid_i(pipe_cdc_rsp_valid),
    .pipe_rsp_i      (pipe_cdc_rsp),
    .home_req_valid_i(home_req_valid_o),
    .home_req_i      (home_req_o)
);
