// Snoop engine checker

module cha_snoop_engine_checker
  import cha_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT_W = 3
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               trk_snp_cmd_valid_i,
    input cha_snp_cmd_t                                       trk_snp_cmd_i,
    input logic         [   NUM_PORTS-1:0]                    snp_trk_port_ready_o,
    input logic         [   NUM_PORTS-1:0]                    port_snp_valid_o,
    input logic         [   NUM_PORTS-1:0]                    port_snp_ready_i,
    input cha_snp_t     [   NUM_PORTS-1:0]                    port_snp_o,
    input logic         [NUM_TRACKERS-1:0]                    snp_ing_dat_expect_o,
    input logic         [NUM_TRACKERS-1:0]                    snp_trk_done_o,
    input logic         [NUM_TRACKERS-1:0]                    snp_trk_dirty_o,
    input logic         [NUM_TRACKERS-1:0]                    snp_trk_lost_o,
    input logic         [ NUM_REGIONS-1:0]                    snp_rcm_expire_o,
    input logic         [ NUM_REGIONS-1:0]                    snp_rcm_idle_o,
    input logic                                               snp_err_valid_o,
    input cha_err_rec_t                                       snp_err_o,
    input logic                                               unexpected,
    input cha_ing_rsp_t                                       ing_snp_rsp_q_i,
    input logic         [NUM_TRACKERS-1:0]                    trk_snp_alloc_i,
    input logic                                               cmd_fire,
    input logic         [   NUM_PORTS-1:0]                    port_open,
    input logic         [   NUM_PORTS-1:0]                    port_failed,
    input logic         [NUM_TRACKERS-1:0]                    out_valid_q,
    input cha_port_t    [NUM_TRACKERS-1:0]                    out_port_q,
    input logic         [   NUM_PORTS-1:0][QUEUE_COUNT_W-1:0] queue_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Commands
  a_cmd_port :
  assert property (trk_snp_cmd_valid_i |-> trk_snp_cmd_i.port < cha_port_t'(NUM_PORTS));
  a_cmd_taken :
  assert property (trk_snp_cmd_valid_i |-> cmd_fire);
  a_cmd_ready :
  assert property (cmd_fire |-> snp_trk_port_ready_o[trk_snp_cmd_i.port]);
  a_cmd_one_outstanding :
  assert property (cmd_fire |-> !out_valid_q[trk_snp_cmd_i.trk]);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // Snoop channel handshake, except where a region closes
    a_snoop_held :
    assert property (port_snp_valid_o[port] && !port_snp_ready_i[port]
        ##1 port_open[port] && !port_failed[port]
        |-> port_snp_valid_o[port] && $stable(
        port_snp_o[port]
    ));
    a_closed_idle :
    assert property (!port_open[port] |-> !port_snp_valid_o[port]);
    a_snoop_opcode :
    assert property (port_snp_valid_o[port] |-> port_snp_o[port].opcode
        == ((port == HOST_PORT) ? SNP_INVALIDATE : SNP_RECALL));
    c_snoop_stall :
    cover property (port_snp_valid_o[port] && !port_snp_ready_i[port]);
  end

  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_trk
    // Completion of the outstanding snoop only
    a_done_or_lost :
    assert property (!(snp_trk_done_o[trk] && snp_trk_lost_o[trk]));
    a_dirty_done :
    assert property (snp_trk_dirty_o[trk] |-> snp_trk_done_o[trk]);
    a_done_outstanding :
    assert property (snp_trk_done_o[trk] |-> $past(out_valid_q[trk]));
    a_lost_region :
    assert property (snp_trk_lost_o[trk] |-> $past(
        out_valid_q[trk] && (out_port_q[trk] != cha_port_t'(HOST_PORT))
    ));
    a_expect_outstanding :
    assert property (snp_ing_dat_expect_o[trk] |-> out_valid_q[trk]);
  end

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    a_expire_live :
    assert property (snp_rcm_expire_o[region] |-> !$past(port_failed[region]));
    a_idle_empty :
    assert property (snp_rcm_idle_o[region] |-> queue_count[region] == '0);
    a_idle_quiet :
    assert property (snp_rcm_idle_o[region] |-> !port_snp_valid_o[region]);
    c_expire :
    cover property (snp_rcm_expire_o[region]);
  end

  c_error :
  cover property (snp_err_valid_o);

  // An unexpected answer is logged with the line of the last snoop of the tracker's transaction
  logic      [NUM_TRACKERS-1:0] model_known_q;
  cha_line_t [NUM_TRACKERS-1:0] model_line_q;
  logic      [      ADDR_W-1:0] model_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_known_q <= '0;
    end else begin
      for (int trk = 0; trk < NUM_TRACKERS; trk++) begin
        if (cmd_fire && (trk_snp_cmd_i.trk == cha_trk_t'(trk))) model_known_q[trk] <= 1'b1;
        else if (trk_snp_alloc_i[trk]) model_known_q[trk] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) model_line_q[trk_snp_cmd_i.trk] <= trk_snp_cmd_i.line;
    if (unexpected) begin
      if (cmd_fire && (trk_snp_cmd_i.trk == ing_snp_rsp_q_i.trk)) begin
        model_addr_q <= line_addr(trk_snp_cmd_i.line);
      end else if (model_known_q[ing_snp_rsp_q_i.trk]) begin
        model_addr_q <= line_addr(model_line_q[ing_snp_rsp_q_i.trk]);
      end else begin
        model_addr_q <= '0;
      end
    end
  end

  a_error_record :
  assert property (snp_err_valid_o |->
      (snp_err_o.code == ERR_UNEXP_RSP) && (snp_err_o.addr == model_addr_q));

  c_error_with_line :
  cover property (snp_err_valid_o && (snp_err_o.addr != '0));

endmodule

bind cha_snoop_engine cha_snoop_engine_checker #(
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_snoop_engine_checker (.*);
