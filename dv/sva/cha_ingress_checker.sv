// Ingress checker

module cha_ingress_checker
  import cha_pkg::*;
(
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic              [   INSTANCE_W-1:0]                   instance_id_i,
    // Only the region requests are checked here
    // verilator lint_off UNUSEDSIGNAL
    input logic              [    NUM_PORTS-1:0]                   port_req_valid_i,
    input cha_req_t          [    NUM_PORTS-1:0]                   port_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                    host_req_ready_o,
    input logic              [  NUM_REGIONS-1:0]                   region_credit_o,
    input logic              [    NUM_PORTS-1:0]                   port_rsp_ready_o,
    input logic              [    NUM_PORTS-1:0]                   port_dat_ready_o,
    input cha_region_state_e [  NUM_REGIONS-1:0]                   rcm_ing_state_i,
    input cha_epoch_t        [  NUM_REGIONS-1:0]                   rcm_ing_epoch_i,
    input logic              [  NUM_REGIONS-1:0]                   rcm_ing_credit_refill_i,
    input logic                                                    sf_ing_init_done_i,
    input logic              [  NUM_REGIONS-1:0]                   ing_rcm_idle_o,
    input logic                                                    ing_trk_req_valid_c2_o,
    input cha_ing_req_t                                            ing_trk_req_c2_o,
    input logic                                                    trk_ing_req_ready_c2_i,
    input logic                                                    ing_rsp_valid_q_o,
    // verilator lint_off UNUSEDSIGNAL
    input cha_ing_rsp_t                                            ing_rsp_q_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic              [        BEATS-1:0]                   ing_dbuf_wr_valid_q_o,
    input cha_dbuf_wr_t      [        BEATS-1:0]                   ing_dbuf_wr_q_o,
    input logic                                                    dbuf_ing_wr_ready_q_i,
    input logic              [ NUM_TRACKERS-1:0]                   trk_ing_dat_expect_i,
    input logic              [ NUM_TRACKERS-1:0]                   snp_ing_dat_expect_i,
    input logic              [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_stale_drop_o,
    input logic              [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_isolated_drop_o,
    input logic              [  NUM_REGIONS-1:0]                   ing_reg_credit_drop_o,
    input logic              [  NUM_REGIONS-1:0][    CREDIT_W-1:0] ing_reg_credit_count_o,
    input cha_trk_t                                                trk_ing_alloc_idx_c2_i,
    input logic              [ NUM_TRACKERS-1:0]                   trk_ing_no_requester_i,
    input logic              [ NUM_TRACKERS-1:0][    TXN_ID_W-1:0] ing_mem_txn_id_o,
    input logic              [ING_ERR_LANES-1:0]                   ing_err_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    input cha_err_rec_t      [ING_ERR_LANES-1:0]                   ing_err_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic              [    NUM_PORTS-1:0]                   src_pop,
    input logic              [              1:0]                   host_count,
    input logic              [  NUM_REGIONS-1:0]                   region_fifo_push,
    input logic              [  NUM_REGIONS-1:0][    CREDIT_W-1:0] region_return_owed,
    input logic              [  NUM_REGIONS-1:0][    CREDIT_W-1:0] region_fifo_count,
    input logic              [        BEATS-1:0][   NUM_PORTS-1:0] dat_bank_gnt,
    input logic              [    NUM_PORTS-1:0]                   dat_copy,
    input logic              [    NUM_PORTS-1:0]                   dat_unexpected_drop
);

  // Stage c2 handshake
  a_req_c2_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_req_valid_c2_o && !trk_ing_req_ready_c2_i |=>
      ing_trk_req_valid_c2_o && $stable(
      ing_trk_req_c2_o
  ));

  a_req_c2_instance :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_req_valid_c2_o && (ing_trk_req_c2_o.error == ERR_NONE) |->
      (ing_trk_req_c2_o.line[INSTANCE_W-1:0] == instance_id_i));

  a_req_c2_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_req_valid_c2_o |-> (ing_trk_req_c2_o.port < cha_port_t'(NUM_PORTS)));

  // Data buffer write handshake
  a_dbuf_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ing_dbuf_wr_valid_q_o != '0) && !dbuf_ing_wr_ready_q_i |=>
      $stable(
      ing_dbuf_wr_valid_q_o
  ) && $stable(
      ing_dbuf_wr_q_o
  ));

  // Each stream carries the beats of its own bank, and a port wins in one stream at most
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_dbuf_bank
    a_dbuf_bank_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_wr_valid_q_o[bank] |-> (ing_dbuf_wr_q_o[bank].beat == BEAT_W'(bank)));
  end

  a_dat_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n) (dat_bank_gnt[0] & dat_bank_gnt[1]) == '0);

  // A tracker gets each beat number once while it expects data, so a copy changes no state
  logic [BEATS-1:0] dbuf_push;
  logic [NUM_TRACKERS-1:0][BEATS-1:0] beat_written_q;

  assign dbuf_push = dbuf_ing_wr_ready_q_i ? ing_dbuf_wr_valid_q_o : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_written_q <= '0;
    end else begin
      for (int trk = 0; trk < NUM_TRACKERS; trk++) begin
        for (int bank = 0; bank < BEATS; bank++) begin
          if (!trk_ing_dat_expect_i[trk] && !snp_ing_dat_expect_i[trk]) begin
            beat_written_q[trk][bank] <= 1'b0;
          end else if (dbuf_push[bank] && (ing_dbuf_wr_q_o[bank].slot == cha_trk_t'(trk))) begin
            beat_written_q[trk][bank] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_beat_once
    a_beat_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_push[bank] |-> !beat_written_q[ing_dbuf_wr_q_o[bank].slot][bank]);
  end

  c_copy_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) (dat_copy & dat_unexpected_drop) != '0);

  c_dbuf_two_beats :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ing_dbuf_wr_valid_q_o == '1) && dbuf_ing_wr_ready_q_i);

  // Host register takes a request whenever it has room
  a_host_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sf_ing_init_done_i |-> (host_req_ready_o == (host_count != 2'd2)));

  // One source taken a cycle
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_pop));

  // Nothing accepted during the filter clear
  a_init_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sf_ing_init_done_i |->
      !host_req_ready_o && (port_rsp_ready_o == '0) && (port_dat_ready_o == '0)
      && (region_credit_o == '0) && (region_fifo_push == '0));

  // Error records carry a code and the port of their lane
  for (genvar lane = 0; lane < ING_ERR_LANES; lane++) begin : g_lane
    a_err_code :
    assert property (@(posedge clk) disable iff (!rst_n)
      ing_err_valid_o[lane] |->
        (ing_err_o[lane].code != ERR_NONE) && (ing_err_o[lane].port < cha_port_t'(NUM_PORTS)));

    if (lane >= ING_LANE_REQ) begin : g_port_lane
      localparam int unsigned LANE_PORT = (lane >= ING_LANE_DAT) ? lane - ING_LANE_DAT
          : (lane >= ING_LANE_RSP) ? lane - ING_LANE_RSP : lane - ING_LANE_REQ;

      a_err_lane_port :
      assert property (@(posedge clk) disable iff (!rst_n)
        ing_err_valid_o[lane] |-> (ing_err_o[lane].port == cha_port_t'(LANE_PORT)));
    end
  end

  // The transaction ID of a handed-over request is kept at the entry that the tracker
  // reports in the handover cycle, and an entry started without a requester reads 0
  logic                        handed_q;
  cha_trk_t                    handed_idx_q;
  logic     [    TXN_ID_W-1:0] handed_txn_id_q;
  logic     [NUM_TRACKERS-1:0] no_requester_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= 1'b0;
      no_requester_q <= '0;
    end else begin
      handed_q <= ing_trk_req_valid_c2_o && trk_ing_req_ready_c2_i;
      no_requester_q <= trk_ing_no_requester_i;
    end
  end

  always_ff @(posedge clk) begin
    handed_idx_q <= trk_ing_alloc_idx_c2_i;
    handed_txn_id_q <= ing_trk_req_c2_o.txn_id;
  end

  a_alloc_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    handed_q |-> (ing_mem_txn_id_o[handed_idx_q] == handed_txn_id_q));

  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_no_requester
    a_no_requester_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      no_requester_q[trk] && !(handed_q && (handed_idx_q == cha_trk_t'(trk))) |->
        (ing_mem_txn_id_o[trk] == '0));
  end

  // Responses name a tracker that exists
  a_rsp_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rsp_valid_q_o |-> (ing_rsp_q_o.port < cha_port_t'(NUM_PORTS)));

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    int credits_held;
    int credits_base;
    cha_epoch_t epoch_q;

    // Model the credits held by a well-behaved region, zeroed when its epoch changes
    assign credits_base = (rcm_ing_epoch_i[region] != epoch_q) ? 0 : credits_held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_held <= 0;
        epoch_q <= '0;
      end else begin
        credits_held <= credits_base + int'(region_credit_o[region])
            - int'(port_req_valid_i[region] && (credits_base > 0));
        epoch_q <= rcm_ing_epoch_i[region];
      end
    end

    // The home's credit count
    int   home_count;
    logic gate_open;
    logic request_checked;

    assign home_count = int'(ing_reg_credit_count_o[region]);
    assign gate_open = sf_ing_init_done_i && ((rcm_ing_state_i[region] == REGION_ACTIVE)
        || (rcm_ing_state_i[region] == REGION_QUIESCING));
    assign request_checked = port_req_valid_i[region] && gate_open
        && (port_req_i[region].epoch == rcm_ing_epoch_i[region]);

    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) home_count <= int'(REGION_CREDITS));

    // Count, queued requests and owed returns share the credits, so the FIFO never overflows
    a_count_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      (home_count + int'(region_fifo_count[region]) + int'(region_return_owed[region]))
        <= int'(REGION_CREDITS));

    // Full in the cycle of an enable's epoch, zero from the cycle of isolation or failure
    logic region_live;

    assign region_live = (rcm_ing_state_i[region] == REGION_ACTIVE)
        || (rcm_ing_state_i[region] == REGION_QUIESCING);

    a_count_load :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rcm_ing_epoch_i[region] != epoch_q) && region_live |-> (home_count == int'(REGION_CREDITS)));

    a_count_failed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rcm_ing_state_i[region] == REGION_FAILED) |-> (home_count == 0));

    a_count_isolated :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rcm_ing_state_i[region] == REGION_ISOLATED) |-> (home_count == 0));

    a_push_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      region_fifo_push[region] |-> request_checked && (home_count > 0));

    // Keep the count, push and pulse of the cycle before
    int   count_past;
    logic push_past;
    logic pulse_past;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_past <= 0;
        push_past  <= 1'b0;
        pulse_past <= 1'b0;
      end else begin
        count_past <= home_count;
        push_past  <= region_fifo_push[region];
        pulse_past <= region_credit_o[region];
      end
    end

    a_count_rises_on_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      (home_count > count_past) && (rcm_ing_epoch_i[region] == epoch_q) |-> pulse_past);

    a_count_falls_on_push :
    assert property (@(posedge clk) disable iff (!rst_n)
      (home_count < count_past) && region_live |-> push_past);

    a_credit_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
      request_checked && !region_fifo_push[region] |->
        ing_reg_credit_drop_o[region] && (home_count == 0));

    // A region that keeps to its credits never has a request dropped for want of one
    // A request sent without a credit can spend a credit that the region counts later, so the
    // check waits for the next epoch after one.
    logic overrun_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overrun_q <= 1'b0;
      end else if (rcm_ing_epoch_i[region] != epoch_q) begin
        overrun_q <= request_checked && (credits_base == 0);
      end else if (request_checked && (credits_base == 0)) begin
        overrun_q <= 1'b1;
      end
    end

    a_count_covers_region :
    assert property (@(posedge clk) disable iff (!rst_n)
      gate_open && !overrun_q |-> (credits_base <= home_count));

    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (credits_base + int'(region_fifo_count[region])) <= int'(REGION_CREDITS));

    a_credit_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      region_credit_o[region] |-> (rcm_ing_state_i[region] == REGION_ACTIVE));

    a_push_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
      region_fifo_push[region] |->
        ((rcm_ing_state_i[region] == REGION_ACTIVE)
        || (rcm_ing_state_i[region] == REGION_QUIESCING))
        && (port_req_i[region].epoch == rcm_ing_epoch_i[region]));

    a_no_pop_failed :
    assert property (@(posedge clk) disable iff (!rst_n)
      src_pop[region] |-> (rcm_ing_state_i[region] != REGION_FAILED));

    a_idle_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      ing_rcm_idle_o[region] |-> (region_fifo_count[region] == '0));

    a_no_ready_isolated :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rcm_ing_state_i[region] == REGION_ISOLATED) |-> !region_credit_o[region]);

    // Each drop is counted once, and each has its record
    int stale_records;
    int isolated_records;
    int credit_records;

    always_comb begin
      stale_records = 0;
      isolated_records = 0;
      credit_records = 0;
      for (int lane = 0; lane < ING_ERR_LANES; lane++) begin
        if (ing_err_valid_o[lane] && (lane >= ING_LANE_REQ)
            && (ing_err_o[lane].port == cha_port_t'(region))) begin
          stale_records += int'(ing_err_o[lane].code == ERR_STALE_EPOCH);
          isolated_records += int'(ing_err_o[lane].code == ERR_ISOLATED);
          credit_records += int'(ing_err_o[lane].code == ERR_NO_CREDIT);
        end
      end
    end

    a_stale_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(ing_reg_stale_drop_o[region]) == stale_records);

    a_isolated_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(ing_reg_isolated_drop_o[region]) == isolated_records);

    a_credit_drop_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(ing_reg_credit_drop_o[region]) == credit_records);

    c_credit_drop :
    cover property (@(posedge clk) disable iff (!rst_n) ing_reg_credit_drop_o[region]);

    c_credit_drop_with_return :
    cover property (@(posedge clk) disable iff (!rst_n)
      ing_reg_credit_drop_o[region] && region_credit_o[region]);

    c_credit_drop_quiescing :
    cover property (@(posedge clk) disable iff (!rst_n)
      ing_reg_credit_drop_o[region] && (rcm_ing_state_i[region] == REGION_QUIESCING));

    c_refill :
    cover property (@(posedge clk) disable iff (!rst_n) rcm_ing_credit_refill_i[region]);

    c_fifo_full :
    cover property (@(posedge clk) disable iff (!rst_n)
      region_fifo_count[region] == CREDIT_W'(REGION_CREDITS));
  end

  // Full rate toward the tracker
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ing_trk_req_valid_c2_o && trk_ing_req_ready_c2_i) [* 4]);

  c_data_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    ing_err_valid_o[ING_LANE_DAT+HOST_PORT] && (ing_err_o[ING_LANE_DAT+HOST_PORT].code == ERR_UNEXP_DATA));

  c_all_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) &ing_err_valid_o[ING_ERR_LANES-1:ING_LANE_REQ]);

endmodule

bind cha_ingress cha_ingress_checker u_cha_ingress_checker (.*);
