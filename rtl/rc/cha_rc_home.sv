// Region cache home ports

module cha_rc_home
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Home ports
    output logic                  [RC_HOMES-1:0]               home_req_valid_o,
    output cha_req_t              [RC_HOMES-1:0]               home_req_o,
    input  logic                  [RC_HOMES-1:0]               home_credit_i,
    input  logic                  [RC_HOMES-1:0][ EPOCH_W-1:0] home_epoch_i,
    input  logic                  [RC_HOMES-1:0]               home_snp_valid_i,
    output logic                  [RC_HOMES-1:0]               home_snp_ready_o,
    input  cha_snp_t              [RC_HOMES-1:0]               home_snp_i,
    input  logic                  [RC_HOMES-1:0]               home_rsp_in_valid_i,
    output logic                  [RC_HOMES-1:0]               home_rsp_in_ready_o,
    input  cha_rsp_t              [RC_HOMES-1:0]               home_rsp_in_i,
    output logic                  [RC_HOMES-1:0]               home_rsp_out_valid_o,
    input  logic                  [RC_HOMES-1:0]               home_rsp_out_ready_i,
    output cha_rsp_t              [RC_HOMES-1:0]               home_rsp_out_o,
    input  logic                  [RC_HOMES-1:0]               home_dat_in_valid_i,
    output logic                  [RC_HOMES-1:0]               home_dat_in_ready_o,
    input  cha_dat_t              [RC_HOMES-1:0]               home_dat_in_i,
    output logic                  [RC_HOMES-1:0]               home_dat_out_valid_o,
    input  logic                  [RC_HOMES-1:0]               home_dat_out_ready_i,
    output cha_dat_t              [RC_HOMES-1:0]               home_dat_out_o,
    // Pipeline
    output logic                                               home_pipe_recall_valid_o,
    input  logic                                               pipe_home_recall_ready_i,
    output cha_rc_recall_t                                     home_pipe_recall_o,
    input  logic                                               pipe_home_answer_valid_i,
    input  cha_rc_recall_answer_t                              pipe_home_answer_i,
    // Miss table
    input  logic                  [RC_HOMES-1:0]               miss_home_req_valid_i,
    output logic                  [RC_HOMES-1:0]               home_miss_req_ready_o,
    input  cha_rc_miss_req_t      [RC_HOMES-1:0]               miss_home_req_i,
    output logic                  [RC_HOMES-1:0]               home_tbl_rsp_valid_o,
    output cha_rsp_t              [RC_HOMES-1:0]               home_tbl_rsp_o,
    output logic                  [RC_HOMES-1:0]               home_miss_dat_valid_o,
    input  logic                  [RC_HOMES-1:0]               miss_home_dat_ready_i,
    output cha_dat_t              [RC_HOMES-1:0]               home_miss_dat_o,
    input  logic                  [RC_HOMES-1:0]               miss_home_ack_valid_i,
    output logic                  [RC_HOMES-1:0]               home_miss_ack_ready_o,
    input  logic                  [RC_HOMES-1:0][TXN_ID_W-1:0] miss_home_ack_trk_i,
    // Writeback table
    input  logic                  [RC_HOMES-1:0]               wb_home_req_valid_i,
    output logic                  [RC_HOMES-1:0]               home_wb_req_ready_o,
    input  cha_rc_wb_req_t        [RC_HOMES-1:0]               wb_home_req_i,
    input  logic                  [RC_HOMES-1:0]               wb_home_data_valid_i,
    output logic                  [RC_HOMES-1:0]               home_wb_data_ready_o,
    input  cha_rc_wb_data_t       [RC_HOMES-1:0]               wb_home_data_i,
    // Abort, status and errors
    // Homes with a miss or writeback entry, for the abort record
    input  logic                  [RC_HOMES-1:0]               miss_home_busy_i = '0,
    input  logic                  [RC_HOMES-1:0]               wb_home_busy_i = '0,
    input  logic                  [RC_HOMES-1:0]               regs_home_abort_i,
    output logic                  [RC_HOMES-1:0]               home_abort_o,
    output logic                  [RC_HOMES-1:0]               home_wb_answer_sent_o,
    output logic                  [RC_HOMES-1:0]               home_wb_answer_data_o,
    output logic                  [RC_HOMES-1:0][CREDIT_W-1:0] home_regs_credit_count_o,
    output logic                  [RC_HOMES-1:0]               home_regs_err_valid_o,
    output cha_rc_err_rec_t       [RC_HOMES-1:0]               home_regs_err_rec_o,
    output logic                  [RC_HOMES-1:0]               home_regs_err_lost_o
);

  logic [RC_HOMES-1:0] recall_valid;
  cha_rc_recall_t [RC_HOMES-1:0] recall;
  logic [RC_HOMES-1:0] recall_take;
  // The recall arbiter is read by index
  // verilator lint_off UNUSEDSIGNAL
  logic [RC_HOMES-1:0] pick_gnt;
  // verilator lint_on UNUSEDSIGNAL
  cha_rc_home_t pick_home;
  logic pick_valid;
  logic lock_valid_q;
  cha_rc_home_t lock_home_q;
  logic lock_hold;
  cha_rc_home_t offer_home;

  // One port per home
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_port
    cha_rc_home_port #(
        .HOME(h)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .req_valid_o     (home_req_valid_o[h]),
        .req_o           (home_req_o[h]),
        .credit_i        (home_credit_i[h]),
        .epoch_i         (home_epoch_i[h]),
        .snp_valid_i     (home_snp_valid_i[h]),
        .snp_ready_o     (home_snp_ready_o[h]),
        .snp_i           (home_snp_i[h]),
        .rsp_in_valid_i  (home_rsp_in_valid_i[h]),
        .rsp_in_ready_o  (home_rsp_in_ready_o[h]),
        .rsp_in_i        (home_rsp_in_i[h]),
        .rsp_out_valid_o (home_rsp_out_valid_o[h]),
        .rsp_out_ready_i (home_rsp_out_ready_i[h]),
        .rsp_out_o       (home_rsp_out_o[h]),
        .dat_in_valid_i  (home_dat_in_valid_i[h]),
        .dat_in_ready_o  (home_dat_in_ready_o[h]),
        .dat_in_i        (home_dat_in_i[h]),
        .dat_out_valid_o (home_dat_out_valid_o[h]),
        .dat_out_ready_i (home_dat_out_ready_i[h]),
        .dat_out_o       (home_dat_out_o[h]),
        .recall_valid_o  (recall_valid[h]),
        .recall_o        (recall[h]),
        .recall_take_i   (recall_take[h]),
        .answer_valid_i  (pipe_home_answer_valid_i),
        .answer_i        (pipe_home_answer_i),
        .miss_req_valid_i(miss_home_req_valid_i[h]),
        .miss_req_ready_o(home_miss_req_ready_o[h]),
        .miss_req_i      (miss_home_req_i[h]),
        .tbl_rsp_valid_o (home_tbl_rsp_valid_o[h]),
        .tbl_rsp_o       (home_tbl_rsp_o[h]),
        .miss_dat_valid_o(home_miss_dat_valid_o[h]),
        .miss_dat_ready_i(miss_home_dat_ready_i[h]),
        .miss_dat_o      (home_miss_dat_o[h]),
        .miss_ack_valid_i(miss_home_ack_valid_i[h]),
        .miss_ack_ready_o(home_miss_ack_ready_o[h]),
        .miss_ack_trk_i  (miss_home_ack_trk_i[h]),
        .wb_req_valid_i  (wb_home_req_valid_i[h]),
        .wb_req_ready_o  (home_wb_req_ready_o[h]),
        .wb_req_i        (wb_home_req_i[h]),
        .wb_data_valid_i (wb_home_data_valid_i[h]),
        .wb_data_ready_o (home_wb_data_ready_o[h]),
        .wb_data_i       (wb_home_data_i[h]),
        .tbl_busy_i      (miss_home_busy_i[h] || wb_home_busy_i[h]),
        .regs_abort_i    (regs_home_abort_i[h]),
        .abort_o         (home_abort_o[h]),
        .credit_count_o  (home_regs_credit_count_o[h]),
        .err_valid_o     (home_regs_err_valid_o[h]),
        .err_rec_o       (home_regs_err_rec_o[h]),
        .err_lost_o      (home_regs_err_lost_o[h])
    );
  end

  // Pick one recall across the homes
  // The pick holds while the pipeline has not taken it, so the offer stays stable.
  if (RC_HOMES > 1) begin : g_recall_arb
    cha_rr_arb #(
        .N(RC_HOMES)
    ) u_recall_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (recall_valid),
        .advance_i  (home_pipe_recall_valid_o && pipe_home_recall_ready_i),
        .gnt_o      (pick_gnt),
        .gnt_idx_o  (pick_home),
        .gnt_valid_o(pick_valid)
    );
  end else begin : g_one_home
    assign pick_gnt   = recall_valid;
    assign pick_home  = '0;
    assign pick_valid = recall_valid[0];
  end

  // Report the recall answers that each home takes at its port
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_answer_sent
    logic rsp_sent;

    assign rsp_sent = home_rsp_out_valid_o[h] && home_rsp_out_ready_i[h];
    assign home_wb_answer_sent_o[h] = rsp_sent
        && (home_rsp_out_o[h].opcode inside {RSP_SNP_ACK, RSP_SNP_ACK_DATA});
    assign home_wb_answer_data_o[h] = rsp_sent && (home_rsp_out_o[h].opcode == RSP_SNP_ACK_DATA);
  end

  assign lock_hold = lock_valid_q && recall_valid[lock_home_q];
  assign offer_home = lock_hold ? lock_home_q : pick_home;
  assign home_pipe_recall_valid_o = lock_hold || pick_valid;
  assign home_pipe_recall_o = recall[offer_home];

  always_comb begin
    recall_take = '0;
    recall_take[offer_home] = home_pipe_recall_valid_o && pipe_home_recall_ready_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= 1'b0;
      lock_home_q  <= '0;
    end else begin
      lock_valid_q <= home_pipe_recall_valid_o && !pipe_home_recall_ready_i;
      lock_home_q  <= offer_home;
    end
  end

endmodule
