// Region cache

module cha_rc_top
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fab_clk,
    input logic fab_rst_n,

    // Accelerator port, fabric clock
    input  logic            acc_req_valid_i,
    output logic            acc_req_ready_o,
    input  cha_rc_acc_req_t acc_req_i,
    output logic            acc_rsp_valid_o,
    input  logic            acc_rsp_ready_i,
    output cha_rc_acc_rsp_t acc_rsp_o,

    // Home ports: the region side of each home's region port
    output logic     [RC_HOMES-1:0]              home_req_valid_o,
    output cha_req_t [RC_HOMES-1:0]              home_req_o,
    input  logic     [RC_HOMES-1:0]              home_credit_i,
    input  logic     [RC_HOMES-1:0][EPOCH_W-1:0] home_epoch_i,
    input  logic     [RC_HOMES-1:0]              home_snp_valid_i,
    output logic     [RC_HOMES-1:0]              home_snp_ready_o,
    input  cha_snp_t [RC_HOMES-1:0]              home_snp_i,
    input  logic     [RC_HOMES-1:0]              home_rsp_in_valid_i,
    output logic     [RC_HOMES-1:0]              home_rsp_in_ready_o,
    input  cha_rsp_t [RC_HOMES-1:0]              home_rsp_in_i,
    output logic     [RC_HOMES-1:0]              home_rsp_out_valid_o,
    input  logic     [RC_HOMES-1:0]              home_rsp_out_ready_i,
    output cha_rsp_t [RC_HOMES-1:0]              home_rsp_out_o,
    input  logic     [RC_HOMES-1:0]              home_dat_in_valid_i,
    output logic     [RC_HOMES-1:0]              home_dat_in_ready_o,
    input  cha_dat_t [RC_HOMES-1:0]              home_dat_in_i,
    output logic     [RC_HOMES-1:0]              home_dat_out_valid_o,
    input  logic     [RC_HOMES-1:0]              home_dat_out_ready_i,
    output cha_dat_t [RC_HOMES-1:0]              home_dat_out_o,

    // APB4 registers, home clock
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [  APB_DATA_W-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o
);

  // Crossing and pipeline
  logic                                                     cdc_pipe_req_valid;
  logic                                                     pipe_cdc_req_ready;
  cha_rc_acc_req_t                                          cdc_pipe_req;
  logic                                                     pipe_cdc_rsp_valid;
  cha_rc_acc_rsp_t                                          pipe_cdc_rsp;

  // Recalls
  logic                                                     home_pipe_recall_valid;
  logic                                                     pipe_home_recall_ready;
  cha_rc_recall_t                                           home_pipe_recall;
  logic                                                     pipe_home_answer_valid;
  cha_rc_recall_answer_t                                    pipe_home_answer;

  // Miss table and home ports
  logic                  [    RC_HOMES-1:0]                 miss_home_req_valid;
  logic                  [    RC_HOMES-1:0]                 home_miss_req_ready;
  cha_rc_miss_req_t      [    RC_HOMES-1:0]                 miss_home_req;
  logic                  [    RC_HOMES-1:0]                 home_tbl_rsp_valid;
  cha_rsp_t              [    RC_HOMES-1:0]                 home_tbl_rsp;
  logic                  [    RC_HOMES-1:0]                 home_miss_dat_valid;
  logic                  [    RC_HOMES-1:0]                 miss_home_dat_ready;
  cha_dat_t              [    RC_HOMES-1:0]                 home_miss_dat;
  logic                  [    RC_HOMES-1:0]                 miss_home_ack_valid;
  logic                  [    RC_HOMES-1:0]                 home_miss_ack_ready;
  logic                  [    RC_HOMES-1:0][  TXN_ID_W-1:0] miss_home_ack_trk;
  logic                  [    RC_HOMES-1:0]                 miss_home_busy;

  // Writeback table and home ports
  logic                  [    RC_HOMES-1:0]                 wb_home_req_valid;
  logic                  [    RC_HOMES-1:0]                 home_wb_req_ready;
  cha_rc_wb_req_t        [    RC_HOMES-1:0]                 wb_home_req;
  logic                  [    RC_HOMES-1:0]                 wb_home_data_valid;
  logic                  [    RC_HOMES-1:0]                 home_wb_data_ready;
  cha_rc_wb_data_t       [    RC_HOMES-1:0]                 wb_home_data;

  // Pipeline and writeback table
  logic                                                     wb_pipe_reserve_ok;
  logic                                                     pipe_wb_reserve;
  // The release count carries every release, and the pipeline's release flag only repeats it
  // verilator lint_off UNUSEDSIGNAL
  logic                                                     pipe_wb_release;
  // verilator lint_on UNUSEDSIGNAL
  logic                  [     RC_MISS_W:0]                 pipe_wb_release_count;
  cha_line_t                                                pipe_wb_lookup_line;
  logic                                                     wb_pipe_lookup_hit;
  cha_rc_wb_idx_t                                           wb_pipe_lookup_entry;
  logic                                                     wb_pipe_lookup_writeback;
  logic                                                     wb_miss_free_valid;
  cha_rc_wb_idx_t                                           wb_miss_free_entry;
  logic                                                     pipe_wb_victim_valid;
  cha_rc_victim_t                                           pipe_wb_victim;
  logic                                                     pipe_wb_recall_valid;
  cha_rc_wb_idx_t                                           pipe_wb_recall_entry;
  cha_rc_line_data_t                                        wb_pipe_recall_data;

  // Aborts
  logic                  [    RC_HOMES-1:0]                 home_abort;
  logic                  [    RC_HOMES-1:0]                 pipe_regs_abort_busy;
  logic                  [    RC_HOMES-1:0]                 regs_home_abort;

  // Registers, timeouts, errors and events
  logic                                                     regs_cdc_fab_enable;
  logic                                                     cdc_regs_port_ready;
  logic                                                     cdc_regs_reset_hold;
  logic                                                     cdc_regs_fab_in_reset;
  logic                  [   RC_REQS_W-1:0]                 cdc_regs_reqs;
  logic                                                     regs_all_timeout_tick;
  logic                  [    RC_HOMES-1:0][RC_LINES_W-1:0] pipe_regs_lines_valid;
  cha_rc_events_t                                           pipe_regs_events;
  cha_rc_events_t                                           wb_regs_events;
  logic                  [    RC_HOMES-1:0]                 home_wb_answer_sent;
  logic                  [    RC_HOMES-1:0]                 home_wb_answer_data;
  logic                  [    RC_HOMES-1:0]                 home_regs_err_valid;
  cha_rc_err_rec_t       [    RC_HOMES-1:0]                 home_regs_err_rec;
  logic                  [    RC_HOMES-1:0]                 home_regs_err_lost;
  logic                  [    RC_HOMES-1:0]                 miss_regs_err_valid;
  cha_rc_err_rec_t       [    RC_HOMES-1:0]                 miss_regs_err_rec;
  logic                  [    RC_HOMES-1:0]                 wb_home_busy;
  logic                  [    RC_HOMES-1:0]                 wb_regs_err_valid;
  cha_rc_err_rec_t       [    RC_HOMES-1:0]                 wb_regs_err_rec;
  logic                                                     pipe_regs_err_valid;
  cha_rc_err_rec_t                                          pipe_regs_err_rec;
  logic                  [RC_ERR_LANES-1:0]                 err_valid;
  cha_rc_err_rec_t       [RC_ERR_LANES-1:0]                 err_rec;
  // The home ports count credits for their checkers, and no register shows the count
  // verilator lint_off UNUSEDSIGNAL
  logic                  [    RC_HOMES-1:0][  CREDIT_W-1:0] home_regs_credit_count;
  // verilator lint_on UNUSEDSIGNAL

  // Fabric crossing
  cha_rc_cdc u_cdc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fab_clk                (fab_clk),
      .fab_rst_n              (fab_rst_n),
      .acc_req_valid_i        (acc_req_valid_i),
      .acc_req_ready_o        (acc_req_ready_o),
      .acc_req_i              (acc_req_i),
      .acc_rsp_valid_o        (acc_rsp_valid_o),
      .acc_rsp_ready_i        (acc_rsp_ready_i),
      .acc_rsp_o              (acc_rsp_o),
      .cdc_pipe_req_valid_o   (cdc_pipe_req_valid),
      .pipe_cdc_req_ready_i   (pipe_cdc_req_ready),
      .cdc_pipe_req_o         (cdc_pipe_req),
      .pipe_cdc_rsp_valid_i   (pipe_cdc_rsp_valid),
      .pipe_cdc_rsp_i         (pipe_cdc_rsp),
      .regs_cdc_fab_enable_i  (regs_cdc_fab_enable),
      .cdc_regs_port_ready_o  (cdc_regs_port_ready),
      .cdc_regs_reset_hold_o  (cdc_regs_reset_hold),
      .cdc_regs_fab_in_reset_o(cdc_regs_fab_in_reset),
      .cdc_regs_reqs_o        (cdc_regs_reqs)
  );

  // Pipeline with the arrays and the miss table
  cha_rc_pipe u_pipe (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cdc_pipe_req_valid_i      (cdc_pipe_req_valid),
      .pipe_cdc_req_ready_o      (pipe_cdc_req_ready),
      .cdc_pipe_req_i            (cdc_pipe_req),
      .pipe_cdc_rsp_valid_o      (pipe_cdc_rsp_valid),
      .pipe_cdc_rsp_o            (pipe_cdc_rsp),
      .home_pipe_recall_valid_i  (home_pipe_recall_valid),
      .pipe_home_recall_ready_o  (pipe_home_recall_ready),
      .home_pipe_recall_i        (home_pipe_recall),
      .pipe_home_answer_valid_o  (pipe_home_answer_valid),
      .pipe_home_answer_o        (pipe_home_answer),
      .miss_home_req_valid_o     (miss_home_req_valid),
      .home_miss_req_ready_i     (home_miss_req_ready),
      .miss_home_req_o           (miss_home_req),
      .home_tbl_rsp_valid_i      (home_tbl_rsp_valid),
      .home_tbl_rsp_i            (home_tbl_rsp),
      .home_miss_dat_valid_i     (home_miss_dat_valid),
      .miss_home_dat_ready_o     (miss_home_dat_ready),
      .home_miss_dat_i           (home_miss_dat),
      .miss_home_ack_valid_o     (miss_home_ack_valid),
      .home_miss_ack_ready_i     (home_miss_ack_ready),
      .miss_home_ack_trk_o       (miss_home_ack_trk),
      .miss_home_busy_o          (miss_home_busy),
      .wb_pipe_reserve_ok_i      (wb_pipe_reserve_ok),
      .pipe_wb_reserve_o         (pipe_wb_reserve),
      .pipe_wb_release_o         (pipe_wb_release),
      .pipe_wb_release_count_o   (pipe_wb_release_count),
      .pipe_wb_lookup_line_o     (pipe_wb_lookup_line),
      .wb_pipe_lookup_hit_i      (wb_pipe_lookup_hit),
      .wb_pipe_lookup_entry_i    (wb_pipe_lookup_entry),
      .wb_pipe_lookup_writeback_i(wb_pipe_lookup_writeback),
      .wb_miss_free_valid_i      (wb_miss_free_valid),
      .wb_miss_free_entry_i      (wb_miss_free_entry),
      .pipe_wb_victim_valid_o    (pipe_wb_victim_valid),
      .pipe_wb_victim_o          (pipe_wb_victim),
      .pipe_wb_recall_valid_o    (pipe_wb_recall_valid),
      .pipe_wb_recall_entry_o    (pipe_wb_recall_entry),
      .wb_pipe_recall_data_i     (wb_pipe_recall_data),
      .home_abort_i              (home_abort),
      .pipe_regs_abort_busy_o    (pipe_regs_abort_busy),
      .regs_all_timeout_tick_i   (regs_all_timeout_tick),
      .miss_regs_err_valid_o     (miss_regs_err_valid),
      .miss_regs_err_rec_o       (miss_regs_err_rec),
      .pipe_regs_err_valid_o     (pipe_regs_err_valid),
      .pipe_regs_err_rec_o       (pipe_regs_err_rec),
      .pipe_regs_events_o        (pipe_regs_events),
      .pipe_regs_lines_valid_o   (pipe_regs_lines_valid)
  );

  // Writeback table
  cha_rc_wb u_wb (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .wb_pipe_reserve_ok_o      (wb_pipe_reserve_ok),
      .pipe_wb_reserve_i         (pipe_wb_reserve),
      .pipe_wb_release_i         (1'b0),
      .pipe_wb_release_count_i   (pipe_wb_release_count),
      .pipe_wb_lookup_line_i     (pipe_wb_lookup_line),
      .wb_pipe_lookup_hit_o      (wb_pipe_lookup_hit),
      .wb_pipe_lookup_entry_o    (wb_pipe_lookup_entry),
      .wb_pipe_lookup_writeback_o(wb_pipe_lookup_writeback),
      .wb_miss_free_valid_o      (wb_miss_free_valid),
      .wb_miss_free_entry_o      (wb_miss_free_entry),
      .pipe_wb_victim_valid_i    (pipe_wb_victim_valid),
      .pipe_wb_victim_i          (pipe_wb_victim),
      .pipe_wb_recall_valid_i    (pipe_wb_recall_valid),
      .pipe_wb_recall_entry_i    (pipe_wb_recall_entry),
      .wb_pipe_recall_data_o     (wb_pipe_recall_data),
      .wb_home_req_valid_o       (wb_home_req_valid),
      .home_wb_req_ready_i       (home_wb_req_ready),
      .wb_home_req_o             (wb_home_req),
      .wb_home_data_valid_o      (wb_home_data_valid),
      .home_wb_data_ready_i      (home_wb_data_ready),
      .wb_home_data_o            (wb_home_data),
      .home_tbl_rsp_valid_i      (home_tbl_rsp_valid),
      .home_tbl_rsp_i            (home_tbl_rsp),
      .home_abort_i              (home_abort),
      .home_wb_answer_sent_i     (home_wb_answer_sent),
      .home_wb_answer_data_i     (home_wb_answer_data),
      .regs_all_timeout_tick_i   (regs_all_timeout_tick),
      .wb_home_busy_o            (wb_home_busy),
      .wb_regs_err_valid_o       (wb_regs_err_valid),
      .wb_regs_err_rec_o         (wb_regs_err_rec),
      .wb_regs_events_o          (wb_regs_events)
  );

  // Home ports
  cha_rc_home u_home (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .home_req_valid_o        (home_req_valid_o),
      .home_req_o              (home_req_o),
      .home_credit_i           (home_credit_i),
      .home_epoch_i            (home_epoch_i),
      .home_snp_valid_i        (home_snp_valid_i),
      .home_snp_ready_o        (home_snp_ready_o),
      .home_snp_i              (home_snp_i),
      .home_rsp_in_valid_i     (home_rsp_in_valid_i),
      .home_rsp_in_ready_o     (home_rsp_in_ready_o),
      .home_rsp_in_i           (home_rsp_in_i),
      .home_rsp_out_valid_o    (home_rsp_out_valid_o),
      .home_rsp_out_ready_i    (home_rsp_out_ready_i),
      .home_rsp_out_o          (home_rsp_out_o),
      .home_dat_in_valid_i     (home_dat_in_valid_i),
      .home_dat_in_ready_o     (home_dat_in_ready_o),
      .home_dat_in_i           (home_dat_in_i),
      .home_dat_out_valid_o    (home_dat_out_valid_o),
      .home_dat_out_ready_i    (home_dat_out_ready_i),
      .home_dat_out_o          (home_dat_out_o),
      .home_pipe_recall_valid_o(home_pipe_recall_valid),
      .pipe_home_recall_ready_i(pipe_home_recall_ready),
      .home_pipe_recall_o      (home_pipe_recall),
      .pipe_home_answer_valid_i(pipe_home_answer_valid),
      .pipe_home_answer_i      (pipe_home_answer),
      .miss_home_req_valid_i   (miss_home_req_valid),
      .home_miss_req_ready_o   (home_miss_req_ready),
      .miss_home_req_i         (miss_home_req),
      .home_tbl_rsp_valid_o    (home_tbl_rsp_valid),
      .home_tbl_rsp_o          (home_tbl_rsp),
      .home_miss_dat_valid_o   (home_miss_dat_valid),
      .miss_home_dat_ready_i   (miss_home_dat_ready),
      .home_miss_dat_o         (home_miss_dat),
      .miss_home_ack_valid_i   (miss_home_ack_valid),
      .home_miss_ack_ready_o   (home_miss_ack_ready),
      .miss_home_ack_trk_i     (miss_home_ack_trk),
      .wb_home_req_valid_i     (wb_home_req_valid),
      .home_wb_req_ready_o     (home_wb_req_ready),
      .wb_home_req_i           (wb_home_req),
      .wb_home_data_valid_i    (wb_home_data_valid),
      .home_wb_data_ready_o    (home_wb_data_ready),
      .wb_home_data_i          (wb_home_data),
      .miss_home_busy_i        (miss_home_busy),
      .wb_home_busy_i          (wb_home_busy),
      .regs_home_abort_i       (regs_home_abort),
      .home_abort_o            (home_abort),
      .home_wb_answer_sent_o   (home_wb_answer_sent),
      .home_wb_answer_data_o   (home_wb_answer_data),
      .home_regs_credit_count_o(home_regs_credit_count),
      .home_regs_err_valid_o   (home_regs_err_valid),
      .home_regs_err_rec_o     (home_regs_err_rec),
      .home_regs_err_lost_o    (home_regs_err_lost)
  );

  // Error lanes in log order: home ports, miss table, writeback table, pipeline
  assign err_valid = {
    pipe_regs_err_valid, wb_regs_err_valid, miss_regs_err_valid, home_regs_err_valid
  };
  assign err_rec = {pipe_regs_err_rec, wb_regs_err_rec, miss_regs_err_rec, home_regs_err_rec};

  // Registers
  cha_rc_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel_i             (apb_psel_i),
      .apb_penable_i          (apb_penable_i),
      .apb_pwrite_i           (apb_pwrite_i),
      .apb_paddr_i            (apb_paddr_i),
      .apb_pwdata_i           (apb_pwdata_i),
      .apb_pstrb_i            (apb_pstrb_i),
      .apb_pprot_i            (apb_pprot_i),
      .apb_prdata_o           (apb_prdata_o),
      .apb_pready_o           (apb_pready_o),
      .apb_pslverr_o          (apb_pslverr_o),
      .irq_o                  (irq_o),
      .regs_cdc_fab_enable_o  (regs_cdc_fab_enable),
      .cdc_regs_port_ready_i  (cdc_regs_port_ready),
      .cdc_regs_reset_hold_i  (cdc_regs_reset_hold),
      .cdc_regs_fab_in_reset_i(cdc_regs_fab_in_reset),
      .cdc_regs_reqs_i        (cdc_regs_reqs),
      .regs_all_timeout_tick_o(regs_all_timeout_tick),
      .regs_home_abort_o      (regs_home_abort),
      .home_abort_i           (home_abort),
      .pipe_regs_abort_busy_i (pipe_regs_abort_busy),
      .home_regs_epoch_i      (home_epoch_i),
      .pipe_regs_lines_valid_i(pipe_regs_lines_valid),
      .pipe_regs_events_i     (pipe_regs_events),
      .wb_regs_events_i       (wb_regs_events),
      .err_valid_i            (err_valid),
      .err_rec_i              (err_rec),
      .home_regs_err_lost_i   (home_regs_err_lost)
  );

endmodule
