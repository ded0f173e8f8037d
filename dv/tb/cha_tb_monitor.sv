// Port monitor feeding the reference model

module cha_tb_monitor
  import cha_pkg::*;
  import cha_tb_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       host_req_valid,
    input logic                                       host_req_ready,
    input cha_req_t                                   host_req,
    input logic                                       host_snp_valid,
    input logic                                       host_snp_ready,
    input cha_snp_t                                   host_snp,
    input logic                                       host_rsp_in_valid,
    input logic                                       host_rsp_in_ready,
    input cha_rsp_t                                   host_rsp_in,
    input logic                                       host_rsp_out_valid,
    input logic                                       host_rsp_out_ready,
    input cha_rsp_t                                   host_rsp_out,
    input logic                                       host_dat_in_valid,
    input logic                                       host_dat_in_ready,
    input cha_dat_t                                   host_dat_in,
    input logic                                       host_dat_out_valid,
    input logic                                       host_dat_out_ready,
    input cha_dat_t                                   host_dat_out,
    input logic        [NUM_REGIONS-1:0]              region_req_valid,
    input cha_req_t    [NUM_REGIONS-1:0]              region_req,
    input logic        [NUM_REGIONS-1:0]              region_credit,
    input logic        [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch,
    input logic        [NUM_REGIONS-1:0]              region_snp_valid,
    input logic        [NUM_REGIONS-1:0]              region_snp_ready,
    input cha_snp_t    [NUM_REGIONS-1:0]              region_snp,
    input logic        [NUM_REGIONS-1:0]              region_rsp_in_valid,
    input logic        [NUM_REGIONS-1:0]              region_rsp_in_ready,
    input cha_rsp_t    [NUM_REGIONS-1:0]              region_rsp_in,
    input logic        [NUM_REGIONS-1:0]              region_rsp_out_valid,
    input logic        [NUM_REGIONS-1:0]              region_rsp_out_ready,
    input cha_rsp_t    [NUM_REGIONS-1:0]              region_rsp_out,
    input logic        [NUM_REGIONS-1:0]              region_dat_in_valid,
    input logic        [NUM_REGIONS-1:0]              region_dat_in_ready,
    input cha_dat_t    [NUM_REGIONS-1:0]              region_dat_in,
    input logic        [NUM_REGIONS-1:0]              region_dat_out_valid,
    input logic        [NUM_REGIONS-1:0]              region_dat_out_ready,
    input cha_dat_t    [NUM_REGIONS-1:0]              region_dat_out,
    input logic                                       axi_ar_valid,
    input cha_axi_ax_t                                axi_ar,
    input logic                                       axi_ar_ready,
    input logic                                       axi_r_valid,
    input logic                                       axi_r_ready,
    input logic                                       axi_aw_valid,
    input logic                                       axi_w_valid,
    input logic                                       axi_b_ready
);

  // Cycles since reset ended; the home must stay closed for the filter clear
  longint unsigned since_reset;
  longint unsigned first_open;
  bit opened;
  longint unsigned first_host_accept_edge;
  logic [EPOCH_W-1:0] epoch_q[NUM_REGIONS];
  bit region_active[NUM_REGIONS];
  bit gate_open[NUM_REGIONS];
  bit trace;

  initial trace = $test$plusargs("trace");

  // Credits the home counts for each region: loaded full in the cycle an enable changes the
  // epoch, zero from the epoch step of the isolation that ends a quiesce, one down for each
  // request taken into the FIFO, and one up for each pulse after the enable's REGION_CREDITS
  // pulses. Kept with nonblocking updates so both sampling blocks below see the value before
  // this edge.
  int unsigned home_credit_q[NUM_REGIONS];
  int unsigned refill_left_q[NUM_REGIONS];
  logic [EPOCH_W-1:0] credit_epoch_q[NUM_REGIONS];

  // The epoch step of the isolation that ends a quiesce leaves the count at zero
  function automatic int unsigned home_credits(int unsigned r);
    if (region_epoch[r] == credit_epoch_q[r]) return home_credit_q[r];
    return quiesce_commanded[r] ? 0 : REGION_CREDITS;
  endfunction

  // Gate of a region: open while software keeps it live, and closed from the first cycle of
  // the epoch that a quiesce ends in, before the test has seen the interrupt
  function automatic bit region_open(int unsigned r);
    if (!region_active[r] || !quiesce_commanded[r]) return region_active[r];
    return !isolation_stepped[r] && region_epoch[r] == credit_epoch_q[r];
  endfunction

  // A region request that passes the isolation gate and the epoch check
  function automatic bit region_req_checked(int unsigned r);
    return region_req_valid[r] && region_open(r) && region_req[r].epoch == region_epoch[r];
  endfunction

  // ... and also finds a credit, so it enters the FIFO; an arrival is checked before a pulse
  // of the same cycle is counted
  function automatic bit region_req_taken(int unsigned r);
    return region_req_checked(r) && home_credits(r) != 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        home_credit_q[r]  <= 0;
        refill_left_q[r]  <= 0;
        credit_epoch_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        int unsigned count;
        int unsigned refill;
        count  = home_credits(r);
        refill = refill_left_q[r];
        if (region_epoch[r] != credit_epoch_q[r]) refill = quiesce_commanded[r] ? 0 : REGION_CREDITS;
        if (region_req_taken(r)) count--;
        if (region_credit[r]) begin
          if (refill != 0) refill--;
          else count++;
        end
        home_credit_q[r]  <= count;
        refill_left_q[r]  <= refill;
        credit_epoch_q[r] <= region_epoch[r];
      end
    end
  end

  initial begin
    since_reset = 0;
    opened = 0;
    first_open = 0;
  end

  function automatic bit any_open();
    return host_req_ready || host_snp_valid || host_rsp_in_ready || host_rsp_out_valid ||
        host_dat_in_ready || host_dat_out_valid || (|region_credit) || (|region_snp_valid) ||
        (|region_rsp_in_ready) || (|region_rsp_out_valid) || (|region_dat_in_ready) ||
        (|region_dat_out_valid) || axi_ar_valid || axi_r_ready || axi_aw_valid ||
        axi_w_valid || axi_b_ready;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      opened <= 0;
      first_host_accept_edge <= 0;
    end else begin
      since_reset <= since_reset + 1;

      // Closed through the filter clear: cycles 0 to SF_SETS-1 after reset
      if (since_reset < SF_SETS && any_open() !== 1'b0)
        fail($sformatf(
             "a port opened %0d cycles after reset, before the %0d-cycle filter clear ended",
             since_reset,
             SF_SETS
             ));
      if (!opened && any_open() === 1'b1) begin
        opened <= 1;
        first_open <= since_reset;
      end

      if (trace) print_trace();

      // Outbound first: a grant in the cycle of a release must not count the release
      if (host_snp_valid && host_snp_ready) ref_model.on_snoop(HOST_PORT, host_snp);
      if (host_rsp_out_valid && host_rsp_out_ready) ref_model.on_rsp_out(HOST_PORT, host_rsp_out);
      if (host_dat_out_valid && host_dat_out_ready) ref_model.on_dat_out(HOST_PORT, host_dat_out);
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_snp_valid[r] && region_snp_ready[r]) ref_model.on_snoop(r, region_snp[r]);
        if (region_rsp_out_valid[r] && region_rsp_out_ready[r])
          ref_model.on_rsp_out(r, region_rsp_out[r]);
        if (region_dat_out_valid[r] && region_dat_out_ready[r])
          ref_model.on_dat_out(r, region_dat_out[r]);
      end

      // Inbound answers and data
      if (host_rsp_in_valid && host_rsp_in_ready) ref_model.on_rsp_in(HOST_PORT, host_rsp_in);
      if (host_dat_in_valid && host_dat_in_ready) ref_model.on_dat_in(HOST_PORT, host_dat_in);
      // The home drops what an isolated or failed region sends, and stale epochs
      for (int r = 0; r < NUM_REGIONS; r++) begin
        gate_open[r] = region_open(r);
        if (region_rsp_in_valid[r] && region_rsp_in_ready[r] && gate_open[r] &&
            region_rsp_in[r].epoch == region_epoch[r])
          ref_model.on_rsp_in(r, region_rsp_in[r]);
        if (region_dat_in_valid[r] && region_dat_in_ready[r] && gate_open[r] &&
            region_dat_in[r].epoch == region_epoch[r])
          ref_model.on_dat_in(r, region_dat_in[r]);
      end

      // Region messages the home drops are counted and logged
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_rsp_in_valid[r] && region_rsp_in_ready[r] &&
            !(gate_open[r] && region_rsp_in[r].epoch == region_epoch[r]))
          ref_model.on_region_drop(r, !gate_open[r], 0, '0, region_rsp_in[r].trk_id);
        if (region_dat_in_valid[r] && region_dat_in_ready[r] &&
            !(gate_open[r] && region_dat_in[r].epoch == region_epoch[r]))
          ref_model.on_region_drop(r, !gate_open[r], 0, '0, region_dat_in[r].trk_id);
        if (region_req_valid[r] && !(gate_open[r] && region_req[r].epoch == region_epoch[r]))
          ref_model.on_region_drop(r, !gate_open[r], 1, region_req[r].addr,
                                   region_req[r].txn_id);
        if (region_req_checked(r) && !region_req_taken(r)) begin
          if (trace)
            note($sformatf("r%0d req txn %0d dropped: no credit", r, region_req[r].txn_id));
          ref_model.on_credit_drop(r, region_req[r]);
          region[r].credit_dropped(region_req[r].txn_id);
        end
      end

      // Requests last
      if (host_req_valid && host_req_ready) begin
        ref_model.on_request(HOST_PORT, host_req);
        host_accepts++;
        host_accept_log.push_back(cycle);
        if (first_host_accept_edge == 0) first_host_accept_edge <= since_reset + 1;
        if (!host_accept_cycle.exists(line_of(host_req.addr)))
          host_accept_cycle[line_of(host_req.addr)] = cycle;
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        // Only requests the home keeps count: region active, current epoch, a credit
        if (region_req_taken(r)) ref_model.on_request(r, region_req[r]);
        if (region_credit[r]) credit_pulses++;
      end
      if (axi_r_valid && axi_r_ready) begin
        if (r_first_beat == 0) r_first_beat = cycle;
        r_last_beat = cycle;
      end
    end
  end

  function automatic void print_trace();
    if (host_req_valid && host_req_ready)
      note($sformatf(
           "host req %s txn %0d line 0x%0h",
           host_req.opcode.name(),
           host_req.txn_id,
           line_of(
               host_req.addr
           )
           ));
    if (host_snp_valid && host_snp_ready)
      note($sformatf("host snp trk %0d line 0x%0h", host_snp.trk_id, line_of(host_snp.addr)));
    if (host_rsp_out_valid && host_rsp_out_ready)
      note($sformatf(
           "host rsp_out %s txn %0d trk %0d grant %s err %0d",
           host_rsp_out.opcode.name(),
           host_rsp_out.txn_id,
           host_rsp_out.trk_id,
           host_rsp_out.grant.name(),
           host_rsp_out.error
           ));
    if (host_dat_out_valid && host_dat_out_ready)
      note($sformatf(
           "host dat_out txn %0d trk %0d beat %0d grant %s err %0d",
           host_dat_out.txn_id,
           host_dat_out.trk_id,
           host_dat_out.beat,
           host_dat_out.grant.name(),
           host_dat_out.error
           ));
    if (host_rsp_in_valid && host_rsp_in_ready)
      note($sformatf("host rsp_in %s trk %0d", host_rsp_in.opcode.name(), host_rsp_in.trk_id));
    if (host_dat_in_valid && host_dat_in_ready)
      note($sformatf("host dat_in trk %0d beat %0d", host_dat_in.trk_id, host_dat_in.beat));
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (region_credit[r]) note($sformatf("r%0d credit", r));
      if (region_req_valid[r])
        note($sformatf(
             "r%0d req %s txn %0d line 0x%0h epoch %0d",
             r,
             region_req[r].opcode.name(),
             region_req[r].txn_id,
             line_of(
                 region_req[r].addr
             ),
             region_req[r].epoch
             ));
      if (region_snp_valid[r] && region_snp_ready[r])
        note($sformatf(
             "r%0d snp trk %0d line 0x%0h", r, region_snp[r].trk_id, line_of(region_snp[r].addr)));
      if (region_rsp_out_valid[r] && region_rsp_out_ready[r])
        note($sformatf(
             "r%0d rsp_out %s txn %0d trk %0d grant %s err %0d",
             r,
             region_rsp_out[r].opcode.name(),
             region_rsp_out[r].txn_id,
             region_rsp_out[r].trk_id,
             region_rsp_out[r].grant.name(),
             region_rsp_out[r].error
             ));
      if (region_dat_out_valid[r] && region_dat_out_ready[r])
        note($sformatf(
             "r%0d dat_out txn %0d trk %0d beat %0d grant %s err %0d",
             r,
             region_dat_out[r].txn_id,
             region_dat_out[r].trk_id,
             region_dat_out[r].beat,
             region_dat_out[r].grant.name(),
             region_dat_out[r].error
             ));
      if (region_rsp_in_valid[r] && region_rsp_in_ready[r])
        note($sformatf(
             "r%0d rsp_in %s trk %0d", r, region_rsp_in[r].opcode.name(), region_rsp_in[r].trk_id));
      if (region_dat_in_valid[r] && region_dat_in_ready[r])
        note($sformatf(
             "r%0d dat_in trk %0d beat %0d be %h",
             r,
             region_dat_in[r].trk_id,
             region_dat_in[r].beat,
             region_dat_in[r].byte_en
             ));
    end
    if (axi_ar_valid && axi_ar_ready)
      note($sformatf("AR id %0d line 0x%0h", axi_ar.id, line_of(axi_ar.addr)));
  endfunction

  // Region activity as software set it
  function automatic void set_region_active(int unsigned region, bit active);
    region_active[region] = active;
  endfunction

  initial for (int r = 0; r < NUM_REGIONS; r++) region_active[r] = 0;

  // ---------------------------------------------------------------------------
  // Filter capacity at every cycle
  //
  // The filter tracks at most SF_WAYS lines of a set in its RAM and NUM_VICTIMS lines in
  // its victim buffer, so the lines the requester models hold can never exceed that.
  // A write-partial untracks its line at its decision while the holder still waits for
  // the recall, so lines with a write-partial open are allowed on top.
  bit census_on;
  int unsigned census_held[SF_SETS];
  int unsigned census_partial[SF_SETS];
  int unsigned census_excess;
  int unsigned census_excess_max;
  int unsigned census_held_max;
  longint unsigned census_checks;

  function automatic int unsigned beyond_ways(int unsigned held, int unsigned partial);
    return (held > SF_WAYS + partial) ? held - SF_WAYS - partial : 0;
  endfunction

  function automatic void census_set(cha_set_t set);
    int unsigned held;
    held = host.held_per_set[set];
    for (int r = 0; r < NUM_REGIONS; r++) held += region[r].held_per_set[set];
    census_excess -= beyond_ways(census_held[set], census_partial[set]);
    census_held[set] = held;
    census_excess += beyond_ways(held, census_partial[set]);
    if (held > census_held_max) census_held_max = held;
    if (census_on && held > SF_WAYS + NUM_VICTIMS + census_partial[set])
      fail($sformatf(
           "set %0d: the requesters hold %0d lines, more than %0d ways and %0d victim slots can track",
           set,
           held,
           SF_WAYS,
           NUM_VICTIMS
           ));
  endfunction

  function automatic void census_sweep();
    bit full;
    full = host.census_reset;
    for (int r = 0; r < NUM_REGIONS; r++) full |= region[r].census_reset;
    if (full) begin
      census_excess = 0;
      for (int set = 0; set < SF_SETS; set++) begin
        census_held[set] = 0;
        census_set(cha_set_t'(set));
      end
      host.census_reset = 0;
      host.census_touched.delete();
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region[r].census_reset = 0;
        region[r].census_touched.delete();
      end
    end else begin
      while (host.census_touched.size() != 0) census_set(host.census_touched.pop_front());
      for (int r = 0; r < NUM_REGIONS; r++)
      while (region[r].census_touched.size() != 0) census_set(region[r].census_touched.pop_front());
    end
    if (census_excess > census_excess_max) census_excess_max = census_excess;
    if (census_on) begin
      census_checks++;
      if (census_excess > NUM_VICTIMS)
        fail($sformatf(
             "the requesters hold %0d lines beyond the ways of their sets, more than %0d victim slots",
             census_excess,
             NUM_VICTIMS
             ));
    end
  endfunction

  // Every posedge update of the models is done by the falling edge
  always @(negedge clk) if (rst_n && host != null) census_sweep();

  // ---------------------------------------------------------------------------
  // Request waits seen at the ports
  //
  // A request can wait on victims only after it is taken and after the transaction
  // before it on its line has ended. Answers on one line leave in line order, so the
  // latest port event of an earlier answered transaction on the line (its answer, its
  // acknowledge or its write data) is no later than that end. The time from the later
  // of the two to the request's answer is therefore an upper bound of its wait caused
  // by victims.
  typedef struct {
    bit open;
    cha_opcode_e opcode;
    cha_line_t line;
    longint unsigned start;
  } pending_t;

  pending_t pending[NUM_PORTS][NUM_TXN_IDS];
  longint unsigned line_event[cha_line_t];
  bit ack_open[NUM_PORTS][NUM_TXN_IDS];
  cha_line_t ack_line[NUM_PORTS][NUM_TXN_IDS];
  int unsigned wdata_beats[NUM_PORTS][NUM_TXN_IDS];
  cha_line_t wdata_line[NUM_PORTS][NUM_TXN_IDS];
  int unsigned causing_open[cha_line_t][NUM_PORTS];
  longint unsigned victim_snoop_start[NUM_PORTS][NUM_TXN_IDS];
  bit snoop_seen[NUM_PORTS][NUM_TXN_IDS];

  // Figures since the last wait_reset
  longint unsigned wait_from;
  longint unsigned answers_timed;
  longint unsigned wait_worst;
  string wait_worst_what;
  longint unsigned latency_worst;
  longint unsigned waits_over[3];
  longint unsigned data_grants;
  longint unsigned victim_snoops;
  longint unsigned snoops_total;
  longint unsigned victim_answer_worst;

  function automatic void wait_reset();
    wait_from = cycle;
    answers_timed = 0;
    wait_worst = 0;
    wait_worst_what = "none";
    latency_worst = 0;
    foreach (waits_over[i]) waits_over[i] = 0;
    data_grants = 0;
    victim_snoops = 0;
    snoops_total = 0;
    victim_answer_worst = 0;
  endfunction

  function automatic bit causes_snoop(cha_opcode_e opcode);
    return opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_READ_OWN,
                          OP_WRITE_PARTIAL};
  endfunction

  function automatic void partial_count(cha_line_t line, bit open);
    cha_set_t set;
    set = line[INSTANCE_W+:SET_W];
    if (open) census_partial[set]++;
    else if (census_partial[set] != 0) census_partial[set]--;
    host.census_touched.push_back(set);
  endfunction

  function automatic void request_taken(int unsigned port, cha_req_t req);
    cha_line_t line;
    line = line_of(req.addr);
    if (req.addr[OFFSET_W+:INSTANCE_W] != instance_id) return;
    pending[port][req.txn_id] = '{open: 1, opcode: req.opcode, line: line, start: cycle};
    if (causes_snoop(req.opcode)) begin
      if (!causing_open.exists(line)) for (int p = 0; p < NUM_PORTS; p++) causing_open[line][p] = 0;
      causing_open[line][port]++;
    end
    if (req.opcode == OP_WRITE_PARTIAL) partial_count(line, 1);
  endfunction

  // The first cycle an answer is presented ends the request's wait
  function automatic void answer_seen(int unsigned port, logic [TXN_ID_W-1:0] txn,
                                      logic [TXN_ID_W-1:0] trk, bit with_data, bit error,
                                      cha_rsp_op_e opcode, cha_grant_e grant);
    pending_t request;
    longint unsigned from;
    longint unsigned waited;
    request = pending[port][txn];
    if (!request.open) return;
    pending[port][txn].open = 0;
    if (causes_snoop(request.opcode) && causing_open.exists(request.line))
      causing_open[request.line][port]--;
    // A write-partial's recall is answered before its data request, so its holder is gone
    if (request.opcode == OP_WRITE_PARTIAL) partial_count(request.line, 0);
    if (error) return;

    from = request.start;
    if (line_event.exists(request.line) && line_event[request.line] > from)
      from = line_event[request.line];
    waited = cycle - from;
    line_event[request.line] = cycle;
    if (request.start >= wait_from) begin
      answers_timed++;
      if (cycle - request.start > latency_worst) latency_worst = cycle - request.start;
      if (waited > 512) waits_over[0]++;
      if (waited > 1024) waits_over[1]++;
      if (waited > 1536) waits_over[2]++;
      if (waited > wait_worst) begin
        wait_worst = waited;
        wait_worst_what = $sformatf(
            "port %0d %s line 0x%0h taken at %0d, answered at %0d",
            port,
            request.opcode.name(),
            request.line,
            request.start,
            cycle
        );
      end
    end

    // Later events of this transaction that a successor must wait for
    if (with_data && grant != GRANT_NONE) data_grants++;
    if ((with_data && grant != GRANT_NONE) || (!with_data && grant == GRANT_UNIQUE)) begin
      ack_open[port][trk] = 1;
      ack_line[port][trk] = request.line;
    end
    if (!with_data && opcode == RSP_COMP_DATAREQ) begin
      wdata_beats[port][trk] = BEATS;
      wdata_line[port][trk]  = request.line;
    end
  endfunction

  function automatic void ack_seen(int unsigned port, cha_rsp_t rsp);
    if (rsp.opcode != RSP_ACK || !ack_open[port][rsp.trk_id]) return;
    ack_open[port][rsp.trk_id] = 0;
    line_event[ack_line[port][rsp.trk_id]] = cycle;
  endfunction

  function automatic void write_data_seen(int unsigned port, cha_dat_t dat);
    if (wdata_beats[port][dat.trk_id] == 0) return;
    wdata_beats[port][dat.trk_id]--;
    line_event[wdata_line[port][dat.trk_id]] = cycle;
  endfunction

  // A snoop or recall that no open request of another requester (or the holder's own
  // write-partial) explains was sent for a filter victim
  function automatic void snoop_presented(int unsigned port, cha_snp_t snp);
    cha_line_t line;
    bit explained;
    if (snoop_seen[port][snp.trk_id]) return;
    snoop_seen[port][snp.trk_id] = 1;
    line = line_of(snp.addr);
    explained = 0;
    if (causing_open.exists(line)) begin
      for (int p = 0; p < NUM_PORTS; p++)
      if (p != port && causing_open[line][p] != 0) explained = 1;
    end
    snoops_total++;
    victim_snoop_start[port][snp.trk_id] = 0;
    if (!explained) begin
      victim_snoops++;
      victim_snoop_start[port][snp.trk_id] = cycle;
    end
  endfunction

  function automatic void snoop_answered(int unsigned port, cha_rsp_t rsp);
    if (!(rsp.opcode inside {RSP_SNP_ACK, RSP_SNP_ACK_DATA})) return;
    if (!snoop_seen[port][rsp.trk_id]) return;
    snoop_seen[port][rsp.trk_id] = 0;
    if (victim_snoop_start[port][rsp.trk_id] != 0 &&
        cycle - victim_snoop_start[port][rsp.trk_id] > victim_answer_worst)
      victim_answer_worst = cycle - victim_snoop_start[port][rsp.trk_id];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < NUM_TXN_IDS; i++) begin
          pending[p][i].open = 0;
          ack_open[p][i] = 0;
          wdata_beats[p][i] = 0;
          snoop_seen[p][i] = 0;
        end
      end
      line_event.delete();
      causing_open.delete();
      foreach (census_partial[set]) census_partial[set] = 0;
      if (host != null) host.census_reset = 1;
    end else begin
      // Answers first, so an answer in the cycle of a request on the same ID is the old one's
      if (host_rsp_out_valid)
        answer_seen(HOST_PORT, host_rsp_out.txn_id, host_rsp_out.trk_id, 0, host_rsp_out.error,
                    host_rsp_out.opcode, host_rsp_out.grant);
      if (host_dat_out_valid && host_dat_out.beat == 0)
        answer_seen(HOST_PORT, host_dat_out.txn_id, host_dat_out.trk_id, 1, host_dat_out.error,
                    RSP_COMP, host_dat_out.grant);
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_rsp_out_valid[r])
          answer_seen(r, region_rsp_out[r].txn_id, region_rsp_out[r].trk_id, 0,
                      region_rsp_out[r].error, region_rsp_out[r].opcode, region_rsp_out[r].grant);
        if (region_dat_out_valid[r] && region_dat_out[r].beat == 0)
          answer_seen(r, region_dat_out[r].txn_id, region_dat_out[r].trk_id, 1,
                      region_dat_out[r].error, RSP_COMP, region_dat_out[r].grant);
      end

      // Snoops, answers, acknowledges and write data
      if (host_snp_valid) snoop_presented(HOST_PORT, host_snp);
      if (host_rsp_in_valid && host_rsp_in_ready) begin
        ack_seen(HOST_PORT, host_rsp_in);
        snoop_answered(HOST_PORT, host_rsp_in);
      end
      if (host_dat_in_valid && host_dat_in_ready) write_data_seen(HOST_PORT, host_dat_in);
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (region_snp_valid[r]) snoop_presented(r, region_snp[r]);
        if (region_rsp_in_valid[r] && region_rsp_in_ready[r]) begin
          ack_seen(r, region_rsp_in[r]);
          snoop_answered(r, region_rsp_in[r]);
        end
        if (region_dat_in_valid[r] && region_dat_in_ready[r]) write_data_seen(r, region_dat_in[r]);
      end

      // Requests taken
      if (host_req_valid && host_req_ready) request_taken(HOST_PORT, host_req);
      for (int r = 0; r < NUM_REGIONS; r++)
      if (region_req_taken(r)) request_taken(r, region_req[r]);
    end
  end

  initial wait_reset();

endmodule
