// Ingress unit testbench

module cha_ingress_tb;
  import cha_pkg::*;
  import cha_unit_pkg::*;

  localparam logic [INSTANCE_W-1:0] INSTANCE = INSTANCE_W'(2);
  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned FAIL_REGION = NUM_REGIONS - 1;
  localparam int unsigned FAIL_QUEUED = (REGION_CREDITS > 4) ? 3 : REGION_CREDITS - 1;
  localparam int unsigned OTHER_REGION = (NUM_REGIONS > 2) ? 2 : 0;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Ingress ports
  logic              [    NUM_PORTS-1:0]                   port_req_valid;
  cha_req_t          [    NUM_PORTS-1:0]                   port_req;
  logic                                                    host_req_ready;
  logic              [  NUM_REGIONS-1:0]                   region_credit;
  logic              [    NUM_PORTS-1:0]                   port_rsp_valid;
  logic              [    NUM_PORTS-1:0]                   port_rsp_ready;
  cha_rsp_t          [    NUM_PORTS-1:0]                   port_rsp;
  logic              [    NUM_PORTS-1:0]                   port_dat_valid;
  logic              [    NUM_PORTS-1:0]                   port_dat_ready;
  cha_dat_t          [    NUM_PORTS-1:0]                   port_dat;
  cha_region_state_e [  NUM_REGIONS-1:0]                   rcm_state;
  cha_epoch_t        [  NUM_REGIONS-1:0]                   rcm_epoch;
  cha_window_t       [  NUM_REGIONS-1:0][             1:0] rcm_window;
  logic              [  NUM_REGIONS-1:0]                   rcm_credit_refill;
  logic                                                    sf_init_done;
  logic              [  NUM_REGIONS-1:0]                   ing_rcm_idle;
  logic              [  NUM_REGIONS-1:0]                   ing_region_held;
  logic              [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_stale_drop;
  logic              [  NUM_REGIONS-1:0][DROP_COUNT_W-1:0] ing_reg_isolated_drop;
  logic              [  NUM_REGIONS-1:0]                   ing_reg_credit_drop;
  logic              [  NUM_REGIONS-1:0][    CREDIT_W-1:0] ing_reg_credit_count;
  logic                                                    ing_trk_req_valid_c2;
  cha_ing_req_t                                            ing_trk_req_c2;
  logic                                                    trk_ing_req_ready_c2;
  logic                                                    ing_rsp_valid_q;
  cha_ing_rsp_t                                            ing_rsp_q;
  logic              [        BEATS-1:0]                   ing_dbuf_wr_valid_q;
  cha_dbuf_wr_t      [        BEATS-1:0]                   ing_dbuf_wr_q;
  logic                                                    dbuf_ing_wr_ready_q;
  logic              [ NUM_TRACKERS-1:0]                   trk_ing_dat_expect;
  cha_port_t         [ NUM_TRACKERS-1:0]                   trk_ing_dat_port;
  logic              [ NUM_TRACKERS-1:0]                   snp_ing_dat_expect;
  cha_port_t         [ NUM_TRACKERS-1:0]                   snp_ing_dat_port;
  cha_trk_t                                                trk_ing_alloc_idx;
  logic              [ NUM_TRACKERS-1:0]                   trk_ing_no_requester;
  logic              [ NUM_TRACKERS-1:0][    TXN_ID_W-1:0] ing_mem_txn_id;
  logic              [ING_ERR_LANES-1:0]                   ing_err_valid;
  cha_err_rec_t      [ING_ERR_LANES-1:0]                   ing_err;

  cha_ingress dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .instance_id_i          (INSTANCE),
      .port_req_valid_i       (port_req_valid),
      .port_req_i             (port_req),
      .host_req_ready_o       (host_req_ready),
      .region_credit_o        (region_credit),
      .port_rsp_valid_i       (port_rsp_valid),
      .port_rsp_ready_o       (port_rsp_ready),
      .port_rsp_i             (port_rsp),
      .port_dat_valid_i       (port_dat_valid),
      .port_dat_ready_o       (port_dat_ready),
      .port_dat_i             (port_dat),
      .rcm_ing_state_i        (rcm_state),
      .rcm_ing_epoch_i        (rcm_epoch),
      .rcm_ing_window_i       (rcm_window),
      .rcm_ing_credit_refill_i(rcm_credit_refill),
      .sf_ing_init_done_i     (sf_init_done),
      .ing_rcm_idle_o         (ing_rcm_idle),
      .ing_region_held_o      (ing_region_held),
      .ing_reg_stale_drop_o   (ing_reg_stale_drop),
      .ing_reg_isolated_drop_o(ing_reg_isolated_drop),
      .ing_reg_credit_drop_o  (ing_reg_credit_drop),
      .ing_reg_credit_count_o (ing_reg_credit_count),
      .ing_trk_req_valid_c2_o (ing_trk_req_valid_c2),
      .ing_trk_req_c2_o       (ing_trk_req_c2),
      .trk_ing_req_ready_c2_i (trk_ing_req_ready_c2),
      .ing_rsp_valid_q_o      (ing_rsp_valid_q),
      .ing_rsp_q_o            (ing_rsp_q),
      .ing_dbuf_wr_valid_q_o  (ing_dbuf_wr_valid_q),
      .ing_dbuf_wr_q_o        (ing_dbuf_wr_q),
      .dbuf_ing_wr_ready_q_i  (dbuf_ing_wr_ready_q),
      .trk_ing_dat_expect_i   (trk_ing_dat_expect),
      .trk_ing_dat_port_i     (trk_ing_dat_port),
      .snp_ing_dat_expect_i   (snp_ing_dat_expect),
      .snp_ing_dat_port_i     (snp_ing_dat_port),
      .trk_ing_alloc_idx_c2_i (trk_ing_alloc_idx),
      .trk_ing_no_requester_i (trk_ing_no_requester),
      .ing_mem_txn_id_o       (ing_mem_txn_id),
      .ing_err_valid_o        (ing_err_valid),
      .ing_err_o              (ing_err)
  );

  int cycle = 0;

  // Expected requests per source, in order
  cha_ing_req_t expected_req   [  NUM_PORTS] [$];
  cha_ing_rsp_t expected_rsp   [  NUM_PORTS] [$];
  cha_dbuf_wr_t expected_dat   [  NUM_PORTS] [$];
  int           expected_err   [  cha_err_e];
  int           credits_held   [NUM_REGIONS];
  int           taken_per_port [  NUM_PORTS];
  int           credits_seen   [NUM_REGIONS];
  int           stale_pulses   [NUM_REGIONS];
  int           isolated_pulses[NUM_REGIONS];
  int           tracker_takes;
  int           records_seen   [  cha_err_e];
  bit           tracker_alloc;
  int           alloc_checks;
  int           host_takes;
  int           cycles_busy;
  int           dat_beats_out;
  int           dat_pairs_out;

  // The home's credit count as the specification defines it, and the requests it drops
  int           home_count     [NUM_REGIONS];
  int           refill_owed    [NUM_REGIONS];
  cha_epoch_t   count_epoch    [NUM_REGIONS];
  int           credit_drops   [NUM_REGIONS];
  cha_req_t     credit_dropped [NUM_REGIONS] [$];

  // Reference check of a request, from the port rules
  function automatic cha_err_e expected_error(int port, cha_req_t request);
    cha_line_t line;
    logic in_window;
    line = request.addr[ADDR_W-1:OFFSET_W];
    if (request.addr[OFFSET_W+:INSTANCE_W] != INSTANCE) return ERR_INSTANCE;
    if (port == HOST_PORT) begin
      if (!(request.opcode inside {[OP_READ_SHARED : OP_EVICT]})) return ERR_OPCODE;
      return ERR_NONE;
    end
    if (!(request.opcode inside {[OP_WRITEBACK : OP_WRITE_PARTIAL]})) return ERR_OPCODE;
    in_window = 1'b0;
    for (int window = 0; window < 2; window++) begin
      if (rcm_window[port][window].enable && (line >= rcm_window[port][window].base)
          && (line <= rcm_window[port][window].limit)) begin
        in_window = 1'b1;
      end
    end
    return in_window ? ERR_NONE : ERR_WINDOW;
  endfunction

  function automatic cha_req_t make_request(int port, int serial, bit legal);
    cha_req_t request;
    logic [ADDR_W-1:0] addr;
    addr = ADDR_W'(48'h0000_0100_0000 + 48'(port) * 48'h10_0000 + 48'(serial) * 48'h100);
    addr[OFFSET_W+:INSTANCE_W] = INSTANCE;
    request.txn_id = TXN_ID_W'(serial);
    request.addr = addr;
    request.epoch = (port == HOST_PORT) ? cha_epoch_t'(serial) : rcm_epoch[port];
    if (port == HOST_PORT) begin
      request.opcode = cha_opcode_e'(4'(1 + serial % 5));
    end else begin
      request.opcode = cha_opcode_e'(4'(4 + serial % 4));
    end
    if (!legal) begin
      unique case (serial % 3)
        0: request.addr[OFFSET_W+:INSTANCE_W] = INSTANCE + 1'b1;
        1: request.opcode = (port == HOST_PORT) ? OP_READ_OWN : OP_READ_SHARED;
        default: request.addr = {ADDR_W{1'b1}};
      endcase
    end
    return request;
  endfunction

  function automatic cha_ing_req_t expected_out(int port, cha_req_t request);
    cha_ing_req_t out;
    out.port   = cha_port_t'(port);
    out.opcode = request.opcode;
    out.txn_id = request.txn_id;
    out.line   = request.addr[ADDR_W-1:OFFSET_W];
    out.error  = expected_error(port, request);
    return out;
  endfunction

  // Tracker side: random ready, check order per source
  bit tracker_random;
  bit tracker_stall;
  bit dbuf_random;

  // Sample at the falling edge what the next rising edge transfers
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (ing_trk_req_valid_c2 && trk_ing_req_ready_c2) begin
        int port;
        port = int'(ing_trk_req_c2.port);
        tracker_takes++;
        taken_per_port[port]++;
        if (expected_req[port].size() == 0) begin
          check(1'b0, $sformatf("unexpected request from port %0d", port));
        end else begin
          cha_ing_req_t want;
          want = expected_req[port].pop_front();
          check(ing_trk_req_c2 == want, $sformatf(
                "port %0d request %p, expected %p", port, ing_trk_req_c2, want));
        end
      end
      if (ing_trk_req_valid_c2) cycles_busy++;
      if (ing_rsp_valid_q) begin
        int port;
        port = int'(ing_rsp_q.port);
        if (expected_rsp[port].size() == 0) begin
          check(1'b0, $sformatf("unexpected response from port %0d", port));
        end else begin
          check(ing_rsp_q == expected_rsp[port].pop_front(), "response payload");
        end
      end
      // Each beat of a pair must be the next one its port sent, so a port's order is kept
      if ((ing_dbuf_wr_valid_q != '0) && dbuf_ing_wr_ready_q) begin
        if (ing_dbuf_wr_valid_q == '1) dat_pairs_out++;
        for (int bank = 0; bank < BEATS; bank++) begin
          if (ing_dbuf_wr_valid_q[bank]) begin
            int port;
            port = -1;
            for (int candidate = 0; candidate < NUM_PORTS; candidate++) begin
              if (expected_dat[candidate].size() != 0 &&
                  expected_dat[candidate][0] == ing_dbuf_wr_q[bank]) begin
                port = candidate;
              end
            end
            check(port >= 0, $sformatf(
                  "stream %0d beat matches the head of one port's expected beats", bank));
            check(int'(ing_dbuf_wr_q[bank].beat) == bank, $sformatf(
                  "stream %0d carries beat %0d", bank, ing_dbuf_wr_q[bank].beat));
            if (port >= 0) void'(expected_dat[port].pop_front());
            dat_beats_out++;
          end
        end
      end
      for (int lane = 0; lane < ING_ERR_LANES; lane++) begin
        if (ing_err_valid[lane]) begin
          cha_err_e code;
          code = ing_err[lane].code;
          if (code == ERR_NO_CREDIT) check_credit_record(lane);
          check(int'(ing_err[lane].port) == lane_port(lane), $sformatf(
                "lane %0d record names port %0d", lane, ing_err[lane].port));
          if (records_seen.exists(code)) records_seen[code]++;
          else records_seen[code] = 1;
          if (!expected_err.exists(code) || expected_err[code] == 0) begin
            check(1'b0, $sformatf(
                  "unexpected error record %s from port %0d", code.name(), ing_err[lane].port));
          end else begin
            expected_err[code]--;
          end
        end
      end
      for (int region = 0; region < NUM_REGIONS; region++) begin
        update_home_count(region);
        if (region_credit[region]) begin
          credits_seen[region]++;
          credits_held[region]++;
        end
        stale_pulses[region] += int'(ing_reg_stale_drop[region]);
        isolated_pulses[region] += int'(ing_reg_isolated_drop[region]);
      end
    end
  end

  always @(posedge clk) begin
    #1;
    trk_ing_req_ready_c2 = !tracker_stall && (tracker_random ? ($urandom_range(3) != 0) : 1'b1);
    dbuf_ing_wr_ready_q  = dbuf_random ? ($urandom_range(2) != 0) : 1'b1;
  end

  // Port that a lane's records must name; the request check lane may name any port
  function automatic int lane_port(int lane);
    int port;
    port = -1;
    if (lane >= ING_LANE_DAT) port = lane - ING_LANE_DAT;
    else if (lane >= ING_LANE_RSP) port = lane - ING_LANE_RSP;
    else if (lane >= ING_LANE_REQ) port = lane - ING_LANE_REQ;
    else port = int'(ing_err[lane].port);
    return port;
  endfunction

  // Tracker allocation: the tracker shows a random entry for the request handed over in
  // each cycle, and now and then starts a walk or victim entry that has no requester
  always @(posedge clk) begin
    int entry;
    int other;
    logic [TXN_ID_W-1:0] txn_id;
    bit handed;
    handed = rst_n && ing_trk_req_valid_c2 && trk_ing_req_ready_c2;
    entry  = trk_ing_alloc_idx;
    other  = -1;
    for (int trk = 0; trk < NUM_TRACKERS; trk++) if (trk_ing_no_requester[trk]) other = trk;
    txn_id = ing_trk_req_c2.txn_id;
    if (handed && tracker_alloc) begin
      fork
        automatic int e = entry;
        automatic logic [TXN_ID_W-1:0] t = txn_id;
        begin
          #1;
          alloc_checks++;
          check(ing_mem_txn_id[e] == t, $sformatf(
                "tracker %0d holds transaction ID %0d, expected %0d", e, ing_mem_txn_id[e], t));
        end
      join_none
    end
    if (other >= 0) begin
      fork
        automatic int e = other;
        begin
          #1;
          check(ing_mem_txn_id[e] == '0, $sformatf(
                "tracker %0d started without a requester holds transaction ID %0d",
                e,
                ing_mem_txn_id[e]
                ));
        end
      join_none
    end
    #1;
    trk_ing_alloc_idx = cha_trk_t'($urandom_range(NUM_TRACKERS - 1));
    trk_ing_no_requester = '0;
    if ($urandom_range(3) == 0) begin
      other = $urandom_range(NUM_TRACKERS - 1);
      if (other != int'(trk_ing_alloc_idx)) trk_ing_no_requester[other] = 1'b1;
    end
  end

  function automatic void expect_error(cha_err_e code);
    if (expected_err.exists(code)) expected_err[code]++;
    else expected_err[code] = 1;
  endfunction

  // A checked request is logged as soon as it wins arbitration
  function automatic void expect_request(int port, cha_req_t request);
    cha_ing_req_t want;
    want = expected_out(port, request);
    expected_req[port].push_back(want);
    if (want.error != ERR_NONE) expect_error(want.error);
  endfunction

  function automatic bit errors_pending();
    foreach (expected_err[code]) begin
      if (expected_err[code] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction


  // Credit count of this cycle: zero while isolated or failed, full in the first cycle of an
  // enable's epoch
  function automatic int count_now(int region);
    if ((rcm_state[region] != REGION_ACTIVE) && (rcm_state[region] != REGION_QUIESCING)) return 0;
    if (rcm_epoch[region] != count_epoch[region]) return REGION_CREDITS;
    return home_count[region];
  endfunction

  function automatic bit gate_open(int region);
    return sf_init_done
        && ((rcm_state[region] == REGION_ACTIVE) || (rcm_state[region] == REGION_QUIESCING));
  endfunction

  // Update the count from the events of this cycle, the arrival checked first
  task automatic update_home_count(int region);
    int count;
    bit taken;
    bit returned;
    count = count_now(region);
    check(int'(ing_reg_credit_count[region]) == count, $sformatf(
          "region %0d credit count %0d, expected %0d", region, ing_reg_credit_count[region], count
          ));
    credit_drops[region] += int'(ing_reg_credit_drop[region]);
    taken = port_req_valid[region] && gate_open(region) &&
        (port_req[region].epoch == rcm_epoch[region]) && (count > 0);
    returned = region_credit[region] && (refill_owed[region] == 0);
    if (rcm_epoch[region] != count_epoch[region]) begin
      refill_owed[region] = REGION_CREDITS;
    end else if (rcm_state[region] != REGION_ACTIVE) begin
      refill_owed[region] = 0;
    end else if (region_credit[region] && !returned) begin
      refill_owed[region]--;
    end
    home_count[region]  = count - int'(taken) + int'(returned);
    count_epoch[region] = rcm_epoch[region];
  endtask

  // A credit record names the region, and the address and ID of the dropped request
  task automatic check_credit_record(int lane);
    int region;
    cha_req_t dropped;
    region = lane - ING_LANE_REQ;
    if (lane < ING_LANE_REQ || region >= NUM_REGIONS || credit_dropped[region].size() == 0) begin
      check(1'b0, $sformatf("unexpected ERR_NO_CREDIT record on lane %0d", lane));
      return;
    end
    dropped = credit_dropped[region].pop_front();
    check((ing_err[lane].addr == dropped.addr) && (ing_err[lane].txn_id == dropped.txn_id),
          $sformatf(
          "region %0d credit record addr 0x%0h ID %0d, expected 0x%0h ID %0d",
          region,
          ing_err[lane].addr,
          ing_err[lane].txn_id,
          dropped.addr,
          dropped.txn_id
          ));
  endtask

  // Region request sent with or without a credit, expected as the port checks decide
  // Returns 1 if the request is expected to enter the FIFO.
  function automatic bit expect_region(int region, cha_req_t request);
    if (!gate_open(region)) begin
      expect_error(ERR_ISOLATED);
    end else if (request.epoch != rcm_epoch[region]) begin
      expect_error(ERR_STALE_EPOCH);
    end else if (count_now(region) == 0) begin
      expect_error(ERR_NO_CREDIT);
      credit_dropped[region].push_back(request);
    end else begin
      expect_request(region, request);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Host request driver
  task automatic send_host(cha_req_t request);
    port_req_valid[HOST_PORT] = 1'b1;
    port_req[HOST_PORT] = request;
    @(negedge clk);
    while (!host_req_ready) @(negedge clk);
    @(posedge clk);
    #1;
    host_takes++;
    port_req_valid[HOST_PORT] = 1'b0;
  endtask

  // Region request, sent with a credit
  task automatic send_region(int region, cha_req_t request);
    port_req_valid[region] = 1'b1;
    port_req[region] = request;
    credits_held[region]--;
    @(posedge clk);
    #1;
    port_req_valid[region] = 1'b0;
  endtask

  task automatic send_rsp(int port, cha_rsp_t response);
    port_rsp_valid[port] = 1'b1;
    port_rsp[port] = response;
    @(negedge clk);
    while (!port_rsp_ready[port]) @(negedge clk);
    @(posedge clk);
    #1;
    port_rsp_valid[port] = 1'b0;
  endtask

  // Region request sent whether or not the region holds a credit
  task automatic send_unchecked(int region, cha_req_t request, output bit taken);
    taken = expect_region(region, request);
    port_req_valid[region] = 1'b1;
    port_req[region] = request;
    // A message of an earlier epoch spent a credit of that epoch, which the region no longer counts
    if (credits_held[region] > 0 && request.epoch == rcm_epoch[region]) credits_held[region]--;
    @(posedge clk);
    #1;
    port_req_valid[region] = 1'b0;
  endtask

  task automatic send_dat(int port, cha_dat_t beat);
    port_dat_valid[port] = 1'b1;
    port_dat[port] = beat;
    @(negedge clk);
    while (!port_dat_ready[port]) @(negedge clk);
    @(posedge clk);
    #1;
    port_dat_valid[port] = 1'b0;
  endtask

  // Advance whole cycles and leave the driving point just after the rising edge
  task automatic step(int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic enable_region(int region);
    @(posedge clk);
    #1;
    rcm_state[region] = REGION_ACTIVE;
    rcm_epoch[region] = rcm_epoch[region] + 1'b1;
    rcm_credit_refill[region] = 1'b1;
    credits_held[region] = 0;
    @(posedge clk);
    #1;
    rcm_credit_refill[region] = 1'b0;
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while (guard < 200) begin
      bit empty;
      empty = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (expected_req[port].size() != 0 || expected_rsp[port].size() != 0
            || expected_dat[port].size() != 0) begin
          empty = 1'b0;
        end
      end
      if (empty && !errors_pending()) break;
      step(1);
      guard++;
    end
    check(guard < 200, "every expected message arrived");
  endtask

  // Nothing is accepted before the filter clear ends
  task automatic test_init_closed();
    $display("ingress: closed during the filter clear");
    port_rsp_valid = '1;
    port_dat_valid = '1;
    port_req_valid[HOST_PORT] = 1'b1;
    repeat (20) begin
      @(negedge clk);
      check(
          !host_req_ready && (port_rsp_ready == '0) && (port_dat_ready == '0)
            && (region_credit == '0),
          "no ready or credit during the clear");
    end
    @(posedge clk);
    #1;
    port_rsp_valid = '0;
    port_dat_valid = '0;
    port_req_valid[HOST_PORT] = 1'b0;
  endtask

  // Host stream at full rate, with legal and illegal requests
  task automatic test_host_stream();
    int start_takes;
    int start_cycle;
    $display("ingress: host stream");
    start_takes = tracker_takes;
    start_cycle = cycle;
    for (int serial = 0; serial < 200; serial++) begin
      cha_req_t request;
      request = make_request(HOST_PORT, serial, (serial % 7) != 3);
      expect_request(HOST_PORT, request);
      send_host(request);
    end
    wait_drained();
    check(tracker_takes - start_takes == 200, "every host request reached the tracker");
    check(cycle - start_cycle < 215, $sformatf(
          "host stream took %0d cycles for 200 requests", cycle - start_cycle));
  endtask

  // Credits, FIFO drain and credit return
  task automatic test_region_credits();
    int credits_total;
    int credits_before;
    $display("ingress: region credits");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      rcm_window[region][0] = '{enable: 1'b1, base: cha_line_t'(0), limit: '1};
      rcm_window[region][1] = '0;
      enable_region(region);
    end
    step(REGION_CREDITS + 4);
    for (int region = 0; region < NUM_REGIONS; region++) begin
      check(credits_seen[region] == REGION_CREDITS, $sformatf(
            "region %0d got %0d credits after enable", region, credits_seen[region]));
    end

    // Fill every FIFO with the tracker stalled
    tracker_random = 1'b0;
    tracker_stall  = 1'b1;
    for (int serial = 0; serial < REGION_CREDITS; serial++) begin
      for (int region = 0; region < NUM_REGIONS; region++) begin
        cha_req_t request;
        request = make_request(region, serial, 1'b1);
        expect_request(region, request);
        port_req_valid[region] = 1'b1;
        port_req[region] = request;
        credits_held[region]--;
      end
      @(posedge clk);
      #1;
      port_req_valid[NUM_REGIONS-1:0] = '0;
    end
    step(3);
    check(ing_rcm_idle == '0, "regions with queued requests are not idle");
    // Only the request moved into stage c2 has left a FIFO
    credits_total = 0;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      credits_total += credits_seen[region] - REGION_CREDITS;
    end
    check(credits_total == 1, $sformatf(
          "%0d credits returned with the tracker stalled", credits_total));

    // Quiesce region 0: its FIFO drains without credits
    rcm_state[0]   = REGION_QUIESCING;
    credits_before = credits_seen[0];
    tracker_stall  = 1'b0;
    wait_drained();
    step(4);
    check(credits_seen[0] == credits_before, "no credit returned while quiescing");
    for (int region = 1; region < NUM_REGIONS; region++) begin
      check(credits_seen[region] == 2 * REGION_CREDITS, $sformatf(
            "region %0d got its credits back (%0d)", region, credits_seen[region]));
    end
    check(ing_rcm_idle == '1, "every region idle after the drain");
    rcm_state[0] = REGION_ISOLATED;
  endtask

  // Stale epoch and isolated drops, with the error records
  task automatic test_region_drops();
    cha_req_t request;
    int taken_before;
    int stale_before;
    int isolated_before;
    $display("ingress: stale and isolated drops");
    stale_before = stale_pulses[1];
    request = make_request(1, 50, 1'b1);
    request.epoch = rcm_epoch[1] - 1'b1;
    expect_error(ERR_STALE_EPOCH);
    send_region(1, request);
    isolated_before = isolated_pulses[0];
    request = make_request(0, 51, 1'b1);
    expect_error(ERR_ISOLATED);
    send_region(0, request);
    step(4);
    check(stale_pulses[1] == stale_before + 1, "one stale drop counted");
    check(isolated_pulses[0] == isolated_before + 1, "one isolated drop counted");
    wait_drained();

    // A request in the cycle the region fails is dropped, and the queue is flushed
    taken_before = taken_per_port[FAIL_REGION];
    // The first request is already in stage c2 when the region fails and still goes to the
    // tracker, which knows the region's state; the queued ones are flushed.
    enable_region(FAIL_REGION);
    step(REGION_CREDITS + 2);
    tracker_stall = 1'b1;
    for (int serial = 0; serial < FAIL_QUEUED; serial++) begin
      request = make_request(FAIL_REGION, 60 + serial, 1'b1);
      if (serial == 0) expect_request(FAIL_REGION, request);
      send_region(FAIL_REGION, request);
    end
    step(2);
    #1;
    request = make_request(FAIL_REGION, 70, 1'b1);
    port_req_valid[FAIL_REGION] = 1'b1;
    port_req[FAIL_REGION] = request;
    rcm_state[FAIL_REGION] = REGION_FAILED;
    expect_error(ERR_ISOLATED);
    @(posedge clk);
    #1;
    port_req_valid[FAIL_REGION] = 1'b0;
    tracker_stall = 1'b0;
    step(10);
    check(taken_per_port[FAIL_REGION] == taken_before + 1,
          "queued requests of a failed region are flushed");
    check(ing_rcm_idle[FAIL_REGION], "failed region idle after the flush");
    wait_drained();
  endtask

  // Inbound responses
  task automatic test_responses();
    $display("ingress: responses");
    for (int serial = 0; serial < 20; serial++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        cha_rsp_t response;
        cha_ing_rsp_t want;
        response = '0;
        response.opcode = (serial % 2 == 0) ? RSP_ACK : RSP_SNP_ACK;
        response.trk_id = TXN_ID_W'((serial * 7 + port) % NUM_TRACKERS);
        response.epoch = (port < NUM_REGIONS) ? rcm_epoch[port] : '0;
        want.port = cha_port_t'(port);
        want.opcode = response.opcode;
        want.trk = cha_trk_t'(response.trk_id);
        if (port == HOST_PORT || rcm_state[port] == REGION_ACTIVE) begin
          expected_rsp[port].push_back(want);
        end else begin
          expect_error(ERR_ISOLATED);
        end
        fork
          automatic int p = port;
          automatic cha_rsp_t r = response;
          send_rsp(p, r);
        join_none
      end
      wait fork;
      step(8);
    end
    wait_drained();
  endtask

  // Inbound data, expected or not
  task automatic test_data();
    $display("ingress: data");
    dbuf_random = 1'b1;
    for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
      trk_ing_dat_expect[slot] = (slot % 3 == 0);
      trk_ing_dat_port[slot]   = cha_port_t'(slot % NUM_PORTS);
      snp_ing_dat_expect[slot] = (slot % 3 == 1);
      snp_ing_dat_port[slot]   = cha_port_t'((slot + 1) % NUM_PORTS);
    end
    for (int serial = 0; serial < 40; serial++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        cha_dat_t beat;
        int slot;
        bit expected;
        slot = (serial * 5 + port * 3) % NUM_TRACKERS;
        beat = '0;
        beat.trk_id = TXN_ID_W'(slot);
        beat.beat = BEAT_W'(serial);
        beat.byte_en = BE_W'({$urandom(), $urandom()});
        beat.poison = POISON_W'($urandom());
        beat.data = DATA_W'({$urandom(), $urandom(), $urandom()});
        beat.epoch = (port < NUM_REGIONS) ? rcm_epoch[port] : '0;
        expected = (trk_ing_dat_expect[slot] && trk_ing_dat_port[slot] == cha_port_t'(port))
            || (snp_ing_dat_expect[slot] && snp_ing_dat_port[slot] == cha_port_t'(port));
        if (port < NUM_REGIONS && rcm_state[port] != REGION_ACTIVE) begin
          expect_error(ERR_ISOLATED);
        end else if (expected) begin
          expected_dat[port].push_back('{slot: cha_trk_t'(slot), beat: beat.beat,
                                       byte_en: beat.byte_en, poison: beat.poison,
                                       data: beat.data});
        end else begin
          expect_error(ERR_UNEXP_DATA);
        end
        fork
          automatic int p = port;
          automatic cha_dat_t b = beat;
          send_dat(p, b);
        join_none
      end
      wait fork;
      step(8);
    end
    wait_drained();
    dbuf_random = 1'b0;
  endtask

  // Keep one port's data valid, beat after beat, until every beat is taken
  task automatic send_dat_stream(int port, cha_dat_t beats[$]);
    foreach (beats[index]) begin
      port_dat_valid[port] = 1'b1;
      port_dat[port] = beats[index];
      @(negedge clk);
      while (!port_dat_ready[port]) @(negedge clk);
      @(posedge clk);
      #1;
    end
    port_dat_valid[port] = 1'b0;
  endtask

  // Every port streams whole lines at once; the two streams carry two beats in most cycles
  // Each tracker expects one line, so a port sends one line for each tracker that expects its data.
  task automatic test_data_streams();
    localparam real RATE_TARGET = 1.8;
    int beats_before;
    int pairs_before;
    int start_cycle;
    int lines_total;
    real rate;
    $display("ingress: five ports stream one line per tracker into the two beat streams");
    for (int region = 0; region < NUM_REGIONS; region++) begin
      if (rcm_state[region] != REGION_ACTIVE) enable_region(region);
    end
    // End every expectation for a cycle, so each tracker starts a new one
    trk_ing_dat_expect = '0;
    snp_ing_dat_expect = '0;
    step(1);
    for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
      if (slot % 2 == 0) begin
        trk_ing_dat_expect[slot] = 1'b1;
        trk_ing_dat_port[slot]   = cha_port_t'((slot / 2) % NUM_PORTS);
      end else begin
        snp_ing_dat_expect[slot] = 1'b1;
        snp_ing_dat_port[slot]   = cha_port_t'((slot / 2 + 2) % NUM_PORTS);
      end
    end
    beats_before = dat_beats_out;
    pairs_before = dat_pairs_out;
    start_cycle = cycle;
    lines_total = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cha_dat_t beats[$];
      int slots[$];
      for (int slot = 0; slot < NUM_TRACKERS; slot++) begin
        if ((trk_ing_dat_expect[slot] && trk_ing_dat_port[slot] == cha_port_t'(port)) ||
            (snp_ing_dat_expect[slot] && snp_ing_dat_port[slot] == cha_port_t'(port)))
          slots.push_back(slot);
      end
      lines_total += slots.size();
      foreach (slots[line]) begin
        for (int beat_num = 0; beat_num < BEATS; beat_num++) begin
          cha_dat_t beat;
          beat = '0;
          beat.trk_id = TXN_ID_W'(slots[line]);
          beat.beat = BEAT_W'(beat_num);
          beat.byte_en = BE_W'({$urandom(), $urandom()});
          beat.poison = POISON_W'($urandom());
          beat.data = DATA_W'({$urandom(), $urandom(), $urandom(), port});
          beat.epoch = (port < NUM_REGIONS) ? rcm_epoch[port] : '0;
          expected_dat[port].push_back('{slot: cha_trk_t'(beat.trk_id), beat: beat.beat,
                                       byte_en: beat.byte_en, poison: beat.poison,
                                       data: beat.data});
          beats.push_back(beat);
        end
      end
      fork
        automatic int p = port;
        automatic cha_dat_t line_beats[$] = beats;
        send_dat_stream(p, line_beats);
      join_none
    end
    wait fork;
    wait_drained();
    rate = real'(dat_beats_out - beats_before) / real'(cycle - start_cycle);
    $display("ingress: %0d beats in %0d cycles (%0.2f a cycle), %0d pairs with two beats",
             dat_beats_out - beats_before, cycle - start_cycle, rate,
             dat_pairs_out - pairs_before);
    check(dat_beats_out - beats_before == 2 * lines_total, "every streamed beat arrived");
    check(rate >= RATE_TARGET, $sformatf("at least %0.1f beats a cycle", RATE_TARGET));
    trk_ing_dat_expect = '0;
    snp_ing_dat_expect = '0;
  endtask

  // A second beat with a beat number already received is dropped as unexpected, both right
  // behind the first and once the first has gone on, and a new expectation takes it again
  task automatic test_data_copies();
    localparam int unsigned COPY_SLOT = 5;
    cha_dat_t line_beats[$];
    cha_dat_t beat;
    $display("ingress: copies of received beats");
    if (rcm_state[1] != REGION_ACTIVE) enable_region(1);
    trk_ing_dat_expect = '0;
    snp_ing_dat_expect = '0;
    step(1);
    for (int round = 0; round < 2; round++) begin
      int port;
      port = (round == 0) ? 1 : HOST_PORT;
      if (round == 0) begin
        trk_ing_dat_expect[COPY_SLOT] = 1'b1;
        trk_ing_dat_port[COPY_SLOT]   = cha_port_t'(port);
      end else begin
        snp_ing_dat_expect[COPY_SLOT] = 1'b1;
        snp_ing_dat_port[COPY_SLOT]   = cha_port_t'(port);
      end
      line_beats.delete();
      for (int copy = 0; copy < 3; copy++) begin
        beat = '0;
        beat.trk_id = TXN_ID_W'(COPY_SLOT);
        beat.beat = (copy == 2) ? BEAT_W'(1) : BEAT_W'(0);
        beat.byte_en = '1;
        beat.data = DATA_W'({$urandom(), $urandom(), copy});
        beat.epoch = (port < NUM_REGIONS) ? rcm_epoch[port] : '0;
        if (copy == 1) begin
          expect_error(ERR_UNEXP_DATA);
        end else begin
          expected_dat[port].push_back('{slot: cha_trk_t'(COPY_SLOT), beat: beat.beat,
                                       byte_en: beat.byte_en, poison: beat.poison,
                                       data: beat.data});
        end
        line_beats.push_back(beat);
      end
      send_dat_stream(port, line_beats);
      wait_drained();

      // Copies of both beats long after the line arrived
      for (int beat_num = 0; beat_num < BEATS; beat_num++) begin
        beat.beat = BEAT_W'(beat_num);
        expect_error(ERR_UNEXP_DATA);
        send_dat(port, beat);
      end
      wait_drained();

      // A new expectation of the tracker takes beat 0 again
      trk_ing_dat_expect = '0;
      snp_ing_dat_expect = '0;
      step(1);
      trk_ing_dat_expect[COPY_SLOT] = 1'b1;
      trk_ing_dat_port[COPY_SLOT]   = cha_port_t'(port);
      beat.beat = '0;
      expected_dat[port].push_back('{slot: cha_trk_t'(COPY_SLOT), beat: beat.beat,
                                   byte_en: beat.byte_en, poison: beat.poison, data: beat.data});
      send_dat(port, beat);
      wait_drained();
      trk_ing_dat_expect = '0;
      snp_ing_dat_expect = '0;
      step(1);
    end
  endtask

  // Responses and data beats with a stale epoch are dropped, counted and logged
  task automatic test_stale_messages();
    int stale_before;
    cha_rsp_t response;
    cha_dat_t beat;
    $display("ingress: stale responses and data");
    if (rcm_state[0] != REGION_ACTIVE) enable_region(0);
    stale_before = stale_pulses[0];
    for (int serial = 0; serial < 3; serial++) begin
      response = '0;
      response.opcode = RSP_SNP_ACK;
      response.trk_id = TXN_ID_W'(serial);
      response.epoch = rcm_epoch[0] + 1'b1;
      expect_error(ERR_STALE_EPOCH);
      send_rsp(0, response);
      beat = '0;
      beat.trk_id = TXN_ID_W'(serial);
      beat.epoch = rcm_epoch[0] - 1'b1;
      expect_error(ERR_STALE_EPOCH);
      send_dat(0, beat);
      step(8);
    end
    wait_drained();
    check(stale_pulses[0] == stale_before + 6, $sformatf(
          "six stale messages counted (%0d)", stale_pulses[0] - stale_before));
  endtask

  // Five sources at once with a random tracker
  task automatic test_mixed();
    $display("ingress: all sources with a random tracker");
    enable_region(0);
    enable_region(FAIL_REGION);
    tracker_random = 1'b1;
    for (int round = 0; round < 60; round++) begin
      for (int region = 0; region < NUM_REGIONS; region++) begin
        if (credits_held[region] > 0 && $urandom_range(3) != 0) begin
          cha_req_t request;
          request = make_request(region, 100 + round, (round % 5) != 2);
          expect_request(region, request);
          port_req_valid[region] = 1'b1;
          port_req[region] = request;
          credits_held[region]--;
        end
      end
      if (host_req_ready && $urandom_range(3) != 0) begin
        cha_req_t request;
        request = make_request(HOST_PORT, 300 + round, 1'b1);
        expect_request(HOST_PORT, request);
        port_req_valid[HOST_PORT] = 1'b1;
        port_req[HOST_PORT] = request;
      end
      @(posedge clk);
      #1;
      port_req_valid = '0;
    end
    tracker_random = 1'b0;
    wait_drained();
  endtask

  // A flood of errors on every channel of every port, every cycle, loses no record and no count
  task automatic test_error_flood();
    int stale_before[NUM_REGIONS];
    int isolated_before[NUM_REGIONS];
    int records_before[cha_err_e];
    int cycles;
    cycles = 64;
    $display("ingress: errors on every channel of every port for %0d cycles", cycles);
    for (int region = 0; region < FAIL_REGION; region++) begin
      if (rcm_state[region] != REGION_ACTIVE) enable_region(region);
    end
    rcm_state[FAIL_REGION] = REGION_ISOLATED;
    trk_ing_dat_expect = '0;
    snp_ing_dat_expect = '0;
    foreach (stale_pulses[region]) stale_before[region] = stale_pulses[region];
    foreach (isolated_pulses[region]) isolated_before[region] = isolated_pulses[region];
    records_before = records_seen;
    for (int serial = 0; serial < cycles; serial++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        cha_req_t request;
        cha_rsp_t response;
        cha_dat_t beat;
        bit stale;
        bit open;
        open  = (port == HOST_PORT) || (rcm_state[port] == REGION_ACTIVE);
        stale = (port < NUM_REGIONS) && open;
        if (port < NUM_REGIONS) begin
          request = make_request(port, serial, 1'b1);
          request.epoch = rcm_epoch[port] + 2'd2;
          port_req_valid[port] = 1'b1;
          port_req[port] = request;
          expect_error(stale ? ERR_STALE_EPOCH : ERR_ISOLATED);
        end
        response = '0;
        response.opcode = RSP_ACK;
        response.trk_id = stale ? TXN_ID_W'(serial % NUM_TRACKERS) : TXN_ID_W'(NUM_TRACKERS + serial);
        response.epoch = (port < NUM_REGIONS) ? rcm_epoch[port] + 2'd1 : '0;
        port_rsp_valid[port] = 1'b1;
        port_rsp[port] = response;
        if (port == HOST_PORT) expect_error(ERR_UNEXP_RSP);
        else expect_error(stale ? ERR_STALE_EPOCH : ERR_ISOLATED);
        beat = '0;
        beat.trk_id = TXN_ID_W'(serial % NUM_TRACKERS);
        beat.epoch = (port < NUM_REGIONS) ? rcm_epoch[port] + 2'd3 : '0;
        port_dat_valid[port] = 1'b1;
        port_dat[port] = beat;
        if (port == HOST_PORT) expect_error(ERR_UNEXP_DATA);
        else expect_error(stale ? ERR_STALE_EPOCH : ERR_ISOLATED);
      end
      @(negedge clk);
      check(&port_rsp_ready && &port_dat_ready, "dropped messages are taken every cycle");
      step(1);
    end
    port_req_valid = '0;
    port_rsp_valid = '0;
    port_dat_valid = '0;
    wait_drained();
    for (int region = 0; region < NUM_REGIONS; region++) begin
      bit stale;
      stale = (rcm_state[region] == REGION_ACTIVE);
      check(
          stale_pulses[region] - stale_before[region] == (stale ? 3 * cycles : 0), $sformatf(
          "region %0d stale drops counted %0d", region, stale_pulses[region] - stale_before[region]
          ));
      check(isolated_pulses[region] - isolated_before[region] == (stale ? 0 : 3 * cycles),
            $sformatf(
            "region %0d isolated drops counted %0d",
            region,
            isolated_pulses[region] - isolated_before[region]
            ));
    end
    begin
      int total;
      total = 0;
      foreach (records_seen[code]) begin
        total += records_seen[code] - (records_before.exists(code) ? records_before[code] : 0);
      end
      check(total == (3 * NUM_PORTS - 1) * cycles, $sformatf(
            "%0d records for %0d error events", total, (3 * NUM_PORTS - 1) * cycles));
    end
  endtask

  // The transaction ID of each handed-over request is kept for its tracker
  task automatic test_txn_table();
    int checks_before;
    $display("ingress: transaction ID of each tracker");
    checks_before  = alloc_checks;
    tracker_random = 1'b1;
    for (int serial = 0; serial < 100; serial++) begin
      cha_req_t request;
      request = make_request(HOST_PORT, serial, 1'b1);
      request.txn_id = TXN_ID_W'($urandom());
      expect_request(HOST_PORT, request);
      send_host(request);
    end
    wait_drained();
    step(3);
    tracker_random = 1'b0;
    check(alloc_checks - checks_before >= 100, $sformatf(
          "%0d of 100 allocations checked", alloc_checks - checks_before));
  endtask

  // Isolate a drained region and enable it, then wait for its credits
  task automatic restart_region(int region);
    wait_drained();
    rcm_state[region] = REGION_ISOLATED;
    step(1);
    enable_region(region);
    step(REGION_CREDITS + 2);
    check(credits_held[region] == REGION_CREDITS, $sformatf(
          "region %0d holds %0d credits after enable", region, credits_held[region]));
  endtask

  // Send requests one a cycle, and return how many the port was expected to drop
  task automatic send_burst(int region, int count, int serial, output int dropped);
    dropped = 0;
    for (int index = 0; index < count; index++) begin
      bit taken;
      send_unchecked(region, make_request(region, serial + index, 1'b1), taken);
      dropped += int'(!taken);
    end
  endtask

  // Spend every credit behind a stalled tracker, including the one returned by stage c2
  task automatic fill_region(int region, int serial, output int sent);
    sent = 0;
    do begin
      while (credits_held[region] > 0) begin
        bit taken;
        send_unchecked(region, make_request(region, serial + sent, 1'b1), taken);
        check(taken, "a request sent with a credit enters the FIFO");
        sent++;
      end
      step(4);
    end while (credits_held[region] > 0);
  endtask

  task automatic check_credit_drops(int region, int drops_before, int expected, string what);
    check(credit_drops[region] - drops_before == expected, $sformatf(
          "%s: %0d requests of region %0d counted as dropped, expected %0d",
          what,
          credit_drops[region] - drops_before,
          region,
          expected
          ));
  endtask

  // Requests beyond the credits of an active region, with the FIFO full and with it empty
  task automatic test_credit_overrun_active();
    int region;
    int drops_before;
    int taken_before;
    int dropped;
    int sent;
    region = 1;
    $display("ingress: requests beyond the credits of an active region");
    restart_region(region);

    // Fill the FIFO behind a stalled tracker, then send four more
    drops_before  = credit_drops[region];
    taken_before  = taken_per_port[region];
    tracker_stall = 1'b1;
    fill_region(region, 500, sent);
    check(sent == REGION_CREDITS + 1, $sformatf(
          "%0d requests fill stage c2 and the FIFO, expected %0d", sent, REGION_CREDITS + 1));
    check(ing_reg_credit_count[region] == '0, "no credit counted with the FIFO full");
    send_burst(region, 4, 520, dropped);
    check(dropped == 4, $sformatf("%0d of 4 requests on a full FIFO dropped", dropped));
    step(2);
    check_credit_drops(region, drops_before, 4, "full FIFO");
    tracker_stall = 1'b0;
    wait_drained();
    check(taken_per_port[region] - taken_before == sent, $sformatf(
          "%0d requests reached the tracker, expected %0d",
          taken_per_port[region] - taken_before,
          sent
          ));

    // Spend the enable's credits before any has arrived, so the FIFO drains while the count is 0
    wait_drained();
    rcm_state[region] = REGION_ISOLATED;
    step(1);
    drops_before = credit_drops[region];
    rcm_state[region] = REGION_ACTIVE;
    rcm_epoch[region] = rcm_epoch[region] + 1'b1;
    rcm_credit_refill[region] = 1'b1;
    credits_held[region] = 0;
    begin
      bit taken;
      send_unchecked(region, make_request(region, 540, 1'b1), taken);
      check(taken, "a request in the first cycle of a new epoch is checked against the full count");
    end
    rcm_credit_refill[region] = 1'b0;
    send_burst(region, REGION_CREDITS + 3, 541, dropped);
    check(dropped >= 2, $sformatf("%0d requests dropped after the enable's credits", dropped));
    step(2);
    check_credit_drops(region, drops_before, dropped, "after an enable");
    wait_drained();
    step(REGION_CREDITS * 2);
  endtask

  // A request that arrives with the count at 0 in the cycle a credit returns is dropped
  task automatic test_credit_same_cycle();
    int region;
    int drops_before;
    int guard;
    int sent;
    bit taken;
    region = OTHER_REGION;
    $display("ingress: request without a credit in the cycle a credit returns");
    restart_region(region);
    tracker_stall = 1'b1;
    fill_region(region, 560, sent);
    check(credits_held[region] == 0 && ing_reg_credit_count[region] == '0,
          "region and home count no credit");

    // Let the tracker take one request, then send in the cycle of the credit pulse
    drops_before  = credit_drops[region];
    tracker_stall = 1'b0;
    step(1);
    tracker_stall = 1'b1;
    guard = 0;
    while (!region_credit[region] && guard < 10) begin
      step(1);
      guard++;
    end
    check(region_credit[region], "a credit pulse follows the tracker's take");
    send_unchecked(region, make_request(region, 580, 1'b1), taken);
    check(!taken, "request in the pulse cycle expected dropped");
    check_credit_drops(region, drops_before, 1, "same-cycle return");
    check(ing_reg_credit_count[region] == CREDIT_W'(1), "the returned credit counts next cycle");
    send_unchecked(region, make_request(region, 581, 1'b1), taken);
    check(taken, "request after the pulse enters the FIFO");
    tracker_stall = 1'b0;
    wait_drained();
    step(REGION_CREDITS * 2);
  endtask

  // A stale request takes no credit
  task automatic test_credit_stale();
    int region;
    int drops_before;
    int dropped;
    int count;
    int sent;
    cha_req_t request;
    bit taken;
    region = OTHER_REGION;
    $display("ingress: a stale request takes no credit");
    restart_region(region);
    count = credits_held[region];
    drops_before = credit_drops[region];
    tracker_stall = 1'b1;
    request = make_request(region, 600, 1'b1);
    request.epoch = rcm_epoch[region] - 1'b1;
    send_unchecked(region, request, taken);
    check(int'(ing_reg_credit_count[region]) == count, "count unchanged by a stale request");
    sent = 0;
    while (credits_held[region] > 0) begin
      send_unchecked(region, make_request(region, 601 + sent, 1'b1), taken);
      check(taken, "every credit is still usable after a stale request");
      sent++;
    end
    send_burst(region, 1, 620, dropped);
    check(dropped == 1, "a request beyond the credits after a stale one is dropped");
    step(2);
    check_credit_drops(region, drops_before, 1, "stale");
    tracker_stall = 1'b0;
    wait_drained();
    step(REGION_CREDITS * 2);
  endtask

  // Requests beyond the credits of a quiescing region
  task automatic test_credit_overrun_quiesce();
    int region;
    int drops_before;
    int seen_before;
    int dropped;
    int held;
    region = 1;
    $display("ingress: requests beyond the credits of a quiescing region");
    restart_region(region);
    tracker_random = 1'b1;
    rcm_state[region] = REGION_QUIESCING;
    held = credits_held[region];
    drops_before = credit_drops[region];
    seen_before = credits_seen[region];
    send_burst(region, held + 4, 620, dropped);
    check(dropped == 4, $sformatf("%0d of %0d requests dropped while quiescing", dropped, held + 4
          ));
    wait_drained();
    step(4);
    tracker_random = 1'b0;
    check_credit_drops(region, drops_before, 4, "quiescing");
    check(credits_seen[region] == seen_before, "no credit returned while quiescing");
    check(ing_reg_credit_count[region] == '0, "quiesced region counts no credit");

    // Isolation keeps the count, and an enable loads it full
    rcm_state[region] = REGION_ISOLATED;
    step(2);
    check(ing_reg_credit_count[region] == '0, "isolated region keeps its count");
    @(posedge clk);
    #1;
    rcm_state[region] = REGION_ACTIVE;
    rcm_epoch[region] = rcm_epoch[region] + 1'b1;
    rcm_credit_refill[region] = 1'b1;
    credits_held[region] = 0;
    #1;
    check(int'(ing_reg_credit_count[region]) == REGION_CREDITS,
          "count full in the cycle the new epoch appears");
    step(1);
    rcm_credit_refill[region] = 1'b0;
    step(REGION_CREDITS + 2);
  endtask

  // Quiesce, isolation and re-enable while the region keeps sending, with and without credits
  task automatic test_credit_reenable();
    int region;
    int drops_before;
    int expected_drops;
    region = 0;
    $display("ingress: re-enable in mid-traffic");
    restart_region(region);
    drops_before   = credit_drops[region];
    expected_drops = 0;
    tracker_random = 1'b1;
    for (int cycle_index = 0; cycle_index < 160; cycle_index++) begin
      bit taken;
      bit send;
      cha_req_t request;

      // Change the region's state at fixed points of the stream
      if (cycle_index == 40) rcm_state[region] = REGION_QUIESCING;
      if (cycle_index == 80) begin
        check(ing_rcm_idle[region], "quiescing region drained within 40 cycles");
        rcm_state[region] = REGION_ISOLATED;
      end
      if (cycle_index == 90) begin
        rcm_state[region] = REGION_ACTIVE;
        rcm_epoch[region] = rcm_epoch[region] + 1'b1;
        rcm_credit_refill[region] = 1'b1;
        credits_held[region] = 0;
      end
      if (cycle_index == 91) rcm_credit_refill[region] = 1'b0;

      // Send with a credit most of the time, and sometimes without one or with the old epoch
      send = (credits_held[region] > 0) ? ($urandom_range(3) != 0) : ($urandom_range(2) == 0);
      if (send) begin
        request = make_request(region, 700 + cycle_index, 1'b1);
        if ($urandom_range(9) == 0) request.epoch = rcm_epoch[region] - 1'b1;
        if (gate_open(region) && request.epoch == rcm_epoch[region] && count_now(region) == 0) begin
          expected_drops++;
        end
        send_unchecked(region, request, taken);
      end else begin
        step(1);
      end
    end
    tracker_random = 1'b0;
    wait_drained();
    step(4);
    check(expected_drops > 0, "the stream sent requests without a credit");
    check_credit_drops(region, drops_before, expected_drops, "re-enable in mid-traffic");
  endtask

  // A failure zeroes the count, and the enable after it loads it full
  task automatic test_credit_failure();
    int region;
    bit taken;
    region = FAIL_REGION;
    $display("ingress: failure zeroes the credit count");
    restart_region(region);
    send_unchecked(region, make_request(region, 900, 1'b1), taken);
    send_unchecked(region, make_request(region, 901, 1'b1), taken);
    wait_drained();
    check(ing_reg_credit_count[region] != '0, "count above zero before the failure");
    rcm_state[region] = REGION_FAILED;
    #1;
    check(ing_reg_credit_count[region] == '0, "count zero in the failure cycle");
    send_unchecked(region, make_request(region, 902, 1'b1), taken);
    step(4);
    check(ing_reg_credit_count[region] == '0, "count zero while failed");
    wait_drained();
    rcm_state[region] = REGION_ISOLATED;
    step(2);
    check(ing_reg_credit_count[region] == '0, "count stays zero after the failure");
    enable_region(region);
    check(int'(ing_reg_credit_count[region]) == REGION_CREDITS, "count full after the enable");
    step(REGION_CREDITS + 2);
    check(credits_held[region] == REGION_CREDITS, "credits sent after a failure and enable");
  endtask

  // Main sequence
  initial begin
    port_req_valid = '0;
    port_req = '0;
    port_rsp_valid = '0;
    port_rsp = '0;
    port_dat_valid = '0;
    port_dat = '0;
    rcm_state = '{default: REGION_ISOLATED};
    rcm_epoch = '0;
    rcm_window = '0;
    rcm_credit_refill = '0;
    sf_init_done = 1'b0;
    trk_ing_dat_expect = '0;
    trk_ing_dat_port = '0;
    snp_ing_dat_expect = '0;
    snp_ing_dat_port = '0;
    tracker_random = 1'b0;
    tracker_stall = 1'b0;
    dbuf_random = 1'b0;
    tracker_takes = 0;
    tracker_alloc = 1'b1;
    alloc_checks = 0;
    trk_ing_alloc_idx = '0;
    trk_ing_no_requester = '0;
    host_takes = 0;
    cycles_busy = 0;
    dat_beats_out = 0;
    dat_pairs_out = 0;
    for (int port = 0; port < NUM_PORTS; port++) taken_per_port[port] = 0;
    for (int region = 0; region < NUM_REGIONS; region++) begin
      credits_seen[region] = 0;
      credits_held[region] = 0;
      home_count[region] = 0;
      refill_owed[region] = 0;
      count_epoch[region] = '0;
      credit_drops[region] = 0;
      stale_pulses[region] = 0;
      isolated_pulses[region] = 0;
    end
    rst_n = 1'b0;
    step(3);
    #1;
    rst_n = 1'b1;

    test_init_closed();
    sf_init_done = 1'b1;
    test_host_stream();
    test_region_credits();
    test_region_drops();
    test_responses();
    test_data();
    test_data_streams();
    test_data_copies();
    test_stale_messages();
    test_mixed();
    test_txn_table();
    test_error_flood();
    test_credit_overrun_active();
    test_credit_same_cycle();
    test_credit_stale();
    test_credit_overrun_quiesce();
    test_credit_reenable();
    test_credit_failure();

    report_verdict("cha_ingress_tb");
    $finish;
  end

  // Watchdog
  initial begin
    step(MAX_CYCLES);
    $fatal(1, "TEST cha_ingress_tb FAILED: watchdog");
  end

endmodule
