// Accelerator port signals

interface cha_rc_acc_if (
    input logic clk,
    input logic rst_n
);
  import cha_rc_pkg::*;

  logic req_valid;
  logic req_ready;
  cha_rc_acc_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  cha_rc_acc_rsp_t rsp;
endinterface
