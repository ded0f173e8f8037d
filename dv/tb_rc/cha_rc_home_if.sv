// One home port's signals, named as at the cache

interface cha_rc_home_if (
    input logic clk,
    input logic rst_n
);
  import cha_pkg::*;

  logic req_valid;
  cha_req_t req;
  logic credit;
  logic [EPOCH_W-1:0] epoch;
  logic snp_valid;
  logic snp_ready;
  cha_snp_t snp;
  logic rsp_in_valid;
  logic rsp_in_ready;
  cha_rsp_t rsp_in;
  logic rsp_out_valid;
  logic rsp_out_ready;
  cha_rsp_t rsp_out;
  logic dat_in_valid;
  logic dat_in_ready;
  cha_dat_t dat_in;
  logic dat_out_valid;
  logic dat_out_ready;
  cha_dat_t dat_out;
endinterface
