// Cartmel-HA home agent

module cha_top
  import cha_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic [INSTANCE_W-1:0]                     instance_id_i,

  // Host port
  input  logic                                      host_req_valid_i,
  output logic                                      host_req_ready_o,
  input  cha_req_t                                  host_req_i,
  output logic                                      host_snp_valid_o,
  input  logic                                      host_snp_ready_i,
  output cha_snp_t                                  host_snp_o,
  input  logic                                      host_rsp_in_valid_i,
  output logic                                      host_rsp_in_ready_o,
  input  cha_rsp_t                                  host_rsp_in_i,
  output logic                                      host_rsp_out_valid_o,
  input  logic                                      host_rsp_out_ready_i,
  output cha_rsp_t                                  host_rsp_out_o,
  input  logic                                      host_dat_in_valid_i,
  output logic                                      host_dat_in_ready_o,
  input  cha_dat_t                                  host_dat_in_i,
  output logic                                      host_dat_out_valid_o,
  input  logic                                      host_dat_out_ready_i,
  output cha_dat_t                                  host_dat_out_o,

  // Region ports
  input  logic     [NUM_REGIONS-1:0]                region_req_valid_i,
  input  cha_req_t [NUM_REGIONS-1:0]                region_req_i,
  output logic     [NUM_REGIONS-1:0]                region_credit_o,
  output logic     [NUM_REGIONS-1:0][EPOCH_W-1:0]   region_epoch_o,
  output logic     [NUM_REGIONS-1:0]                region_snp_valid_o,
  input  logic     [NUM_REGIONS-1:0]                region_snp_ready_i,
  output cha_snp_t [NUM_REGIONS-1:0]                region_snp_o,
  input  logic     [NUM_REGIONS-1:0]                region_rsp_in_valid_i,
  output logic     [NUM_REGIONS-1:0]                region_rsp_in_ready_o,
  input  cha_rsp_t [NUM_REGIONS-1:0]                region_rsp_in_i,
  output logic     [NUM_REGIONS-1:0]                region_rsp_out_valid_o,
  input  logic     [NUM_REGIONS-1:0]                region_rsp_out_ready_i,
  output cha_rsp_t [NUM_REGIONS-1:0]                region_rsp_out_o,
  input  logic     [NUM_REGIONS-1:0]                region_dat_in_valid_i,
  output logic     [NUM_REGIONS-1:0]                region_dat_in_ready_o,
  input  cha_dat_t [NUM_REGIONS-1:0]                region_dat_in_i,
  output logic     [NUM_REGIONS-1:0]                region_dat_out_valid_o,
  input  logic     [NUM_REGIONS-1:0]                region_dat_out_ready_i,
  output cha_dat_t [NUM_REGIONS-1:0]                region_dat_out_o,

  // AXI5 memory manager
  output logic                                      axi_ar_valid_o,
  input  logic                                      axi_ar_ready_i,
  output cha_axi_ax_t                               axi_ar_o,
  input  logic                                      axi_r_valid_i,
  output logic                                      axi_r_ready_o,
  input  cha_axi_r_t                                axi_r_i,
  output logic                                      axi_aw_valid_o,
  input  logic                                      axi_aw_ready_i,
  output cha_axi_ax_t                               axi_aw_o,
  output logic                                      axi_w_valid_o,
  input  logic                                      axi_w_ready_i,
  output cha_axi_w_t                                axi_w_o,
  input  logic                                      axi_b_valid_i,
  output logic                                      axi_b_ready_o,
  input  cha_axi_b_t                                axi_b_i,

  // APB4 registers
  input  logic                                      apb_psel_i,
  input  logic                                      apb_penable_i,
  input  logic                                      apb_pwrite_i,
  input  logic     [APB_ADDR_W-1:0]                 apb_paddr_i,
  input  logic     [APB_DATA_W-1:0]                 apb_pwdata_i,
  input  logic     [APB_DATA_W/8-1:0]               apb_pstrb_i,
  input  logic     [2:0]                            apb_pprot_i,
  output logic     [APB_DATA_W-1:0]                 apb_prdata_o,
  output logic                                      apb_pready_o,
  output logic                                      apb_pslverr_o,
  output logic                                      irq_o
);

  // Port arrays, host last
  logic     [NUM_PORTS-1:0] port_req_valid;
  cha_req_t [NUM_PORTS-1:0] port_req;
  logic     [NUM_PORTS-1:0] port_snp_valid;
  logic     [NUM_PORTS-1:0] port_snp_ready;
  cha_snp_t [NUM_PORTS-1:0] port_snp;
  logic     [NUM_PORTS-1:0] port_rsp_in_valid;
  logic     [NUM_PORTS-1:0] port_rsp_in_ready;
  cha_rsp_t [NUM_PORTS-1:0] port_rsp_in;
  logic     [NUM_PORTS-1:0] port_rsp_out_valid;
  logic     [NUM_PORTS-1:0] port_rsp_out_ready;
  cha_rsp_t [NUM_PORTS-1:0] port_rsp_out;
  logic     [NUM_PORTS-1:0] port_dat_in_valid;
  logic     [NUM_PORTS-1:0] port_dat_in_ready;
  cha_dat_t [NUM_PORTS-1:0] port_dat_in;
  logic     [NUM_PORTS-1:0] port_dat_out_valid;
  logic     [NUM_PORTS-1:0] port_dat_out_ready;
  cha_dat_t [NUM_PORTS-1:0] port_dat_out;

  assign port_req_valid = {host_req_valid_i, region_req_valid_i};
  assign port_req = {host_req_i, region_req_i};
  assign port_snp_ready = {host_snp_ready_i, region_snp_ready_i};
  assign port_rsp_in_valid = {host_rsp_in_valid_i, region_rsp_in_valid_i};
  assign port_rsp_in = {host_rsp_in_i, region_rsp_in_i};
  assign port_rsp_out_ready = {host_rsp_out_ready_i, region_rsp_out_ready_i};
  assign port_dat_in_valid = {host_dat_in_valid_i, region_dat_in_valid_i};
  assign port_dat_in = {host_dat_in_i, region_dat_in_i};
  assign port_dat_out_ready = {host_dat_out_ready_i, region_dat_out_ready_i};

  assign host_snp_valid_o = port_snp_valid[HOST_PORT];
  assign host_snp_o = port_snp[HOST_PORT];
  assign host_rsp_in_ready_o = port_rsp_in_ready[HOST_PORT];
  assign host_rsp_out_valid_o = port_rsp_out_valid[HOST_PORT];
  assign host_rsp_out_o = port_rsp_out[HOST_PORT];
  assign host_dat_in_ready_o = port_dat_in_ready[HOST_PORT];
  assign host_dat_out_valid_o = port_dat_out_valid[HOST_PORT];
  assign host_dat_out_o = port_dat_out[HOST_PORT];
  assign region_snp_valid_o = port_snp_valid[NUM_REGIONS-1:0];
  assign region_snp_o = port_snp[NUM_REGIONS-1:0];
  assign region_rsp_in_ready_o = port_rsp_in_ready[NUM_REGIONS-1:0];
  assign region_rsp_out_valid_o = port_rsp_out_valid[NUM_REGIONS-1:0];
  assign region_rsp_out_o = port_rsp_out[NUM_REGIONS-1:0];
  assign region_dat_in_ready_o = port_dat_in_ready[NUM_REGIONS-1:0];
  assign region_dat_out_valid_o = port_dat_out_valid[NUM_REGIONS-1:0];
  assign region_dat_out_o = port_dat_out[NUM_REGIONS-1:0];

  // Region control
  cha_region_state_e [NUM_REGIONS-1:0]         rcm_state;
  cha_epoch_t        [NUM_REGIONS-1:0]         rcm_epoch;
  cha_window_t       [NUM_REGIONS-1:0][1:0]    rcm_window;
  logic              [NUM_REGIONS-1:0]         rcm_credit_refill;
  logic              [NUM_REGIONS-1:0]         rcm_failed;
  logic              [NUM_REGIONS-1:0]         rcm_fail_pulse;
  logic              [NUM_REGIONS-1:0]         rcm_walk_join;
  logic              [NUM_REGIONS-1:0]         rcm_walk_scrub;
  logic              [NUM_REGIONS-1:0]         rcm_walk_handoff;
  logic              [NUM_REGIONS-1:0]         rcm_reg_quiesce_done;
  logic              [NUM_REGIONS-1:0]         rcm_reg_failed;
  logic              [NUM_REGIONS-1:0]         reg_rcm_quiesce;
  logic              [NUM_REGIONS-1:0]         reg_rcm_enable;
  cha_window_t       [NUM_REGIONS-1:0][1:0]    reg_rcm_window;
  logic              [TIMEOUT_W-1:0]           reg_timeout;
  logic              [WALK_LIMIT_W-1:0]        reg_walk_limit;

  assign region_epoch_o = rcm_epoch;

  // Ingress
  logic              ing_trk_req_valid_c2;
  cha_ing_req_t      ing_trk_req_c2;
  logic              trk_ing_req_ready_c2;
  logic              ing_rsp_valid_q;
  cha_ing_rsp_t      ing_rsp_q;
  logic [BEATS-1:0]  ing_dbuf_wr_valid_q;
  cha_dbuf_wr_t [BEATS-1:0] ing_dbuf_wr_q;
  logic              dbuf_ing_wr_ready_q;
  logic [NUM_REGIONS-1:0] ing_rcm_idle;
  logic [NUM_REGIONS-1:0] ing_region_held;
  logic [NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_stale_drop;
  logic [NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_isolated_drop;
  logic [NUM_REGIONS-1:0]                   ing_reg_credit_drop;
  logic [NUM_REGIONS-1:0][    CREDIT_W-1:0] ing_reg_credit_count;
  logic [NUM_TRACKERS-1:0][TXN_ID_W-1:0]    ing_mem_txn_id;
  logic         [ING_ERR_LANES-1:0] ing_err_valid;
  cha_err_rec_t [ING_ERR_LANES-1:0] ing_err;

  // Tracker
  logic [NUM_TRACKERS-1:0]              trk_ing_dat_expect;
  cha_port_t [NUM_TRACKERS-1:0]         trk_ing_dat_port;
  logic [NUM_TRACKERS-1:0]              trk_dbuf_clear;
  cha_trk_t                             trk_ing_alloc_idx_c2;
  logic [NUM_TRACKERS-1:0]              trk_ing_no_requester;
  logic [NUM_TRACKERS-1:0]              trk_dbuf_poison;
  logic              trk_sf_lkp_valid_c3;
  cha_lookup_t       trk_sf_lkp_c3;
  logic              sf_trk_lkp_ready_c3;
  logic              sf_trk_dec_valid_c6;
  cha_decision_t     sf_trk_dec_c6;
  logic              sf_trk_vic_valid_c6;
  cha_victim_rec_t   sf_trk_vic_c6;
  logic              sf_trk_wake_valid_q;
  cha_trk_t          sf_trk_wake_trk_q;
  logic              trk_sf_vic_free_valid_q;
  cha_victim_t       trk_sf_vic_free_slot_q;
  logic              trk_snp_cmd_valid;
  cha_snp_cmd_t      trk_snp_cmd;
  logic [NUM_PORTS-1:0]                 snp_trk_port_ready;
  logic [NUM_TRACKERS-1:0]              snp_trk_done;
  logic [NUM_TRACKERS-1:0]              snp_trk_dirty;
  logic [NUM_TRACKERS-1:0]              snp_trk_lost;
  logic [NUM_TRACKERS-1:0]              trk_snp_wait_valid;
  cha_region_t [NUM_TRACKERS-1:0]       trk_snp_wait_region;
  logic              trk_mem_rd_valid;
  cha_mem_rd_t       trk_mem_rd;
  logic              mem_trk_rd_ready;
  logic              mem_trk_rd_done_valid;
  cha_mem_rd_done_t  mem_trk_rd_done;
  logic              trk_mem_wr_valid;
  cha_mem_wr_t       trk_mem_wr;
  logic              mem_trk_wr_ready;
  logic              mem_trk_wr_done_valid;
  cha_trk_t          mem_trk_wr_done_slot;
  logic              trk_rsp_cmd_valid;
  cha_rsp_cmd_t      trk_rsp_cmd;
  logic [NUM_PORTS-1:0]                 rsp_trk_port_ready;
  logic [NUM_TRACKERS-1:0]              rsp_trk_dat_sent_q;
  logic [NUM_TRACKERS-1:0]              rsp_trk_datareq_sent_q;
  logic              walk_trk_spawn_valid;
  cha_spawn_t        walk_trk_spawn;
  logic              trk_walk_spawn_ready;
  logic              trk_walk_spawn_done;
  logic [NUM_REGIONS-1:0]               trk_rcm_busy;
  logic              trk_err_valid;
  cha_err_rec_t      trk_err;

  // Snoop filter and walk
  logic              walk_sf_rd_valid;
  cha_set_t          walk_sf_rd_set;
  logic              sf_walk_rd_ready;
  logic              sf_walk_row_valid;
  cha_walk_row_t     sf_walk_row;
  logic              sf_walk_own_valid_c6;
  cha_spawn_t        sf_walk_own_c6;
  logic              sf_walk_contend_c3;
  logic              sf_init_done;
  logic [NUM_REGIONS-1:0]               walk_rcm_done;

  // Snoop engine
  logic [NUM_TRACKERS-1:0]              snp_ing_dat_expect;
  cha_port_t [NUM_TRACKERS-1:0]         snp_ing_dat_port;
  logic [NUM_REGIONS-1:0]               snp_rcm_expire;
  logic [NUM_REGIONS-1:0]               snp_rcm_idle;
  logic [NUM_REGIONS-1:0]               rsp_snp_stall;
  logic              snp_err_valid;
  cha_err_rec_t      snp_err;

  // Region outputs held by the region, timed by the snoop engine
  assign rsp_snp_stall = (port_rsp_out_valid[NUM_REGIONS-1:0] & ~port_rsp_out_ready[NUM_REGIONS-1:0])
                       | (port_dat_out_valid[NUM_REGIONS-1:0] & ~port_dat_out_ready[NUM_REGIONS-1:0]);

  // Data buffer
  logic [BEATS-1:0]  dbuf_in_beat_valid_q;
  cha_trk_t [BEATS-1:0] dbuf_in_beat_slot_q;
  logic              mem_dbuf_wr_valid;
  cha_dbuf_wr_t      mem_dbuf_wr;
  logic              dbuf_mem_wr_ready;
  logic              rsp_dbuf_rd_valid;
  cha_trk_t          rsp_dbuf_rd_slot;
  logic [BEAT_W-1:0] rsp_dbuf_rd_beat;
  logic              dbuf_rsp_rd_ready;
  logic              dbuf_rsp_rd_data_valid;
  cha_dbuf_rd_t      dbuf_rsp_rd_data;
  logic              mem_dbuf_rd_valid;
  cha_trk_t          mem_dbuf_rd_slot;
  logic [BEAT_W-1:0] mem_dbuf_rd_beat;
  logic              dbuf_mem_rd_ready;
  logic              dbuf_mem_rd_data_valid;
  cha_dbuf_rd_t      dbuf_mem_rd_data;

  // Response unit and memory interface
  logic [NUM_REGIONS-1:0]               rsp_rcm_idle;
  logic         [MEM_ERR_LANES-1:0] mem_err_valid;
  cha_err_rec_t [MEM_ERR_LANES-1:0] mem_err;
  logic              mem_reg_error;

  cha_ingress u_ingress (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .instance_id_i           (instance_id_i),
    .port_req_valid_i        (port_req_valid),
    .port_req_i              (port_req),
    .host_req_ready_o        (host_req_ready_o),
    .region_credit_o         (region_credit_o),
    .port_rsp_valid_i        (port_rsp_in_valid),
    .port_rsp_ready_o        (port_rsp_in_ready),
    .port_rsp_i              (port_rsp_in),
    .port_dat_valid_i        (port_dat_in_valid),
    .port_dat_ready_o        (port_dat_in_ready),
    .port_dat_i              (port_dat_in),
    .rcm_ing_state_i         (rcm_state),
    .rcm_ing_epoch_i         (rcm_epoch),
    .rcm_ing_window_i        (rcm_window),
    .rcm_ing_credit_refill_i (rcm_credit_refill),
    .sf_ing_init_done_i      (sf_init_done),
    .ing_rcm_idle_o          (ing_rcm_idle),
    .ing_region_held_o       (ing_region_held),
    .ing_reg_stale_drop_o    (ing_reg_stale_drop),
    .ing_reg_isolated_drop_o (ing_reg_isolated_drop),
    .ing_reg_credit_drop_o   (ing_reg_credit_drop),
    .ing_reg_credit_count_o  (ing_reg_credit_count),
    .ing_trk_req_valid_c2_o  (ing_trk_req_valid_c2),
    .ing_trk_req_c2_o        (ing_trk_req_c2),
    .trk_ing_req_ready_c2_i  (trk_ing_req_ready_c2),
    .ing_rsp_valid_q_o       (ing_rsp_valid_q),
    .ing_rsp_q_o             (ing_rsp_q),
    .ing_dbuf_wr_valid_q_o   (ing_dbuf_wr_valid_q),
    .ing_dbuf_wr_q_o         (ing_dbuf_wr_q),
    .dbuf_ing_wr_ready_q_i   (dbuf_ing_wr_ready_q),
    .trk_ing_dat_expect_i    (trk_ing_dat_expect),
    .trk_ing_dat_port_i      (trk_ing_dat_port),
    .snp_ing_dat_expect_i    (snp_ing_dat_expect),
    .snp_ing_dat_port_i      (snp_ing_dat_port),
    .trk_ing_alloc_idx_c2_i  (trk_ing_alloc_idx_c2),
    .trk_ing_no_requester_i  (trk_ing_no_requester),
    .ing_mem_txn_id_o        (ing_mem_txn_id),
    .ing_err_valid_o         (ing_err_valid),
    .ing_err_o               (ing_err)
  );

  cha_tracker u_tracker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ing_trk_req_valid_c2_i   (ing_trk_req_valid_c2),
    .ing_trk_req_c2_i         (ing_trk_req_c2),
    .trk_ing_req_ready_c2_o   (trk_ing_req_ready_c2),
    .trk_ing_alloc_idx_c2_o   (trk_ing_alloc_idx_c2),
    .trk_ing_no_requester_o   (trk_ing_no_requester),
    .ing_trk_rsp_valid_q_i    (ing_rsp_valid_q),
    .ing_trk_rsp_q_i          (ing_rsp_q),
    .trk_ing_dat_expect_o     (trk_ing_dat_expect),
    .trk_ing_dat_port_o       (trk_ing_dat_port),
    .dbuf_trk_beat_valid_q_i  (dbuf_in_beat_valid_q),
    .dbuf_trk_beat_slot_q_i   (dbuf_in_beat_slot_q),
    .trk_dbuf_clear_o         (trk_dbuf_clear),
    .trk_dbuf_poison_o        (trk_dbuf_poison),
    .trk_sf_lkp_valid_c3_o    (trk_sf_lkp_valid_c3),
    .trk_sf_lkp_c3_o          (trk_sf_lkp_c3),
    .sf_trk_lkp_ready_c3_i    (sf_trk_lkp_ready_c3),
    .sf_trk_dec_valid_c6_i    (sf_trk_dec_valid_c6),
    .sf_trk_dec_c6_i          (sf_trk_dec_c6),
    .sf_trk_vic_valid_c6_i    (sf_trk_vic_valid_c6),
    .sf_trk_vic_c6_i          (sf_trk_vic_c6),
    .sf_trk_wake_valid_q_i    (sf_trk_wake_valid_q),
    .sf_trk_wake_trk_q_i      (sf_trk_wake_trk_q),
    .trk_sf_vic_free_valid_q_o(trk_sf_vic_free_valid_q),
    .trk_sf_vic_free_slot_q_o (trk_sf_vic_free_slot_q),
    .trk_snp_cmd_valid_o      (trk_snp_cmd_valid),
    .trk_snp_cmd_o            (trk_snp_cmd),
    .snp_trk_port_ready_i     (snp_trk_port_ready),
    .snp_trk_done_i           (snp_trk_done),
    .snp_trk_dirty_i          (snp_trk_dirty),
    .snp_trk_lost_i           (snp_trk_lost),
    .ing_trk_held_i           (ing_region_held),
    .trk_snp_wait_valid_o     (trk_snp_wait_valid),
    .trk_snp_wait_region_o    (trk_snp_wait_region),
    .trk_mem_rd_valid_o       (trk_mem_rd_valid),
    .trk_mem_rd_o             (trk_mem_rd),
    .mem_trk_rd_ready_i       (mem_trk_rd_ready),
    .mem_trk_rd_done_valid_i  (mem_trk_rd_done_valid),
    .mem_trk_rd_done_i        (mem_trk_rd_done),
    .trk_mem_wr_valid_o       (trk_mem_wr_valid),
    .trk_mem_wr_o             (trk_mem_wr),
    .mem_trk_wr_ready_i       (mem_trk_wr_ready),
    .mem_trk_wr_done_valid_i  (mem_trk_wr_done_valid),
    .mem_trk_wr_done_slot_i   (mem_trk_wr_done_slot),
    .trk_rsp_cmd_valid_o      (trk_rsp_cmd_valid),
    .trk_rsp_cmd_o            (trk_rsp_cmd),
    .rsp_trk_port_ready_i     (rsp_trk_port_ready),
    .rsp_trk_dat_sent_q_i     (rsp_trk_dat_sent_q),
    .rsp_trk_datareq_sent_q_i (rsp_trk_datareq_sent_q),
    .walk_trk_spawn_valid_i   (walk_trk_spawn_valid),
    .walk_trk_spawn_i         (walk_trk_spawn),
    .trk_walk_spawn_ready_o   (trk_walk_spawn_ready),
    .trk_walk_spawn_done_o    (trk_walk_spawn_done),
    .rcm_trk_failed_i         (rcm_failed),
    .trk_rcm_busy_o           (trk_rcm_busy),
    .trk_err_valid_o          (trk_err_valid),
    .trk_err_o                (trk_err)
  );

  cha_snoop_filter u_snoop_filter (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .trk_sf_lkp_valid_c3_i    (trk_sf_lkp_valid_c3),
    .trk_sf_lkp_c3_i          (trk_sf_lkp_c3),
    .sf_trk_lkp_ready_c3_o    (sf_trk_lkp_ready_c3),
    .walk_sf_rd_valid_i       (walk_sf_rd_valid),
    .walk_sf_rd_set_i         (walk_sf_rd_set),
    .sf_walk_rd_ready_o       (sf_walk_rd_ready),
    .sf_walk_row_valid_o      (sf_walk_row_valid),
    .sf_walk_row_o            (sf_walk_row),
    .sf_walk_own_valid_c6_o   (sf_walk_own_valid_c6),
    .sf_walk_own_c6_o         (sf_walk_own_c6),
    .sf_walk_contend_c3_o     (sf_walk_contend_c3),
    .sf_trk_dec_valid_c6_o    (sf_trk_dec_valid_c6),
    .sf_trk_dec_c6_o          (sf_trk_dec_c6),
    .sf_trk_vic_valid_c6_o    (sf_trk_vic_valid_c6),
    .sf_trk_vic_c6_o          (sf_trk_vic_c6),
    .trk_sf_vic_free_valid_q_i(trk_sf_vic_free_valid_q),
    .trk_sf_vic_free_slot_q_i (trk_sf_vic_free_slot_q),
    .sf_trk_wake_valid_q_o    (sf_trk_wake_valid_q),
    .sf_trk_wake_trk_q_o      (sf_trk_wake_trk_q),
    .rcm_sf_failed_i          (rcm_failed),
    .sf_init_done_o           (sf_init_done)
  );

  cha_snoop_engine u_snoop_engine (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .trk_snp_cmd_valid_i   (trk_snp_cmd_valid),
    .trk_snp_cmd_i         (trk_snp_cmd),
    .snp_trk_port_ready_o  (snp_trk_port_ready),
    .port_snp_valid_o      (port_snp_valid),
    .port_snp_ready_i      (port_snp_ready),
    .port_snp_o            (port_snp),
    .ing_snp_rsp_valid_q_i (ing_rsp_valid_q),
    .ing_snp_rsp_q_i       (ing_rsp_q),
    .dbuf_snp_beat_valid_q_i(dbuf_in_beat_valid_q),
    .dbuf_snp_beat_slot_q_i(dbuf_in_beat_slot_q),
    .snp_ing_dat_expect_o  (snp_ing_dat_expect),
    .snp_ing_dat_port_o    (snp_ing_dat_port),
    .snp_trk_done_o        (snp_trk_done),
    .snp_trk_dirty_o       (snp_trk_dirty),
    .snp_trk_lost_o        (snp_trk_lost),
    .trk_snp_wait_valid_i  (trk_snp_wait_valid),
    .trk_snp_wait_region_i (trk_snp_wait_region),
    .rcm_snp_state_i       (rcm_state),
    .rsp_snp_stall_i       (rsp_snp_stall),
    .reg_snp_timeout_i     (reg_timeout),
    .trk_snp_alloc_i       (trk_dbuf_clear),
    .ing_snp_held_i        (ing_region_held),
    .snp_rcm_expire_o      (snp_rcm_expire),
    .snp_rcm_idle_o        (snp_rcm_idle),
    .snp_err_valid_o       (snp_err_valid),
    .snp_err_o             (snp_err)
  );

  cha_mem_if u_mem_if (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .trk_mem_rd_valid_i      (trk_mem_rd_valid),
    .trk_mem_rd_i            (trk_mem_rd),
    .mem_trk_rd_ready_o      (mem_trk_rd_ready),
    .mem_trk_rd_done_valid_o (mem_trk_rd_done_valid),
    .mem_trk_rd_done_o       (mem_trk_rd_done),
    .trk_mem_wr_valid_i      (trk_mem_wr_valid),
    .trk_mem_wr_i            (trk_mem_wr),
    .mem_trk_wr_ready_o      (mem_trk_wr_ready),
    .mem_trk_wr_done_valid_o (mem_trk_wr_done_valid),
    .mem_trk_wr_done_slot_o  (mem_trk_wr_done_slot),
    .mem_dbuf_wr_valid_o     (mem_dbuf_wr_valid),
    .mem_dbuf_wr_o           (mem_dbuf_wr),
    .dbuf_mem_wr_ready_i     (dbuf_mem_wr_ready),
    .mem_dbuf_rd_valid_o     (mem_dbuf_rd_valid),
    .mem_dbuf_rd_slot_o      (mem_dbuf_rd_slot),
    .mem_dbuf_rd_beat_o      (mem_dbuf_rd_beat),
    .dbuf_mem_rd_ready_i     (dbuf_mem_rd_ready),
    .dbuf_mem_rd_data_valid_i(dbuf_mem_rd_data_valid),
    .dbuf_mem_rd_data_i      (dbuf_mem_rd_data),
    .axi_ar_valid_o          (axi_ar_valid_o),
    .axi_ar_ready_i          (axi_ar_ready_i),
    .axi_ar_o                (axi_ar_o),
    .axi_r_valid_i           (axi_r_valid_i),
    .axi_r_ready_o           (axi_r_ready_o),
    .axi_r_i                 (axi_r_i),
    .axi_aw_valid_o          (axi_aw_valid_o),
    .axi_aw_ready_i          (axi_aw_ready_i),
    .axi_aw_o                (axi_aw_o),
    .axi_w_valid_o           (axi_w_valid_o),
    .axi_w_ready_i           (axi_w_ready_i),
    .axi_w_o                 (axi_w_o),
    .axi_b_valid_i           (axi_b_valid_i),
    .axi_b_ready_o           (axi_b_ready_o),
    .axi_b_i                 (axi_b_i),
    .trk_mem_port_i          (trk_ing_dat_port),
    .ing_mem_txn_id_i        (ing_mem_txn_id),
    .mem_reg_error_o         (mem_reg_error),
    .mem_err_valid_o         (mem_err_valid),
    .mem_err_o               (mem_err)
  );

  cha_data_buffer u_data_buffer (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .trk_dbuf_clear_i        (trk_dbuf_clear),
    .trk_dbuf_poison_i       (trk_dbuf_poison),
    .ing_dbuf_wr_valid_q_i   (ing_dbuf_wr_valid_q),
    .ing_dbuf_wr_q_i         (ing_dbuf_wr_q),
    .dbuf_ing_wr_ready_q_o   (dbuf_ing_wr_ready_q),
    .mem_dbuf_wr_valid_i     (mem_dbuf_wr_valid),
    .mem_dbuf_wr_i           (mem_dbuf_wr),
    .dbuf_mem_wr_ready_o     (dbuf_mem_wr_ready),
    .dbuf_in_beat_valid_q_o  (dbuf_in_beat_valid_q),
    .dbuf_in_beat_slot_q_o   (dbuf_in_beat_slot_q),
    .rsp_dbuf_rd_valid_i     (rsp_dbuf_rd_valid),
    .rsp_dbuf_rd_slot_i      (rsp_dbuf_rd_slot),
    .rsp_dbuf_rd_beat_i      (rsp_dbuf_rd_beat),
    .dbuf_rsp_rd_ready_o     (dbuf_rsp_rd_ready),
    .dbuf_rsp_rd_data_valid_o(dbuf_rsp_rd_data_valid),
    .dbuf_rsp_rd_data_o      (dbuf_rsp_rd_data),
    .mem_dbuf_rd_valid_i     (mem_dbuf_rd_valid),
    .mem_dbuf_rd_slot_i      (mem_dbuf_rd_slot),
    .mem_dbuf_rd_beat_i      (mem_dbuf_rd_beat),
    .dbuf_mem_rd_ready_o     (dbuf_mem_rd_ready),
    .dbuf_mem_rd_data_valid_o(dbuf_mem_rd_data_valid),
    .dbuf_mem_rd_data_o      (dbuf_mem_rd_data)
  );

  cha_response u_response (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .trk_rsp_cmd_valid_i     (trk_rsp_cmd_valid),
    .trk_rsp_cmd_i           (trk_rsp_cmd),
    .rsp_trk_port_ready_o    (rsp_trk_port_ready),
    .rsp_dbuf_rd_valid_o     (rsp_dbuf_rd_valid),
    .rsp_dbuf_rd_slot_o      (rsp_dbuf_rd_slot),
    .rsp_dbuf_rd_beat_o      (rsp_dbuf_rd_beat),
    .dbuf_rsp_rd_ready_i     (dbuf_rsp_rd_ready),
    .dbuf_rsp_rd_data_valid_i(dbuf_rsp_rd_data_valid),
    .dbuf_rsp_rd_data_i      (dbuf_rsp_rd_data),
    .port_rsp_valid_o        (port_rsp_out_valid),
    .port_rsp_ready_i        (port_rsp_out_ready),
    .port_rsp_o              (port_rsp_out),
    .port_dat_valid_o        (port_dat_out_valid),
    .port_dat_ready_i        (port_dat_out_ready),
    .port_dat_o              (port_dat_out),
    .rsp_trk_dat_sent_q_o    (rsp_trk_dat_sent_q),
    .rsp_trk_datareq_sent_q_o(rsp_trk_datareq_sent_q),
    .rcm_rsp_state_i         (rcm_state),
    .rsp_rcm_idle_o          (rsp_rcm_idle)
  );

  cha_region_ctrl u_region_ctrl (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .reg_rcm_quiesce_i       (reg_rcm_quiesce),
    .reg_rcm_enable_i        (reg_rcm_enable),
    .reg_rcm_window_i        (reg_rcm_window),
    .ing_rcm_idle_i          (ing_rcm_idle),
    .trk_rcm_busy_i          (trk_rcm_busy),
    .snp_rcm_idle_i          (snp_rcm_idle),
    .rsp_rcm_idle_i          (rsp_rcm_idle),
    .snp_rcm_expire_i        (snp_rcm_expire),
    .walk_rcm_done_i         (walk_rcm_done),
    .rcm_state_o             (rcm_state),
    .rcm_epoch_o             (rcm_epoch),
    .rcm_window_o            (rcm_window),
    .rcm_credit_refill_o     (rcm_credit_refill),
    .rcm_failed_o            (rcm_failed),
    .rcm_fail_pulse_o        (rcm_fail_pulse),
    .rcm_walk_join_o         (rcm_walk_join),
    .rcm_walk_scrub_o        (rcm_walk_scrub),
    .rcm_walk_handoff_o      (rcm_walk_handoff),
    .rcm_reg_quiesce_done_o  (rcm_reg_quiesce_done),
    .rcm_reg_failed_o        (rcm_reg_failed)
  );

  cha_sf_walk u_sf_walk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .instance_id_i           (instance_id_i),
    .rcm_walk_join_i         (rcm_walk_join),
    .rcm_walk_scrub_i        (rcm_walk_scrub),
    .rcm_walk_handoff_i      (rcm_walk_handoff),
    .reg_walk_limit_i        (reg_walk_limit),
    .walk_sf_rd_valid_o      (walk_sf_rd_valid),
    .walk_sf_rd_set_o        (walk_sf_rd_set),
    .sf_walk_rd_ready_i      (sf_walk_rd_ready),
    .sf_walk_row_valid_i     (sf_walk_row_valid),
    .sf_walk_row_i           (sf_walk_row),
    .sf_walk_own_valid_c6_i  (sf_walk_own_valid_c6),
    .sf_walk_own_c6_i        (sf_walk_own_c6),
    .sf_walk_contend_c3_i    (sf_walk_contend_c3),
    .walk_trk_spawn_valid_o  (walk_trk_spawn_valid),
    .walk_trk_spawn_o        (walk_trk_spawn),
    .trk_walk_spawn_ready_i  (trk_walk_spawn_ready),
    .trk_walk_spawn_done_i   (trk_walk_spawn_done),
    .walk_rcm_done_o         (walk_rcm_done)
  );

  // Error log lanes, with one timeout record per failing region
  logic         [ERR_LANES-1:0] err_valid;
  cha_err_rec_t [ERR_LANES-1:0] err_rec;

  always_comb begin
    err_valid = '0;
    err_rec = '0;
    err_valid[ERR_LANE_INGRESS+:ING_ERR_LANES] = ing_err_valid;
    err_rec[ERR_LANE_INGRESS+:ING_ERR_LANES] = ing_err;
    err_valid[ERR_LANE_TRACKER] = trk_err_valid;
    err_rec[ERR_LANE_TRACKER] = trk_err;
    err_valid[ERR_LANE_SNOOP] = snp_err_valid;
    err_rec[ERR_LANE_SNOOP] = snp_err;
    err_valid[ERR_LANE_MEM+:MEM_ERR_LANES] = mem_err_valid;
    err_rec[ERR_LANE_MEM+:MEM_ERR_LANES] = mem_err;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      err_valid[ERR_LANE_TIMEOUT+region] = rcm_fail_pulse[region];
      err_rec[ERR_LANE_TIMEOUT+region].code = ERR_TIMEOUT;
      err_rec[ERR_LANE_TIMEOUT+region].port = cha_port_t'(region);
    end
  end

  cha_regs u_regs (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_psel_i              (apb_psel_i),
    .apb_penable_i           (apb_penable_i),
    .apb_pwrite_i            (apb_pwrite_i),
    .apb_paddr_i             (apb_paddr_i),
    .apb_pwdata_i            (apb_pwdata_i),
    .apb_pstrb_i             (apb_pstrb_i),
    .apb_pprot_i             (apb_pprot_i),
    .apb_prdata_o            (apb_prdata_o),
    .apb_pready_o            (apb_pready_o),
    .apb_pslverr_o           (apb_pslverr_o),
    .irq_o                   (irq_o),
    .rcm_reg_state_i         (rcm_state),
    .rcm_reg_epoch_i         (rcm_epoch),
    .rcm_reg_quiesce_done_i  (rcm_reg_quiesce_done),
    .rcm_reg_failed_i        (rcm_reg_failed),
    .reg_rcm_quiesce_o       (reg_rcm_quiesce),
    .reg_rcm_enable_o        (reg_rcm_enable),
    .reg_rcm_window_o        (reg_rcm_window),
    .reg_timeout_o           (reg_timeout),
    .reg_walk_limit_o        (reg_walk_limit),
    .ing_reg_stale_drop_i    (ing_reg_stale_drop),
    .ing_reg_isolated_drop_i (ing_reg_isolated_drop),
    .ing_reg_credit_drop_i   (ing_reg_credit_drop),
    .ing_reg_credit_count_i  (ing_reg_credit_count),
    .mem_reg_error_i         (mem_reg_error),
    .err_valid_i             (err_valid),
    .err_rec_i               (err_rec)
  );

endmodule
