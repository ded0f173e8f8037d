// Ingress arbiter

module cha_ingress
  import cha_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic              [   INSTANCE_W-1:0]                   instance_id_i,
    input  logic              [    NUM_PORTS-1:0]                   port_req_valid_i,
    input  cha_req_t          [    NUM_PORTS-1:0]                   port_req_i,
    output logic                                                    host_req_ready_o,
    output logic              [  NUM_REGIONS-1:0]                   region_credit_o,
    input  logic              [    NUM_PORTS-1:0]                   port_rsp_valid_i,
    output logic              [    NUM_PORTS-1:0]                   port_rsp_ready_o,
    input  cha_rsp_t          [    NUM_PORTS-1:0]                   port_rsp_i,
    input  logic              [    NUM_PORTS-1:0]                   port_dat_valid_i,
    output logic              [    NUM_PORTS-1:0]                   port_dat_ready_o,
    input  cha_dat_t          [    NUM_PORTS-1:0]                   port_dat_i,
    input  cha_region_state_e [  NUM_REGIONS-1:0]                   rcm_ing_state_i,
    input  cha_epoch_t        [  NUM_REGIONS-1:0]                   rcm_ing_epoch_i,
    input  cha_window_t       [  NUM_REGIONS-1:0][             1:0] rcm_ing_window_i,
    input  logic              [  NUM_REGIONS-1:0]                   rcm_ing_credit_refill_i,
    input  logic                                                    sf_ing_init_done_i,
    output logic              [  NUM_REGIONS-1:0]                   ing_rcm_idle_o,
    output logic              [  NUM_REGIONS-1:0]                   ing_region_held_o,
    output logic              [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_stale_drop_o,
    output logic              [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_isolated_drop_o,
    output logic              [  NUM_REGIONS-1:0]                   ing_reg_credit_drop_o,
    output logic              [  NUM_REGIONS-1:0][    CREDIT_W-1:0] ing_reg_credit_count_o,
    output logic                                                    ing_trk_req_valid_c2_o,
    output cha_ing_req_t                                            ing_trk_req_c2_o,
    input  logic                                                    trk_ing_req_ready_c2_i,
    output logic                                                    ing_rsp_valid_q_o,
    output cha_ing_rsp_t                                            ing_rsp_q_o,
    output logic              [        BEATS-1:0]                   ing_dbuf_wr_valid_q_o,
    output cha_dbuf_wr_t      [        BEATS-1:0]                   ing_dbuf_wr_q_o,
    input  logic                                                    dbuf_ing_wr_ready_q_i,
    input  logic              [ NUM_TRACKERS-1:0]                   trk_ing_dat_expect_i,
    input  cha_port_t         [ NUM_TRACKERS-1:0]                   trk_ing_dat_port_i,
    input  logic              [ NUM_TRACKERS-1:0]                   snp_ing_dat_expect_i,
    input  cha_port_t         [ NUM_TRACKERS-1:0]                   snp_ing_dat_port_i,
    input  cha_trk_t                                                trk_ing_alloc_idx_c2_i,
    input  logic              [ NUM_TRACKERS-1:0]                   trk_ing_no_requester_i,
    output logic              [ NUM_TRACKERS-1:0][    TXN_ID_W-1:0] ing_mem_txn_id_o,
    output logic              [ING_ERR_LANES-1:0]                   ing_err_valid_o,
    output cha_err_rec_t      [ING_ERR_LANES-1:0]                   ing_err_o
);

  localparam int unsigned HOST_FIFO_DEPTH = 2;
  localparam int unsigned HOST_COUNT_W = $clog2(HOST_FIFO_DEPTH + 1);

  // Request sources
  logic         [   NUM_PORTS-1:0]               src_valid;
  cha_req_t     [   NUM_PORTS-1:0]               src_req;
  cha_err_e     [   NUM_PORTS-1:0]               src_error;
  logic         [   NUM_PORTS-1:0]               src_pop;
  logic                                          host_push_ready;
  logic         [ NUM_REGIONS-1:0]               region_fifo_push;
  // The bound checker reads the host FIFO count and the credits owed
  // verilator lint_off UNUSEDSIGNAL
  logic         [HOST_COUNT_W-1:0]               host_count;
  logic         [ NUM_REGIONS-1:0][CREDIT_W-1:0] region_return_owed;
  // verilator lint_on UNUSEDSIGNAL

  // Region ports
  logic         [ NUM_REGIONS-1:0]               region_req_stale_drop;
  logic         [ NUM_REGIONS-1:0]               region_req_isolated_drop;
  logic         [ NUM_REGIONS-1:0]               region_req_credit_drop;
  logic         [ NUM_REGIONS-1:0][CREDIT_W-1:0] region_fifo_count;
  logic         [ NUM_REGIONS-1:0]               region_gate_open;

  // Request arbitration and stage c2
  logic         [   NUM_PORTS-1:0]               req_gnt;
  logic         [      PORT_W-1:0]               req_gnt_idx;
  logic                                          req_gnt_valid;
  logic                                          req_load;
  logic                                          req_valid_c2_q;
  cha_ing_req_t                                  req_c2_q;
  cha_ing_req_t                                  req_c2_d;
  // The epoch of the winner is not needed after the gate
  // verilator lint_off UNUSEDSIGNAL
  cha_req_t                                      req_win;
  cha_err_e                                      req_win_error;
  // verilator lint_on UNUSEDSIGNAL

  // Response holding registers and output
  logic         [   NUM_PORTS-1:0]               rsp_hold_valid_q;
  logic         [ NUM_REGIONS-1:0]               rsp_hold_passed_q;
  cha_rsp_t     [   NUM_PORTS-1:0]               rsp_hold_q;
  logic         [   NUM_PORTS-1:0]               rsp_hold_pop;
  logic         [   NUM_PORTS-1:0]               rsp_take;
  logic         [   NUM_PORTS-1:0]               rsp_stale_drop;
  logic         [   NUM_PORTS-1:0]               rsp_isolated_drop;
  logic         [   NUM_PORTS-1:0]               rsp_range_drop;
  logic         [   NUM_PORTS-1:0]               rsp_candidate;
  logic         [   NUM_PORTS-1:0]               rsp_gnt;
  logic         [      PORT_W-1:0]               rsp_gnt_idx;
  logic                                          rsp_gnt_valid;
  // The winner's transaction ID, grant, error and epoch are not passed on
  // verilator lint_off UNUSEDSIGNAL
  cha_rsp_t                                      rsp_win;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          rsp_valid_q;
  cha_ing_rsp_t                                  rsp_q;

  // Data holding registers and the two beat streams
  logic         [   NUM_PORTS-1:0]               dat_hold_valid_q;
  logic         [ NUM_REGIONS-1:0]               dat_hold_passed_q;
  cha_dat_t     [   NUM_PORTS-1:0]               dat_hold_q;
  logic         [   NUM_PORTS-1:0]               dat_hold_pop;
  logic         [   NUM_PORTS-1:0]               dat_take;
  logic         [   NUM_PORTS-1:0]               dat_stale_drop;
  logic         [   NUM_PORTS-1:0]               dat_isolated_drop;
  logic         [   NUM_PORTS-1:0]               dat_unexpected_drop;
  logic         [   NUM_PORTS-1:0]               dat_expected;
  logic         [   NUM_PORTS-1:0]               dat_copy;
  logic         [NUM_TRACKERS-1:0][   BEATS-1:0] beat_taken_q;
  logic         [   NUM_PORTS-1:0]               dat_candidate;
  logic         [   NUM_PORTS-1:0]               dat_gnt;
  logic         [       BEATS-1:0]               dat_gnt_valid;
  logic                                          dat_room;
  logic                                          dat_load;
  logic         [       BEATS-1:0]               dat_valid_q;
  cha_dbuf_wr_t [       BEATS-1:0]               dat_q;

  // Request check, applied to the head of each source
  function automatic logic line_in_window(cha_line_t line, cha_window_t window);
    return window.enable && (line >= window.base) && (line <= window.limit);
  endfunction

  function automatic cha_err_e check_request(cha_opcode_e request_opcode, cha_line_t line,
                                             logic is_host, logic [INSTANCE_W-1:0] instance_id,
                                             cha_window_t [1:0] windows);
    logic [3:0] opcode;
    logic opcode_ok;
    opcode = request_opcode;
    if (is_host) begin
      opcode_ok = (opcode >= OP_READ_SHARED) && (opcode <= OP_EVICT);
    end else begin
      opcode_ok = (opcode >= OP_WRITEBACK) && (opcode <= OP_WRITE_PARTIAL);
    end
    if (line[INSTANCE_W-1:0] != instance_id) return ERR_INSTANCE;
    if (!opcode_ok) return ERR_OPCODE;
    if (!is_host && !line_in_window(line, windows[0]) && !line_in_window(line, windows[1])) begin
      return ERR_WINDOW;
    end
    return ERR_NONE;
  endfunction

  function automatic cha_err_rec_t make_record(
      cha_err_e code, cha_port_t port, logic [ADDR_W-1:0] addr, logic [TXN_ID_W-1:0] txn_id);
    cha_err_rec_t record;
    record.code   = code;
    record.port   = port;
    record.addr   = addr;
    record.txn_id = txn_id;
    return record;
  endfunction

  // Host request register
  cha_fifo #(
      .T    (cha_req_t),
      .DEPTH(HOST_FIFO_DEPTH)
  ) u_host_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (1'b0),
      .push_valid_i(port_req_valid_i[HOST_PORT] && sf_ing_init_done_i),
      .push_ready_o(host_push_ready),
      .push_data_i (port_req_i[HOST_PORT]),
      .pop_valid_o (src_valid[HOST_PORT]),
      .pop_ready_i (src_pop[HOST_PORT]),
      .pop_data_o  (src_req[HOST_PORT]),
      .count_o     (host_count)
  );

  assign host_req_ready_o = host_push_ready && sf_ing_init_done_i;

  // Region request ports
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    assign region_gate_open[region] = sf_ing_init_done_i
        && ((rcm_ing_state_i[region] == REGION_ACTIVE)
        || (rcm_ing_state_i[region] == REGION_QUIESCING));

    cha_ingress_region_port u_region_port (
        .clk                (clk),
        .rst_n              (rst_n),
        .init_done_i        (sf_ing_init_done_i),
        .state_i            (rcm_ing_state_i[region]),
        .epoch_i            (rcm_ing_epoch_i[region]),
        .credit_refill_i    (rcm_ing_credit_refill_i[region]),
        .req_valid_i        (port_req_valid_i[region]),
        .req_i              (port_req_i[region]),
        .req_stale_drop_o   (region_req_stale_drop[region]),
        .req_isolated_drop_o(region_req_isolated_drop[region]),
        .req_credit_drop_o  (region_req_credit_drop[region]),
        .head_valid_o       (src_valid[region]),
        .head_o             (src_req[region]),
        .head_pop_i         (src_pop[region]),
        .credit_o           (region_credit_o[region]),
        .credit_count_o     (ing_reg_credit_count_o[region]),
        .return_owed_o      (region_return_owed[region]),
        .rsp_stale_drop_i   (rsp_stale_drop[region]),
        .rsp_isolated_drop_i(rsp_isolated_drop[region]),
        .dat_stale_drop_i   (dat_stale_drop[region]),
        .dat_isolated_drop_i(dat_isolated_drop[region]),
        .stale_drop_o       (ing_reg_stale_drop_o[region]),
        .isolated_drop_o    (ing_reg_isolated_drop_o[region]),
        .fifo_push_o        (region_fifo_push[region]),
        .fifo_count_o       (region_fifo_count[region])
    );

    assign ing_reg_credit_drop_o[region] = region_req_credit_drop[region];

    assign src_error[region] = check_request(
        src_req[region].opcode,
        src_req[region].addr[ADDR_W-1:OFFSET_W],
        1'b0,
        instance_id_i,
        rcm_ing_window_i[region]
    );

    // Region idle: nothing of it in the FIFO or stage c2, and none entering the FIFO
    // A push in this cycle counts too, or a quiesce could end with the request still queued.
    assign ing_rcm_idle_o[region] = (region_fifo_count[region] == '0) && !region_fifo_push[region]
        && !(req_valid_c2_q && (req_c2_q.port == cha_port_t'(region)));
  end

  // Flag answers and beats that passed the gate and still wait in a holding register
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_held
    assign ing_region_held_o[region] = (rsp_hold_valid_q[region] && rsp_hold_passed_q[region])
        || (dat_hold_valid_q[region] && dat_hold_passed_q[region]);
  end

  assign src_error[HOST_PORT] = check_request(
      src_req[HOST_PORT].opcode, src_req[HOST_PORT].addr[ADDR_W-1:OFFSET_W], 1'b1, instance_id_i, '0
  );

  // Arbitrate the five request sources
  assign req_load = req_gnt_valid && (!req_valid_c2_q || trk_ing_req_ready_c2_i);
  assign src_pop = req_load ? req_gnt : '0;

  cha_rr_arb #(
      .N(NUM_PORTS)
  ) u_req_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (src_valid),
      .advance_i  (req_load),
      .gnt_o      (req_gnt),
      .gnt_idx_o  (req_gnt_idx),
      .gnt_valid_o(req_gnt_valid)
  );

  // Select the winner and its check result
  cha_onehot_mux #(
      .T(cha_req_t),
      .N(NUM_PORTS)
  ) u_req_mux (
      .select_i(req_gnt),
      .data_i  (src_req),
      .data_o  (req_win)
  );

  cha_onehot_mux #(
      .T(cha_err_e),
      .N(NUM_PORTS)
  ) u_req_error_mux (
      .select_i(req_gnt),
      .data_i  (src_error),
      .data_o  (req_win_error)
  );

  always_comb begin
    req_c2_d.port   = cha_port_t'(req_gnt_idx);
    req_c2_d.opcode = req_win.opcode;
    req_c2_d.txn_id = req_win.txn_id;
    req_c2_d.line   = req_win.addr[ADDR_W-1:OFFSET_W];
    req_c2_d.error  = req_win_error;
  end

  // Stage c2 register toward the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_c2_q <= 1'b0;
    end else if (req_load) begin
      req_valid_c2_q <= 1'b1;
    end else if (trk_ing_req_ready_c2_i) begin
      req_valid_c2_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) req_c2_q <= req_c2_d;
  end

  assign ing_trk_req_valid_c2_o = req_valid_c2_q;
  assign ing_trk_req_c2_o = req_c2_q;

  // Gate and range-check each held response
  // The gate is decided in the cycle the port takes the response and travels with it, so a
  // response taken before the region failed still goes on after the failure.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp_port
    if (port < NUM_REGIONS) begin : g_region
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsp_hold_passed_q[port] <= 1'b0;
        end else if (rsp_take[port] || rsp_hold_pop[port]) begin
          rsp_hold_passed_q[port] <= rsp_take[port] && region_gate_open[port];
        end
      end

      assign rsp_isolated_drop[port] = rsp_hold_valid_q[port] && !rsp_hold_passed_q[port];
      assign rsp_stale_drop[port] = rsp_hold_valid_q[port] && rsp_hold_passed_q[port]
          && (rsp_hold_q[port].epoch != rcm_ing_epoch_i[port]);
    end else begin : g_host
      assign rsp_isolated_drop[port] = 1'b0;
      assign rsp_stale_drop[port] = 1'b0;
    end

    assign rsp_range_drop[port] = rsp_hold_valid_q[port] && !rsp_isolated_drop[port]
        && !rsp_stale_drop[port] && (rsp_hold_q[port].trk_id >= TXN_ID_W'(NUM_TRACKERS));
    assign rsp_candidate[port] = rsp_hold_valid_q[port] && !rsp_isolated_drop[port]
        && !rsp_stale_drop[port] && !rsp_range_drop[port];
    assign rsp_hold_pop[port] = rsp_gnt[port] || rsp_isolated_drop[port] || rsp_stale_drop[port]
        || rsp_range_drop[port];
    assign port_rsp_ready_o[port] = sf_ing_init_done_i
        && (!rsp_hold_valid_q[port] || rsp_hold_pop[port]);
    assign rsp_take[port] = port_rsp_valid_i[port] && port_rsp_ready_o[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_hold_valid_q[port] <= 1'b0;
      end else if (rsp_take[port] || rsp_hold_pop[port]) begin
        rsp_hold_valid_q[port] <= rsp_take[port];
      end
    end

    always_ff @(posedge clk) begin
      if (rsp_take[port]) rsp_hold_q[port] <= port_rsp_i[port];
    end
  end

  // Arbitrate responses, one a cycle, which the tracker and snoop engine always take
  cha_rr_arb #(
      .N(NUM_PORTS)
  ) u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (rsp_candidate),
      .advance_i  (rsp_gnt_valid),
      .gnt_o      (rsp_gnt),
      .gnt_idx_o  (rsp_gnt_idx),
      .gnt_valid_o(rsp_gnt_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_gnt_valid;
    end
  end

  cha_onehot_mux #(
      .T(cha_rsp_t),
      .N(NUM_PORTS)
  ) u_rsp_mux (
      .select_i(rsp_gnt),
      .data_i  (rsp_hold_q),
      .data_o  (rsp_win)
  );

  always_ff @(posedge clk) begin
    if (rsp_gnt_valid) begin
      rsp_q.port <= cha_port_t'(rsp_gnt_idx);
      rsp_q.opcode <= rsp_win.opcode;
      rsp_q.trk <= rsp_win.trk_id[TRK_W-1:0];
    end
  end

  assign ing_rsp_valid_q_o = rsp_valid_q;
  assign ing_rsp_q_o = rsp_q;

  // Gate and check each held data beat
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_dat_port
    cha_trk_t slot;
    logic slot_in_range;

    assign slot = dat_hold_q[port].trk_id[TRK_W-1:0];
    assign slot_in_range = (dat_hold_q[port].trk_id < TXN_ID_W'(NUM_TRACKERS));
    // Refuse a beat number that this tracker has already taken, either in the write register
    // now or noted earlier in the current expectation
    assign dat_copy[port] = beat_taken_q[slot][dat_hold_q[port].beat]
        || (dat_valid_q[dat_hold_q[port].beat] && (dat_q[dat_hold_q[port].beat].slot == slot));
    assign dat_expected[port] = slot_in_range && !dat_copy[port]
        && ((trk_ing_dat_expect_i[slot] && (trk_ing_dat_port_i[slot] == cha_port_t'(port)))
        || (snp_ing_dat_expect_i[slot] && (snp_ing_dat_port_i[slot] == cha_port_t'(port))));

    // Gate each beat at the port, as for responses
    if (port < NUM_REGIONS) begin : g_region
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dat_hold_passed_q[port] <= 1'b0;
        end else if (dat_take[port] || dat_hold_pop[port]) begin
          dat_hold_passed_q[port] <= dat_take[port] && region_gate_open[port];
        end
      end

      assign dat_isolated_drop[port] = dat_hold_valid_q[port] && !dat_hold_passed_q[port];
      assign dat_stale_drop[port] = dat_hold_valid_q[port] && dat_hold_passed_q[port]
          && (dat_hold_q[port].epoch != rcm_ing_epoch_i[port]);
    end else begin : g_host
      assign dat_isolated_drop[port] = 1'b0;
      assign dat_stale_drop[port] = 1'b0;
    end

    assign dat_unexpected_drop[port] = dat_hold_valid_q[port] && !dat_isolated_drop[port]
        && !dat_stale_drop[port] && !dat_expected[port];
    assign dat_candidate[port] = dat_hold_valid_q[port] && !dat_isolated_drop[port]
        && !dat_stale_drop[port] && dat_expected[port];
    assign dat_hold_pop[port] = dat_gnt[port] || dat_isolated_drop[port] || dat_stale_drop[port]
        || dat_unexpected_drop[port];
    assign port_dat_ready_o[port] = sf_ing_init_done_i
        && (!dat_hold_valid_q[port] || dat_hold_pop[port]);
    assign dat_take[port] = port_dat_valid_i[port] && port_dat_ready_o[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dat_hold_valid_q[port] <= 1'b0;
      end else if (dat_take[port] || dat_hold_pop[port]) begin
        dat_hold_valid_q[port] <= dat_take[port];
      end
    end

    always_ff @(posedge clk) begin
      if (dat_take[port]) dat_hold_q[port] <= port_dat_i[port];
    end
  end

  // Arbitrate data beats into one write register per beat bank
  // Each bank has its own round-robin over the ports whose held beat has that beat number, and
  // both registers go to the data buffer as one pair.
  logic [BEATS-1:0][NUM_PORTS-1:0] dat_bank_gnt;

  assign dat_room = (dat_valid_q == '0) || dbuf_ing_wr_ready_q_i;
  assign dat_load = (dat_gnt_valid != '0) && dat_room;

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_dat_bank
    logic     [NUM_PORTS-1:0] bank_candidate;
    // The winner is selected one-hot, so its index is not needed
    // verilator lint_off UNUSEDSIGNAL
    logic     [   PORT_W-1:0] bank_gnt_idx;
    cha_dat_t                 bank_win;
    // verilator lint_on UNUSEDSIGNAL

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign bank_candidate[port] = dat_candidate[port] && dat_room
          && (dat_hold_q[port].beat == BEAT_W'(bank));
    end

    cha_rr_arb #(
        .N(NUM_PORTS)
    ) u_dat_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (bank_candidate),
        .advance_i  (dat_gnt_valid[bank]),
        .gnt_o      (dat_bank_gnt[bank]),
        .gnt_idx_o  (bank_gnt_idx),
        .gnt_valid_o(dat_gnt_valid[bank])
    );

    cha_onehot_mux #(
        .T(cha_dat_t),
        .N(NUM_PORTS)
    ) u_dat_mux (
        .select_i(dat_bank_gnt[bank]),
        .data_i  (dat_hold_q),
        .data_o  (bank_win)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dat_valid_q[bank] <= 1'b0;
      end else if (dat_load) begin
        dat_valid_q[bank] <= dat_gnt_valid[bank];
      end else if (dbuf_ing_wr_ready_q_i) begin
        dat_valid_q[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (dat_load && dat_gnt_valid[bank]) begin
        dat_q[bank].slot <= bank_win.trk_id[TRK_W-1:0];
        dat_q[bank].beat <= BEAT_W'(bank);
        dat_q[bank].byte_en <= bank_win.byte_en;
        dat_q[bank].poison <= bank_win.poison;
        dat_q[bank].data <= bank_win.data;
      end
    end
  end

  // A port holds one beat, so it wins in one bank at most
  always_comb begin
    dat_gnt = '0;
    for (int unsigned bank = 0; bank < BEATS; bank++) dat_gnt = dat_gnt | dat_bank_gnt[bank];
  end

  // Note the beats each tracker has taken until it expects no more data
  // The tracker and the snoop engine count a beat only once the data buffer reports it, a few
  // cycles after the write register, so a copy arriving in between is caught here.
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_beat_taken
    logic trk_expecting;

    assign trk_expecting = trk_ing_dat_expect_i[trk] || snp_ing_dat_expect_i[trk];

    for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
      logic taken_now;

      assign taken_now = dat_valid_q[bank] && (dat_q[bank].slot == cha_trk_t'(trk));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beat_taken_q[trk][bank] <= 1'b0;
        end else if (!trk_expecting || taken_now) begin
          beat_taken_q[trk][bank] <= trk_expecting;
        end
      end
    end
  end

  assign ing_dbuf_wr_valid_q_o = dat_valid_q;
  assign ing_dbuf_wr_q_o = dat_q;

  // Collect error records, one lane per check
  always_comb begin
    ing_err_valid_o = '0;
    ing_err_o = '0;
    ing_err_valid_o[ING_LANE_CHECK] = req_load && (req_c2_d.error != ERR_NONE);
    ing_err_o[ING_LANE_CHECK] =
        make_record(req_c2_d.error, req_gnt_idx, req_win.addr, req_win.txn_id);

    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      ing_err_valid_o[ING_LANE_REQ+region] = region_req_stale_drop[region]
          || region_req_isolated_drop[region] || region_req_credit_drop[region];
      ing_err_o[ING_LANE_REQ+region] = make_record(
        region_req_stale_drop[region] ? ERR_STALE_EPOCH
            : (region_req_isolated_drop[region] ? ERR_ISOLATED : ERR_NO_CREDIT),
        cha_port_t'(region),
        port_req_i[region].addr,
        port_req_i[region].txn_id
      );
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      ing_err_valid_o[ING_LANE_RSP+port] = rsp_stale_drop[port] || rsp_isolated_drop[port]
          || rsp_range_drop[port];
      ing_err_o[ING_LANE_RSP+port] = make_record(
        rsp_stale_drop[port] ? ERR_STALE_EPOCH
                               : (rsp_isolated_drop[port] ? ERR_ISOLATED : ERR_UNEXP_RSP),
        cha_port_t'(port),
        '0,
        rsp_hold_q[port].trk_id
      );
      ing_err_valid_o[ING_LANE_DAT+port] = dat_stale_drop[port] || dat_isolated_drop[port]
          || dat_unexpected_drop[port];
      ing_err_o[ING_LANE_DAT+port] = make_record(
        dat_stale_drop[port] ? ERR_STALE_EPOCH
                               : (dat_isolated_drop[port] ? ERR_ISOLATED : ERR_UNEXP_DATA),
        cha_port_t'(port),
        '0,
        dat_hold_q[port].trk_id
      );
    end
  end

  // Keep the transaction ID of the request in each tracker entry, written in the handover
  // cycle at the entry the tracker reports. Walk and victim entries have no requester.
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_txn_id
    logic [TXN_ID_W-1:0] txn_id_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        txn_id_q <= '0;
      end else if (req_valid_c2_q && trk_ing_req_ready_c2_i &&
                   (trk_ing_alloc_idx_c2_i == cha_trk_t'(trk))) begin
        txn_id_q <= req_c2_q.txn_id;
      end else if (trk_ing_no_requester_i[trk]) begin
        txn_id_q <= '0;
      end
    end

    assign ing_mem_txn_id_o[trk] = txn_id_q;
  end

endmodule
