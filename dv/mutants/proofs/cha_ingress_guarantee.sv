// Ingress with its guarantees to the tracker and region control

module cha_ingress_guarantee
  import cha_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic              [  INSTANCE_W-1:0]      instance_id_i,
    input logic              [   NUM_PORTS-1:0]      port_req_valid_i,
    input cha_req_t          [   NUM_PORTS-1:0]      port_req_i,
    input logic              [   NUM_PORTS-1:0]      port_rsp_valid_i,
    input cha_rsp_t          [   NUM_PORTS-1:0]      port_rsp_i,
    input logic              [   NUM_PORTS-1:0]      port_dat_valid_i,
    input cha_dat_t          [   NUM_PORTS-1:0]      port_dat_i,
    input cha_region_state_e [ NUM_REGIONS-1:0]      rcm_ing_state_i,
    input cha_epoch_t        [ NUM_REGIONS-1:0]      rcm_ing_epoch_i,
    input cha_window_t       [ NUM_REGIONS-1:0][1:0] rcm_ing_window_i,
    input logic              [ NUM_REGIONS-1:0]      rcm_ing_credit_refill_i,
    input logic                                      sf_ing_init_done_i,
    input logic                                      trk_ing_req_ready_c2_i,
    input logic                                      dbuf_ing_wr_ready_q_i,
    input logic              [NUM_TRACKERS-1:0]      trk_ing_dat_expect_i,
    input cha_port_t         [NUM_TRACKERS-1:0]      trk_ing_dat_port_i,
    input logic              [NUM_TRACKERS-1:0]      snp_ing_dat_expect_i,
    input cha_port_t         [NUM_TRACKERS-1:0]      snp_ing_dat_port_i,
    input cha_trk_t                                  trk_ing_alloc_idx_c2_i,
    input logic              [NUM_TRACKERS-1:0]      trk_ing_no_requester_i
);

  logic                                               host_req_ready;
  logic         [  NUM_REGIONS-1:0]                   region_credit;
  logic         [    NUM_PORTS-1:0]                   port_rsp_ready;
  logic         [    NUM_PORTS-1:0]                   port_dat_ready;
  logic         [  NUM_REGIONS-1:0]                   ing_rcm_idle;
  logic         [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] stale_drop;
  logic         [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] isolated_drop;
  logic         [  NUM_REGIONS-1:0]                   credit_drop;
  logic         [  NUM_REGIONS-1:0][    CREDIT_W-1:0] credit_count;
  logic                                               ing_trk_req_valid_c2;
  cha_ing_req_t                                       ing_trk_req_c2;
  logic                                               ing_rsp_valid_q;
  cha_ing_rsp_t                                       ing_rsp_q;
  logic         [        BEATS-1:0]                   ing_dbuf_wr_valid_q;
  cha_dbuf_wr_t [        BEATS-1:0]                   ing_dbuf_wr_q;
  logic         [  NUM_REGIONS-1:0]                   region_held;
  logic         [ NUM_TRACKERS-1:0][    TXN_ID_W-1:0] mem_txn_id;
  logic         [ING_ERR_LANES-1:0]                   err_valid;
  cha_err_rec_t [ING_ERR_LANES-1:0]                   err;

  cha_ingress u_ingress (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .instance_id_i          (instance_id_i),
      .port_req_valid_i       (port_req_valid_i),
      .port_req_i             (port_req_i),
      .host_req_ready_o       (host_req_ready),
      .region_credit_o        (region_credit),
      .port_rsp_valid_i       (port_rsp_valid_i),
      .port_rsp_ready_o       (port_rsp_ready),
      .port_rsp_i             (port_rsp_i),
      .port_dat_valid_i       (port_dat_valid_i),
      .port_dat_ready_o       (port_dat_ready),
      .port_dat_i             (port_dat_i),
      .rcm_ing_state_i        (rcm_ing_state_i),
      .rcm_ing_epoch_i        (rcm_ing_epoch_i),
      .rcm_ing_window_i       (rcm_ing_window_i),
      .rcm_ing_credit_refill_i(rcm_ing_credit_refill_i),
      .sf_ing_init_done_i     (sf_ing_init_done_i),
      .ing_rcm_idle_o         (ing_rcm_idle),
      .ing_region_held_o      (region_held),
      .ing_reg_stale_drop_o   (stale_drop),
      .ing_reg_isolated_drop_o(isolated_drop),
      .ing_reg_credit_drop_o  (credit_drop),
      .ing_reg_credit_count_o (credit_count),
      .ing_trk_req_valid_c2_o (ing_trk_req_valid_c2),
      .ing_trk_req_c2_o       (ing_trk_req_c2),
      .trk_ing_req_ready_c2_i (trk_ing_req_ready_c2_i),
      .ing_rsp_valid_q_o      (ing_rsp_valid_q),
      .ing_rsp_q_o            (ing_rsp_q),
      .ing_dbuf_wr_valid_q_o  (ing_dbuf_wr_valid_q),
      .ing_dbuf_wr_q_o        (ing_dbuf_wr_q),
      .dbuf_ing_wr_ready_q_i  (dbuf_ing_wr_ready_q_i),
      .trk_ing_dat_expect_i   (trk_ing_dat_expect_i),
      .trk_ing_dat_port_i     (trk_ing_dat_port_i),
      .snp_ing_dat_expect_i   (snp_ing_dat_expect_i),
      .snp_ing_dat_port_i     (snp_ing_dat_port_i),
      .trk_ing_alloc_idx_c2_i (trk_ing_alloc_idx_c2_i),
      .trk_ing_no_requester_i (trk_ing_no_requester_i),
      .ing_mem_txn_id_o       (mem_txn_id),
      .ing_err_valid_o        (err_valid),
      .ing_err_o              (err)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The guarantee: a region request in the allocation register keeps its region's idle low
  always_comb begin
    if (started_q && rst_n) begin
      for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
        if (ing_trk_req_valid_c2 && (ing_trk_req_c2.port == cha_port_t'(region))) begin
          assert (!ing_rcm_idle[region]);
        end
      end
    end
  end

  // The guarantee: a request without an error never carries the walk opcode
  always_comb begin
    if (started_q && rst_n && ing_trk_req_valid_c2 && (ing_trk_req_c2.error == ERR_NONE)) begin
      assert (ing_trk_req_c2.opcode != OP_WALK);
    end
  end

endmodule
