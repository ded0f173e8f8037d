// Transaction tracker unit testbench

module cha_tracker_tb;
  import cha_pkg::*;

  localparam int unsigned NUM_REQUESTS = 4000;
  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned NUM_LINES = 10;
  localparam int unsigned NONE = 32'hffff_ffff;

  // One transaction as the neighbours see it
  class txn_c;
    int unsigned                  id;
    bit                           walk;
    bit                           error_req;
    cha_port_t                    port;
    cha_opcode_e                  opcode;
    logic          [TXN_ID_W-1:0] txn_id;
    int unsigned                  line_index;
    cha_region_t                  walk_region;
    int unsigned                  trk              = NONE;
    bit                           looked_up;
    bit                           replay_allowed;
    bit                           in_lookup;
    bit                           parked;
    int unsigned                  park_slot;
    bit                           decided;
    cha_decision_t                decision;
    bit                           snoop_sent;
    bit                           snoop_done;
    bit                           dirty;
    bit                           read_sent;
    bit                           read_done;
    bit                           datareq_sent;
    bit                           datareq_taken;
    bit                           datareq_take_in_flight;
    int unsigned                  beats;
    bit                           data_sent;
    bit                           comp_sent;
    bit                           write_sent;
    bit                           write_done;
    bit                           ack_sent;
    bit                           orphan;
    bit                           lost;
    bit                           slot_poisoned;
    bit                           data_lost;
    bit                           cancelled;
    bit                           no_lookup;
    bit                           ack_lost;
    bit                           ack_in_flight;
    bit                           data_taken;
    bit                           take_in_flight;
    bit                           rewrite_owed;
    int unsigned                  beats_in_flight;
    bit                           evict_owed;
    bit                           evict_started;
    bit                           evict_done;
    int unsigned                  replay_cycle;
    bit                           complete;
  endclass

  // One victim tracker as the neighbours see it
  class victim_c;
    int unsigned slot;
    int unsigned trk;
    int unsigned made_cycle;
    int unsigned line_index;
    bit          snoop;
    cha_port_t   snoop_port;
    txn_c        blocker;
    bit          snoop_sent;
    bit          snoop_done;
    bit          dirty;
    bit          write_sent;
    bit          write_done;
    bit          lost;
    bit          slot_poisoned;
    bit          fail_seen;
  endclass

  typedef struct {
    int unsigned due;
    int unsigned trk;
    int unsigned value;
  } event_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Tracker ports
  logic                                ing_trk_req_valid_c2;
  cha_ing_req_t                        ing_trk_req_c2;
  logic                                trk_ing_req_ready_c2;
  cha_trk_t                            trk_ing_alloc_idx_c2;
  logic             [NUM_TRACKERS-1:0] trk_ing_no_requester;
  logic                                ing_trk_rsp_valid_q;
  cha_ing_rsp_t                        ing_trk_rsp_q;
  logic             [NUM_TRACKERS-1:0] trk_ing_dat_expect;
  cha_port_t        [NUM_TRACKERS-1:0] trk_ing_dat_port;
  logic                                dbuf_trk_beat_valid_q;
  cha_trk_t                            dbuf_trk_beat_slot_q;
  logic             [      BEAT_W-1:0] dbuf_trk_beat_num_q;
  logic             [NUM_TRACKERS-1:0] trk_dbuf_clear;
  logic             [NUM_TRACKERS-1:0] trk_dbuf_poison;
  logic                                trk_sf_lkp_valid_c3;
  cha_lookup_t                         trk_sf_lkp_c3;
  logic                                sf_trk_lkp_ready_c3;
  logic                                sf_trk_dec_valid_c6;
  cha_decision_t                       sf_trk_dec_c6;
  logic                                sf_trk_vic_valid_c6;
  cha_victim_rec_t                     sf_trk_vic_c6;
  logic                                sf_trk_wake_valid_q;
  cha_trk_t                            sf_trk_wake_trk_q;
  logic                                trk_sf_vic_free_valid_q;
  cha_victim_t                         trk_sf_vic_free_slot_q;
  logic                                trk_snp_cmd_valid;
  cha_snp_cmd_t                        trk_snp_cmd;
  logic             [   NUM_PORTS-1:0] snp_trk_port_ready;
  logic             [NUM_TRACKERS-1:0] snp_trk_done;
  logic             [NUM_TRACKERS-1:0] snp_trk_dirty;
  logic             [NUM_TRACKERS-1:0] snp_trk_lost;
  logic             [ NUM_REGIONS-1:0] ing_trk_held;
  logic             [NUM_TRACKERS-1:0] trk_snp_wait_valid;
  cha_region_t      [NUM_TRACKERS-1:0] trk_snp_wait_region;
  logic                                trk_mem_rd_valid;
  cha_mem_rd_t                         trk_mem_rd;
  logic                                mem_trk_rd_ready;
  logic                                mem_trk_rd_done_valid;
  cha_mem_rd_done_t                    mem_trk_rd_done;
  logic                                trk_mem_wr_valid;
  cha_mem_wr_t                         trk_mem_wr;
  logic                                mem_trk_wr_ready;
  logic                                mem_trk_wr_done_valid;
  cha_trk_t                            mem_trk_wr_done_slot;
  logic                                trk_rsp_cmd_valid;
  cha_rsp_cmd_t                        trk_rsp_cmd;
  logic             [   NUM_PORTS-1:0] rsp_trk_port_ready;
  logic             [NUM_TRACKERS-1:0] rsp_trk_dat_sent_q;
  logic             [NUM_TRACKERS-1:0] rsp_trk_datareq_sent_q;
  logic                                walk_trk_spawn_valid;
  cha_spawn_t                          walk_trk_spawn;
  logic                                trk_walk_spawn_ready;
  logic                                trk_walk_spawn_done;
  logic             [ NUM_REGIONS-1:0] rcm_trk_failed;
  logic             [ NUM_REGIONS-1:0] trk_rcm_busy;
  logic                                trk_err_valid;
  cha_err_rec_t                        trk_err;

  cha_tracker dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ing_trk_req_valid_c2_i   (ing_trk_req_valid_c2),
    .ing_trk_req_c2_i         (ing_trk_req_c2),
    .trk_ing_req_ready_c2_o   (trk_ing_req_ready_c2),
    .trk_ing_alloc_idx_c2_o   (trk_ing_alloc_idx_c2),
    .trk_ing_no_requester_o   (trk_ing_no_requester),
    .ing_trk_rsp_valid_q_i    (ing_trk_rsp_valid_q),
    .ing_trk_rsp_q_i          (ing_trk_rsp_q),
    .trk_ing_dat_expect_o     (trk_ing_dat_expect),
    .trk_ing_dat_port_o       (trk_ing_dat_port),
    .dbuf_trk_beat_valid_q_i  (BEATS'(dbuf_trk_beat_valid_q) << dbuf_trk_beat_num_q),
    .dbuf_trk_beat_slot_q_i   ({BEATS{dbuf_trk_beat_slot_q}}),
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
    .ing_trk_held_i           (ing_trk_held),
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
    .rcm_trk_failed_i         (rcm_trk_failed),
    .trk_rcm_busy_o           (trk_rcm_busy),
    .trk_err_valid_o          (trk_err_valid),
    .trk_err_o                (trk_err)
  );

  // Model state
  int unsigned                    cycle;
  int unsigned                    errors;
  int unsigned                    next_id;
  int unsigned                    issued_requests;
  cha_line_t                      lines              [   NUM_LINES];
  txn_c                           line_queue         [   NUM_LINES] [$];
  txn_c                           line_last          [   NUM_LINES];
  txn_c                           error_queue        [           $];
  txn_c                           trk_owner          [NUM_TRACKERS];
  txn_c                           all_txns           [           $];
  victim_c                        victims            [ NUM_VICTIMS];
  victim_c                        victim_of_trk      [NUM_TRACKERS];
  victim_c                        victims_unstarted  [           $];
  int unsigned                    alloc_pending_idx;
  bit                             alloc_pending_walk;
  logic        [NUM_TRACKERS-1:0] no_requester_prev;
  int unsigned                    victims_late;
  int unsigned                    victim_free_cycle  [ NUM_VICTIMS];
  bit                             read_issued        [NUM_TRACKERS];
  txn_c                           ing_pending;
  txn_c                           alloc_pending;
  txn_c                           walk_pending;
  event_t                         decision_pipe      [           $];
  event_t                         wake_events        [           $];
  event_t                         snoop_events       [           $];
  event_t                         read_events        [           $];
  event_t                         write_events       [           $];
  event_t                         beat_events        [           $];
  event_t                         ack_events         [           $];
  event_t                         take_events        [           $];
  event_t                         datareq_events     [           $];
  int unsigned                    bogus_acks;
  int unsigned                    error_records;
  int unsigned                    walks_spawned;
  int unsigned                    walk_done_pulses;
  int unsigned                    walks_complete;
  int unsigned                    clear_pulses;
  int unsigned                    allocations;
  bit                             read_held;
  bit                             traffic_on;
  int unsigned                    failed_region;
  int unsigned                    fail_end;
  int unsigned                    last_progress;
  int unsigned                    completed;

  // Coverage counts
  int unsigned                    count_conflict;
  int unsigned                    count_park;
  int unsigned                    count_park_race;
  int unsigned                    count_alloc_wait;
  int unsigned                    count_wake_same;
  int unsigned                    count_replay;
  int unsigned                    count_victim;
  int unsigned                    count_victim_wait;
  int unsigned                    count_fast_read;
  int unsigned                    count_dirty;
  int unsigned                    count_error_req;
  int unsigned                    max_replay_wait;
  int unsigned                    count_failures;
  int unsigned                    count_orphans;
  int unsigned                    count_lost;
  int unsigned                    count_orphan_read;
  int unsigned                    count_dropped;
  int unsigned                    count_slot_poison;
  int unsigned                    count_ack_lost;
  int unsigned                    count_in_flight;
  int unsigned                    count_evict;
  int unsigned                    count_cancel;
  int unsigned                    count_untaken;
  int unsigned                    count_owner_clear;
  int unsigned                    count_rewrite_wait;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic int unsigned line_lookup(cha_line_t line);
    for (int unsigned index = 0; index < NUM_LINES; index++) begin
      if (lines[index] == line) return index;
    end
    return NONE;
  endfunction

  // Insert an event in due order
  function automatic void schedule(ref event_t queue[$], input int unsigned due,
                                   input int unsigned trk, input int unsigned value);
    event_t item;
    int unsigned position;
    item.due   = due;
    item.trk   = trk;
    item.value = value;
    position   = queue.size();
    for (int unsigned index = 0; index < queue.size(); index++) begin
      if (queue[index].due > due) begin
        position = index;
        break;
      end
    end
    queue.insert(position, item);
  endfunction

  function automatic bit snoops_finished(txn_c txn);
    return !(txn.decision.snoop_host || txn.decision.recall) || txn.snoop_done;
  endfunction

  function automatic bit reads_finished(txn_c txn);
    return !txn.decision.read_mem || txn.read_done;
  endfunction

  function automatic bit write_owed(txn_c txn);
    return (txn.decision.write_mem && !txn.cancelled) || txn.dirty || txn.lost || txn.ack_lost;
  endfunction

  function automatic bit write_poison(txn_c txn);
    return txn.data_lost || txn.ack_lost;
  endfunction

  function automatic bit data_owed(txn_c txn);
    return txn.decision.data_request && !txn.orphan;
  endfunction

  function automatic void allow_replay(txn_c txn);
    if (!txn.replay_allowed) txn.replay_cycle = cycle;
    txn.replay_allowed = 1'b1;
  endfunction

  // A transaction is complete once every obligation of its action list is met
  function automatic void update_complete(txn_c txn);
    bit done;
    if (txn.complete) return;
    if (txn.error_req) begin
      done = txn.data_sent || txn.comp_sent;
    end else begin
      done = txn.decided && snoops_finished(txn) && reads_finished(txn);
      if (data_owed(txn) && !(txn.datareq_sent && txn.beats == BEATS)) done = 1'b0;
      if (txn.decision.send_data && !txn.data_sent && !txn.orphan) done = 1'b0;
      if (txn.decision.send_comp && !txn.comp_sent && !txn.orphan) done = 1'b0;
      if (write_owed(txn) && !txn.write_done) done = 1'b0;
      if (txn.decision.wait_ack && !txn.ack_sent && !txn.orphan) done = 1'b0;
      if (txn.evict_owed && !txn.evict_done) done = 1'b0;
    end
    if (done) begin
      txn.complete = 1'b1;
      completed++;
      last_progress = cycle;
      if (txn.walk) walks_complete++;
    end
  endfunction

  // Draw an action list for one transaction
  function automatic cha_decision_t draw_decision(txn_c txn);
    cha_decision_t decision;
    int unsigned   snoop_kind;
    decision = '0;
    decision.trk = cha_trk_t'(txn.trk);
    snoop_kind = $urandom_range(2);
    if (txn.walk) begin
      if (chance(70) && !(txn.walk_region == failed_region && cycle + 2 >= fail_end)) begin
        decision.recall = 1'b1;
        decision.recall_region = txn.walk_region;
        decision.write_mem = chance(20);
      end
      return decision;
    end
    decision.snoop_host = (snoop_kind == 1);
    decision.recall = (snoop_kind == 2);
    decision.recall_region = cha_region_t'($urandom_range(NUM_REGIONS - 1));

    // A recall of a failed region is lost, unless the failure ends before it is seen
    if (decision.recall && decision.recall_region == failed_region && cycle + 2 >= fail_end) begin
      decision.recall = 1'b0;
      decision.snoop_host = 1'b1;
    end
    decision.grant  = cha_grant_e'($urandom_range(3));
    decision.poison = chance(3);
    case (txn.opcode)
      OP_READ_SHARED, OP_READ_UNIQUE, OP_READ_OWN: begin
        decision.read_mem  = 1'b1;
        decision.send_data = 1'b1;
        decision.wait_ack  = 1'b1;
      end
      OP_CLEAN_UNIQUE: begin
        if (chance(50)) begin
          decision.send_comp = 1'b1;
        end else begin
          decision.read_mem  = 1'b1;
          decision.send_data = 1'b1;
        end
        decision.wait_ack = 1'b1;
      end
      OP_WRITEBACK: begin
        decision.snoop_host = 1'b0;
        decision.recall = 1'b0;
        if (chance(80)) begin
          decision.data_request = 1'b1;
          decision.write_mem = 1'b1;
        end else begin
          decision.send_comp = 1'b1;
        end
      end
      OP_EVICT: begin
        decision.snoop_host = 1'b0;
        decision.recall = 1'b0;
        decision.send_comp = 1'b1;
      end
      default: begin
        decision.data_request = 1'b1;
        decision.write_mem = 1'b1;
      end
    endcase

    // Speculative read on a write now and then, so the end waits on a read with nothing else
    if (!decision.read_mem && chance(10)) decision.read_mem = 1'b1;
    return decision;
  endfunction

  function automatic bit rcm_trk_failed_port(cha_port_t port);
    return (port < NUM_REGIONS) && rcm_trk_failed[port];
  endfunction

  function automatic int unsigned victim_slot_of_line(int unsigned line_index);
    for (int unsigned slot = 0; slot < NUM_VICTIMS; slot++) begin
      if (victims[slot] != null && victims[slot].line_index == line_index) return slot;
    end
    return NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive the neighbours at the falling edge
  // ---------------------------------------------------------------------------

  task automatic drive_inputs();
    txn_c   txn;
    event_t item;

    // Region failure window
    if (failed_region != NONE && cycle >= fail_end) begin
      failed_region = NONE;
    end else if (failed_region == NONE && traffic_on && chance(1) && chance(20)) begin
      start_failure(cha_region_t'($urandom_range(NUM_REGIONS - 1)));
    end
    rcm_trk_failed = '0;
    if (failed_region != NONE) rcm_trk_failed[failed_region] = 1'b1;

    // Ingress request
    if (ing_pending == null && traffic_on && issued_requests < NUM_REQUESTS && chance(60)) begin
      txn = new();
      txn.id = next_id++;
      txn.port = cha_port_t'($urandom_range(NUM_PORTS - 1));
      if (txn.port == failed_region) txn.port = cha_port_t'(HOST_PORT);
      txn.line_index = $urandom_range(NUM_LINES - 1);
      txn.txn_id = TXN_ID_W'(txn.id);
      if (chance(5)) begin
        txn.error_req = 1'b1;
        txn.opcode = cha_opcode_e'($urandom_range(15));
      end else if (txn.port == HOST_PORT) begin
        txn.opcode = cha_opcode_e'($urandom_range(5, 1));
      end else begin
        txn.opcode = cha_opcode_e'($urandom_range(7, 4));
      end
      ing_pending = txn;
      issued_requests++;
    end
    ing_trk_req_valid_c2 = (ing_pending != null);
    ing_trk_req_c2 = '0;
    if (ing_pending != null) begin
      ing_trk_req_c2.port   = ing_pending.port;
      ing_trk_req_c2.opcode = ing_pending.opcode;
      ing_trk_req_c2.txn_id = ing_pending.txn_id;
      ing_trk_req_c2.line   = lines[ing_pending.line_index];
      ing_trk_req_c2.error  = ing_pending.error_req ? ERR_OPCODE : ERR_NONE;
    end

    // Walk spawn
    if (walk_pending == null && traffic_on && chance(4)) begin
      txn = new();
      txn.id = next_id++;
      txn.walk = 1'b1;
      txn.opcode = OP_WALK;
      txn.walk_region = cha_region_t'($urandom_range(NUM_REGIONS - 1));
      if (txn.walk_region == failed_region)
        txn.walk_region = cha_region_t'((failed_region + 1) % NUM_REGIONS);
      txn.port = cha_port_t'(txn.walk_region);
      txn.line_index = $urandom_range(NUM_LINES - 1);
      walk_pending = txn;
    end
    walk_trk_spawn_valid = (walk_pending != null);
    walk_trk_spawn = '0;
    if (walk_pending != null) begin
      walk_trk_spawn.line   = lines[walk_pending.line_index];
      walk_trk_spawn.region = walk_pending.walk_region;
    end

    // Filter: lookup ready and the decision of cycle 6
    sf_trk_lkp_ready_c3 = chance(80);
    sf_trk_dec_valid_c6 = 1'b0;
    sf_trk_dec_c6 = '0;
    sf_trk_vic_valid_c6 = 1'b0;
    sf_trk_vic_c6 = '0;
    if (decision_pipe.size() != 0 && decision_pipe[0].due <= cycle) begin
      item = decision_pipe.pop_front();
      drive_decision(trk_owner[item.trk]);
    end

    // Allocation FIFO wakes
    sf_trk_wake_valid_q = 1'b0;
    sf_trk_wake_trk_q   = '0;
    if (wake_events.size() != 0 && wake_events[0].due <= cycle) begin
      item = wake_events.pop_front();
      sf_trk_wake_valid_q = 1'b1;
      sf_trk_wake_trk_q = cha_trk_t'(item.trk);
      if (sf_trk_dec_valid_c6 && sf_trk_dec_c6.trk == cha_trk_t'(item.trk)) count_wake_same++;
      allow_replay(trk_owner[item.trk]);
    end

    // Snoop engine answers
    snp_trk_port_ready = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      snp_trk_port_ready[port] = chance(70) || (port == failed_region);
    end
    snp_trk_done  = '0;
    snp_trk_dirty = '0;
    snp_trk_lost  = '0;
    while (snoop_events.size() != 0 && snoop_events[0].due <= cycle) begin
      item = snoop_events.pop_front();
      if (item.value[1]) begin
        snp_trk_lost[item.trk] = 1'b1;
        snoop_answered(item.trk, 1'b0, 1'b1);
      end else begin
        snp_trk_done[item.trk]  = 1'b1;
        snp_trk_dirty[item.trk] = item.value[0];
        snoop_answered(item.trk, item.value[0], 1'b0);
      end
    end

    // Memory
    mem_trk_rd_ready = chance(75);
    mem_trk_wr_ready = chance(75);
    mem_trk_rd_done_valid = 1'b0;
    mem_trk_rd_done = '0;
    if (read_events.size() != 0 && read_events[0].due <= cycle) begin
      item = read_events.pop_front();
      mem_trk_rd_done_valid = 1'b1;
      mem_trk_rd_done.trk = cha_trk_t'(item.trk);
      read_issued[item.trk] = 1'b0;
      trk_owner[item.trk].read_done = 1'b1;
      update_complete(trk_owner[item.trk]);
    end
    mem_trk_wr_done_valid = 1'b0;
    mem_trk_wr_done_slot  = '0;
    if (write_events.size() != 0 && write_events[0].due <= cycle) begin
      item = write_events.pop_front();
      mem_trk_wr_done_valid = 1'b1;
      mem_trk_wr_done_slot = cha_trk_t'(item.trk);
      if (victim_of_trk[item.trk] != null) begin
        victim_of_trk[item.trk].write_done = 1'b1;
      end else if (trk_owner[item.trk].rewrite_owed) begin
        trk_owner[item.trk].rewrite_owed = 1'b0;
        trk_owner[item.trk].write_sent   = 1'b0;
      end else begin
        trk_owner[item.trk].write_done = 1'b1;
        update_complete(trk_owner[item.trk]);
      end
    end

    // Response unit room
    for (int unsigned port = 0; port < NUM_PORTS; port++) rsp_trk_port_ready[port] = chance(80);

    // Granted data taken by a region port, which then acknowledges it
    rsp_trk_dat_sent_q = '0;
    while (take_events.size() != 0 && take_events[0].due <= cycle) begin
      item = take_events.pop_front();
      rsp_trk_dat_sent_q[item.trk] = 1'b1;
      trk_owner[item.trk].data_taken = 1'b1;
      if (failed_region == NONE || trk_owner[item.trk].port != failed_region) begin
        schedule(ack_events, cycle + $urandom_range(100, 2), item.trk, 0);
      end
    end

    // Data requests taken by a region port, which then sends the beats
    rsp_trk_datareq_sent_q = '0;
    while (datareq_events.size() != 0 && datareq_events[0].due <= cycle) begin
      item = datareq_events.pop_front();
      rsp_trk_datareq_sent_q[item.trk] = 1'b1;
      trk_owner[item.trk].datareq_taken = 1'b1;
      if (failed_region == NONE || trk_owner[item.trk].port != failed_region) begin
        schedule(beat_events, cycle + $urandom_range(20, 2), item.trk, 0);
        schedule(beat_events, cycle + $urandom_range(20, 2), item.trk, 1);
      end
    end

    // Requester data beats
    dbuf_trk_beat_valid_q = 1'b0;
    dbuf_trk_beat_slot_q  = '0;
    dbuf_trk_beat_num_q   = '0;
    if (beat_events.size() != 0 && beat_events[0].due <= cycle) begin
      item = beat_events.pop_front();
      dbuf_trk_beat_valid_q = 1'b1;
      dbuf_trk_beat_slot_q = cha_trk_t'(item.trk);
      dbuf_trk_beat_num_q = BEAT_W'(item.value);
      if (!trk_ing_dat_expect[item.trk] || trk_ing_dat_port[item.trk] != trk_owner[item.trk].port) begin
        fail($sformatf(
             "tracker %0d does not expect the data beat from port %0d",
             item.trk,
             trk_owner[item.trk].port
             ));
      end
      trk_owner[item.trk].beats++;
      update_complete(trk_owner[item.trk]);
    end

    // Acknowledges, with an unexpected one now and then
    ing_trk_rsp_valid_q = 1'b0;
    ing_trk_rsp_q = '0;
    if (ack_events.size() != 0 && ack_events[0].due <= cycle) begin
      item = ack_events.pop_front();
      ing_trk_rsp_valid_q = 1'b1;
      ing_trk_rsp_q.opcode = RSP_ACK;
      ing_trk_rsp_q.trk = cha_trk_t'(item.trk);
      ing_trk_rsp_q.port = trk_owner[item.trk].port;
      trk_owner[item.trk].ack_sent = 1'b1;
      update_complete(trk_owner[item.trk]);
    end else if (traffic_on && chance(1)) begin
      // Aim the unexpected response at an entry that holds a victim, which expects none
      for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (victim_of_trk[entry] != null && !ing_trk_rsp_valid_q && chance(50)) begin
          ing_trk_rsp_valid_q = 1'b1;
          ing_trk_rsp_q.opcode = chance(50) ? RSP_ACK : RSP_COMP;
          ing_trk_rsp_q.trk = cha_trk_t'(entry);
          ing_trk_rsp_q.port = cha_port_t'($urandom_range(NUM_PORTS - 1));
          bogus_acks++;
        end
      end
    end

  endtask

  // Decision output, made at output time as the filter's decision stage would
  task automatic drive_decision(txn_c txn);
    cha_decision_t decision;
    int unsigned slot;
    int unsigned victim_line;
    victim_c victim;

    txn.in_lookup = 1'b0;
    decision = '0;
    decision.trk = cha_trk_t'(txn.trk);
    slot = victim_slot_of_line(txn.line_index);
    if (txn.evict_started) begin
      decision.send_comp = (slot == NONE);
      decision.park = (slot != NONE);
      decision.park_slot = cha_victim_t'((slot == NONE) ? 0 : slot);
      txn.evict_done = 1'b1;

      // The evict clears the requester's ownership in the victim entry too. A victim that
      // already met its failed recall target may still write the line as lost.
      if (slot != NONE && victims[slot].snoop && !victims[slot].snoop_sent &&
          !victims[slot].slot_poisoned && victims[slot].snoop_port == txn.port) begin
        victims[slot].snoop = 1'b0;
        count_owner_clear++;
      end
      update_complete(txn);
    end else if (slot != NONE) begin
      decision.park = 1'b1;
      decision.park_slot = cha_victim_t'(slot);
      txn.parked = 1'b1;
      txn.park_slot = slot;
      count_park++;
      if (trk_sf_vic_free_valid_q && trk_sf_vic_free_slot_q == cha_victim_t'(slot)) begin
        count_park_race++;
      end
    end else if (chance(6)) begin
      decision.alloc_wait = 1'b1;
      count_alloc_wait++;
      if (!txn.orphan) schedule(wake_events, cycle + $urandom_range(40), txn.trk, 0);
    end else if (!txn.walk && chance(4)) begin
      count_replay++;
      allow_replay(txn);
    end else begin
      decision = draw_decision(txn);
      txn.decided = 1'b1;
      txn.decision = decision;
      if (txn.orphan) orphan_decided(txn);
      if (decision.recall && decision.recall_region == failed_region) begin
        txn.snoop_done = 1'b1;
        txn.lost = 1'b1;
        count_lost++;
      end
      if (txn.orphan && decision.read_mem) count_orphan_read++;
      update_complete(txn);

      // Victim of a line not in a slot, sometimes one with a decided transaction
      if (chance(12)) begin
        slot = NONE;
        for (int unsigned index = 0; index < NUM_VICTIMS; index++) begin
          if (victims[index] == null && victim_free_cycle[index] < cycle) slot = index;
        end
        victim_line = $urandom_range(NUM_LINES - 1);
        if (slot != NONE && victim_line != txn.line_index && victim_slot_of_line(
            victim_line
          ) == NONE) begin
          victim = new();
          victim.slot = slot;
          victim.line_index = victim_line;
          victim.snoop = chance(90);
          victim.blocker = null;
          if (line_last[victim_line] != null && line_last[victim_line].decided &&
              !line_last[victim_line].complete) begin
            victim.blocker = line_last[victim_line];
            count_victim_wait++;
          end
          sf_trk_vic_valid_c6 = 1'b1;
          sf_trk_vic_c6.slot  = cha_victim_t'(slot);
          sf_trk_vic_c6.line  = lines[victim_line];
          if (victim.snoop && chance(50)) begin
            sf_trk_vic_c6.host_present = 1'b1;
            victim.snoop_port = cha_port_t'(HOST_PORT);
          end else if (victim.snoop) begin
            sf_trk_vic_c6.owner_valid = 1'b1;
            sf_trk_vic_c6.owner = cha_region_t'($urandom_range(NUM_REGIONS - 1));
            if (sf_trk_vic_c6.owner == failed_region) begin
              sf_trk_vic_c6.owner = cha_region_t'((failed_region + 1) % NUM_REGIONS);
            end
            victim.snoop_port = cha_port_t'(sf_trk_vic_c6.owner);
          end
          victims[slot] = victim;
          victim.trk = NONE;
          victim.made_cycle = cycle;
          victims_unstarted.push_back(victim);
          count_victim++;
        end
      end
    end
    sf_trk_dec_valid_c6 = 1'b1;
    sf_trk_dec_c6 = decision;
  endtask

  function automatic bit mem_read_queue_empty();
    foreach (all_txns[index]) begin
      if (all_txns[index].decided && all_txns[index].decision.read_mem && !all_txns[index].read_sent &&
          all_txns[index].trk != NONE && sf_trk_dec_c6.trk != cha_trk_t'(all_txns[index].trk)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic snoop_answered(int unsigned trk, bit dirty, bit lost);
    if (victim_of_trk[trk] != null) begin
      victim_of_trk[trk].snoop_done = 1'b1;
      victim_of_trk[trk].dirty = dirty;
      victim_of_trk[trk].lost = lost;
    end else begin
      trk_owner[trk].snoop_done = 1'b1;
      trk_owner[trk].dirty = dirty;
      trk_owner[trk].lost = lost;
      update_complete(trk_owner[trk]);
    end
    if (dirty) count_dirty++;
    if (lost) count_lost++;
  endtask

  // Rules for a decided transaction of a failed requester
  // A data request counts as sent once the region's port took it. A writeback as owner
  // whose data is not complete writes its line poisoned, sent or not.
  function automatic void orphan_decided(txn_c txn);
    bit datareq_taken;
    datareq_taken = txn.datareq_taken || txn.datareq_take_in_flight;
    if (txn.decision.data_request && !datareq_taken && txn.opcode != OP_WRITEBACK) begin
      txn.cancelled = 1'b1;
      count_cancel++;
    end
    if (txn.decision.data_request && (datareq_taken || txn.opcode == OP_WRITEBACK) &&
        txn.beats + txn.beats_in_flight != BEATS) begin
      txn.data_lost = 1'b1;
    end
    if (txn.opcode == OP_READ_OWN && txn.decision.send_data && !txn.data_sent && !txn.evict_owed) begin
      txn.evict_owed = 1'b1;
    end

    // A read-own whose data the region took and whose acknowledge never comes is a lost
    // line. Its poisoned write waits for a write of collected data still outstanding.
    if (txn.opcode == OP_READ_OWN && txn.decision.send_data && txn.data_sent &&
        (txn.data_taken || txn.take_in_flight) &&
        txn.decision.wait_ack && !txn.ack_sent && !txn.ack_in_flight) begin
      txn.ack_lost   = 1'b1;
      txn.evict_owed = 1'b1;
      count_ack_lost++;
      if (txn.write_sent && !txn.write_done) begin
        txn.rewrite_owed = 1'b1;
        count_rewrite_wait++;
      end else if (txn.write_sent) begin
        txn.write_sent = 1'b0;
        txn.write_done = 1'b0;
      end
    end

    // A read-own whose data never left the response unit is as one that sent nothing
    if (txn.opcode == OP_READ_OWN && txn.decision.send_data && txn.data_sent &&
        !txn.data_taken && !txn.take_in_flight && !txn.evict_owed) begin
      txn.evict_owed = 1'b1;
      count_untaken++;
    end
  endfunction

  // Fail a region: answers owed to it are dropped, answers it owes are lost
  task automatic start_failure(cha_region_t region);
    event_t kept[$];
    failed_region = region;
    fail_end = cycle + $urandom_range(300, 50);
    count_failures++;

    // Beats and acks due in the next five cycles are already past the port; later ones are dropped
    kept = {};
    foreach (beat_events[index]) begin
      if (trk_owner[beat_events[index].trk].port != region) begin
        kept.push_back(beat_events[index]);
      end else if (beat_events[index].due <= cycle + 5) begin
        kept.push_back(beat_events[index]);
        trk_owner[beat_events[index].trk].beats_in_flight++;
        count_in_flight++;
      end
    end
    beat_events = kept;
    kept = {};
    foreach (ack_events[index]) begin
      if (trk_owner[ack_events[index].trk].port != region) begin
        kept.push_back(ack_events[index]);
      end else if (ack_events[index].due <= cycle + 5) begin
        kept.push_back(ack_events[index]);
        trk_owner[ack_events[index].trk].ack_in_flight = 1'b1;
        count_in_flight++;
      end
    end
    ack_events = kept;
    kept = {};
    foreach (take_events[index]) begin
      if (trk_owner[take_events[index].trk].port != region) begin
        kept.push_back(take_events[index]);
      end else if (take_events[index].due <= cycle) begin
        kept.push_back(take_events[index]);
        trk_owner[take_events[index].trk].take_in_flight = 1'b1;
        count_in_flight++;
      end
    end
    take_events = kept;
    kept = {};
    foreach (datareq_events[index]) begin
      if (trk_owner[datareq_events[index].trk].port != region) begin
        kept.push_back(datareq_events[index]);
      end else if (datareq_events[index].due <= cycle) begin
        kept.push_back(datareq_events[index]);
        trk_owner[datareq_events[index].trk].datareq_take_in_flight = 1'b1;
        count_in_flight++;
      end
    end
    datareq_events = kept;
    foreach (all_txns[index]) begin
      if (!all_txns[index].complete && !all_txns[index].walk && all_txns[index].port == region) begin
        all_txns[index].orphan = 1'b1;
        count_orphans++;
        if (!all_txns[index].decided && !all_txns[index].in_lookup && all_txns[index] != alloc_pending &&
            !(trk_sf_lkp_valid_c3 && all_txns[index].trk == 32'(trk_sf_lkp_c3.trk))) begin
          all_txns[index].no_lookup = 1'b1;
        end
        if (all_txns[index].error_req) begin
          all_txns[index].complete = 1'b1;
          completed++;
        end else if (all_txns[index].decided) begin
          if (all_txns[index].decision.read_mem && !all_txns[index].read_done) count_orphan_read++;
          orphan_decided(all_txns[index]);
        end
        update_complete(all_txns[index]);
      end
      if (!all_txns[index].complete && all_txns[index].decided && all_txns[index].decision.recall &&
          all_txns[index].decision.recall_region == region && !all_txns[index].snoop_sent) begin
        all_txns[index].snoop_done = 1'b1;
        all_txns[index].lost = 1'b1;
        count_lost++;
        update_complete(all_txns[index]);
      end
    end
    for (int unsigned slot = 0; slot < NUM_VICTIMS; slot++) begin
      if (victims[slot] != null && victims[slot].snoop &&
          victims[slot].snoop_port == cha_port_t'(region)) begin
        victims[slot].fail_seen = 1'b1;
      end
    end
    for (int unsigned index = error_queue.size(); index > 0; index--) begin
      if (error_queue[index-1].port == region) error_queue.delete(index - 1);
    end

    // Outstanding recalls to the region end as lost, pending beats and acks from it are dropped
    foreach (snoop_events[index]) begin
      if (snoop_events[index].value[15:8] == region) begin
        snoop_events[index].value[1] = 1'b1;
        snoop_events[index].value[0] = 1'b0;
      end
    end
    kept = {};
    foreach (wake_events[index]) begin
      if (!trk_owner[wake_events[index].trk].orphan) kept.push_back(wake_events[index]);
    end
    wake_events = kept;
  endtask

  // ---------------------------------------------------------------------------
  // Observe the tracker at the rising edge
  // ---------------------------------------------------------------------------

  task automatic observe();
    txn_c txn;
    victim_c victim;
    int unsigned trk;
    int unsigned line_index;
    bit expect_fast;

    // Slot clears name the entry of the request or walk taken in the cycle before, and the
    // entry of a victim started then, in the order the victims were made
    txn = null;
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (trk_dbuf_clear[entry]) begin
        clear_pulses++;
        if (read_issued[entry]) fail($sformatf("slot %0d cleared with a read outstanding", entry));
        if (alloc_pending == null || entry != alloc_pending_idx) begin
          if (victims_unstarted.size() == 0) begin
            fail($sformatf("unexpected clear of slot %0d", entry));
          end else begin
            victim = victims_unstarted.pop_front();
            if (victim_of_trk[entry] != null || (trk_owner[entry] != null && !trk_owner[entry].complete &&
                                                 !(trk_owner[entry].orphan && !trk_owner[entry].decided)))
              fail($sformatf("victim started on entry %0d, which is in use", entry));
            if (!no_requester_prev[entry])
              fail($sformatf("victim start on %0d not reported", entry));
            if (victims[victim.slot] != victim) fail("victim started after its slot was freed");
            victim.trk = entry;
            victim_of_trk[entry] = victim;
            if (victim.made_cycle + 1 < cycle) victims_late++;
          end
        end else begin
          if (txn != null) fail($sformatf("unexpected clear of slot %0d", entry));
          if (no_requester_prev[entry] != alloc_pending_walk)
            fail($sformatf("entry %0d reported with the wrong requester flag", entry));
          txn = alloc_pending;
          if (trk_owner[entry] != null && !trk_owner[entry].complete) begin
            if (trk_owner[entry].orphan && !trk_owner[entry].decided) begin
              drop_orphan(trk_owner[entry]);
            end else begin
              show_txn(trk_owner[entry]);
              fail($sformatf("tracker %0d reused while its transaction is open", entry));
            end
          end
          txn.trk = entry;
          trk_owner[entry] = txn;
        end
      end
    end
    if (alloc_pending != null && txn == null) fail("request taken without a slot clear");
    alloc_pending = null;
    no_requester_prev = trk_ing_no_requester;

    // Requests and spawns taken
    if (ing_trk_req_valid_c2 && trk_ing_req_ready_c2) begin
      all_txns.push_back(ing_pending);
      if (failed_region != NONE && ing_pending.port == failed_region) begin
        count_dropped++;
        ing_pending.orphan   = 1'b1;
        ing_pending.complete = 1'b1;
      end else begin
        allocations++;
        alloc_pending = ing_pending;
        alloc_pending_idx = trk_ing_alloc_idx_c2;
        alloc_pending_walk = 1'b0;
        if (trk_ing_alloc_idx_c2 != dut.alloc_idx_q) fail("allocation index differs from the pick");
        if (ing_pending.error_req) begin
          error_queue.push_back(ing_pending);
          count_error_req++;
        end else begin
          if (line_queue[ing_pending.line_index].size() != 0) count_conflict++;
          line_queue[ing_pending.line_index].push_back(ing_pending);
        end
      end
      ing_pending = null;
    end
    if (walk_trk_spawn_valid && trk_walk_spawn_ready) begin
      allocations++;
      alloc_pending = walk_pending;
      alloc_pending_idx = dut.alloc_idx_q;
      alloc_pending_walk = 1'b1;
      line_queue[walk_pending.line_index].push_back(walk_pending);
      all_txns.push_back(walk_pending);
      walks_spawned++;
      walk_pending = null;
    end
    if (ing_trk_req_valid_c2 && walk_trk_spawn_valid && trk_ing_req_ready_c2 && trk_walk_spawn_ready) begin
      fail("request and walk spawn taken in one cycle");
    end

    // Lookups
    if (trk_sf_lkp_valid_c3 && sf_trk_lkp_ready_c3) begin
      trk = trk_sf_lkp_c3.trk;
      line_index = line_lookup(trk_sf_lkp_c3.line);
      txn = trk_owner[trk];
      if (line_index == NONE || txn == null || txn.complete || txn.error_req ||
          line_index != txn.line_index) begin
        fail($sformatf("lookup from tracker %0d that holds no open transaction on the line", trk));
      end else if (txn.no_lookup && trk_sf_lkp_c3.opcode != OP_EVICT) begin
        fail($sformatf("lookup from tracker %0d after its region failed", trk));
      end else if (trk_sf_lkp_c3.opcode == OP_EVICT && txn.opcode != OP_EVICT) begin
        if (!txn.evict_owed || txn.evict_done || (txn.evict_started && !txn.replay_allowed)) begin
          fail($sformatf("unexpected evict lookup from tracker %0d", trk));
        end
        if (!snoops_finished(
            txn
          ) || !reads_finished(
            txn
          ) || (write_owed(
            txn
          ) && !txn.write_done)) begin
          fail($sformatf("evict lookup from tracker %0d before its other work ended", trk));
        end
        if (trk_sf_lkp_c3.kind != LKP_REPLAY || trk_sf_lkp_c3.port != txn.port)
          fail("evict lookup fields");
        txn.evict_started = 1'b1;
        txn.replay_allowed = 1'b0;
        txn.parked = 1'b0;
        txn.in_lookup = 1'b1;
        count_evict++;
        schedule(decision_pipe, cycle + 3, trk, 0);
      end else if (txn.looked_up) begin
        if (!txn.replay_allowed) begin
          fail($sformatf("tracker %0d looked up again without a wake", trk));
        end
        if (trk_sf_lkp_c3.kind != (txn.walk ? LKP_WALK : LKP_REPLAY)) fail("replay lookup kind");
        if (cycle - txn.replay_cycle > max_replay_wait) max_replay_wait = cycle - txn.replay_cycle;
        txn.replay_allowed = 1'b0;
        txn.parked = 1'b0;
        txn.in_lookup = 1'b1;
        schedule(decision_pipe, cycle + 3, trk, 0);
      end else begin
        // Requests ahead on the line must have ended or been dropped with a failed region
        while (line_queue[line_index].size() != 0 && line_queue[line_index][0] != txn) begin
          if (line_queue[line_index][0].orphan && !line_queue[line_index][0].looked_up) begin
            drop_orphan(line_queue[line_index].pop_front());
          end else begin
            fail($sformatf(
                 "tracker %0d looked up ahead of an older request on line %0d", trk, line_index));
            void'(line_queue[line_index].pop_front());
          end
        end
        if (line_queue[line_index].size() == 0) begin
          fail("lookup of a request that is not waiting on the line");
        end else begin
          void'(line_queue[line_index].pop_front());
          if (line_last[line_index] != null && !line_last[line_index].complete &&
              line_last[line_index].orphan && !line_last[line_index].decided &&
              !line_last[line_index].in_lookup) begin
            drop_orphan(line_last[line_index]);
          end
          if (line_last[line_index] != null && !line_last[line_index].complete) begin
            show_txn(line_last[line_index]);
            show_txn(txn);
            fail($sformatf("line %0d looked up before its previous transaction ended", line_index));
          end
          if (trk_sf_lkp_c3.opcode != txn.opcode || trk_sf_lkp_c3.port != txn.port ||
              trk_sf_lkp_c3.kind != (txn.walk ? LKP_WALK : LKP_NEW) ||
              (txn.walk && trk_sf_lkp_c3.walk_region != txn.walk_region)) begin
            fail($sformatf("lookup of tracker %0d does not match its request", trk));
          end
          txn.looked_up = 1'b1;
          txn.in_lookup = 1'b1;
          line_last[line_index] = txn;
          schedule(decision_pipe, cycle + 3, trk, 0);
        end
      end
    end

    // Slot poison with the decision of a lost line, with a lost recall, or when the recall
    // target failed before the recall was sent
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      bit expect_pulse;
      bit allow_pulse;
      expect_pulse = (sf_trk_dec_valid_c6 && sf_trk_dec_c6.poison && !sf_trk_dec_c6.park &&
                      !sf_trk_dec_c6.alloc_wait && sf_trk_dec_c6.trk == cha_trk_t'(entry)) ||
                     snp_trk_lost[entry];
      allow_pulse = expect_pulse;
      if (victim_of_trk[entry] != null) begin
        victim = victim_of_trk[entry];
        if (victim.fail_seen && !victim.snoop_sent) allow_pulse = 1'b1;
        if (trk_dbuf_poison[entry] && victim != null) victim.slot_poisoned = 1'b1;
      end else begin
        txn = trk_owner[entry];
        if (txn != null && txn.lost && !txn.snoop_sent) allow_pulse = 1'b1;
        if (trk_dbuf_poison[entry] && txn != null) txn.slot_poisoned = 1'b1;
      end
      if ((trk_dbuf_poison[entry] && !allow_pulse) || (expect_pulse && !trk_dbuf_poison[entry])) begin
        fail($sformatf("slot poison pulse of tracker %0d", entry));
      end
      if (trk_dbuf_poison[entry]) count_slot_poison++;
    end

    // Fast read path check for a decision of this cycle
    if (sf_trk_dec_valid_c6 && sf_trk_dec_c6.read_mem) begin
      expect_fast = !read_held && mem_read_queue_empty();
      if (expect_fast) begin
        count_fast_read++;
        if (!trk_mem_rd_valid || trk_mem_rd.trk != sf_trk_dec_c6.trk) begin
          fail($sformatf(
               "read of tracker %0d not presented in its decision cycle", sf_trk_dec_c6.trk));
        end
      end
    end
    read_held = trk_mem_rd_valid && !mem_trk_rd_ready;

    // Snoops and recalls
    if (trk_snp_cmd_valid) begin
      trk = trk_snp_cmd.trk;
      if (!snp_trk_port_ready[trk_snp_cmd.port]) fail("snoop to a port without room");
      if (rcm_trk_failed_port(trk_snp_cmd.port)) fail("snoop to a failed region");
      if (victim_of_trk[trk] != null) begin
        victim = victim_of_trk[trk];
        if (!victim.snoop || victim.snoop_sent) begin
          fail($sformatf("unexpected snoop from victim tracker %0d", trk));
        end else begin
          if (victim.blocker != null && !victim.blocker.complete) begin
            fail("victim snoop before the decided transaction on its line ended");
          end
          if (trk_snp_cmd.port != victim.snoop_port) fail("victim snoop to the wrong port");
          if (trk_snp_cmd.line != lines[victim.line_index]) fail("victim snoop line");
          victim.snoop_sent = 1'b1;
          schedule(snoop_events, cycle + $urandom_range(40, 2), trk, chance(40
                   ) | (32'(trk_snp_cmd.port) << 8));
        end
      end else begin
        txn = trk_owner[trk];
        if (txn == null || !txn.decided || txn.snoop_sent ||
            !(txn.decision.snoop_host || txn.decision.recall)) begin
          fail($sformatf("unexpected snoop from tracker %0d", trk));
        end else begin
          if (trk_snp_cmd.port != (txn.decision.snoop_host ? cha_port_t'(HOST_PORT) :
                                   cha_port_t'(txn.decision.recall_region))) begin
            fail("snoop to the wrong port");
          end
          if (trk_snp_cmd.line != lines[txn.line_index]) fail("snoop line");
          txn.snoop_sent = 1'b1;
          schedule(snoop_events, cycle + $urandom_range(40, 2), trk, chance(30
                   ) | (32'(trk_snp_cmd.port) << 8));
        end
      end
    end

    // Memory reads
    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      trk = trk_mem_rd.trk;
      txn = trk_owner[trk];
      if (read_issued[trk]) fail($sformatf("read ID %0d reissued while outstanding", trk));
      if (txn == null || !txn.decided || !txn.decision.read_mem || txn.read_sent) begin
        fail($sformatf("unexpected read from tracker %0d", trk));
      end else begin
        if (trk_mem_rd.line != lines[txn.line_index]) fail("read line");
        txn.read_sent = 1'b1;
        read_issued[trk] = 1'b1;
        schedule(read_events, cycle + $urandom_range(80, 5), trk, 0);
      end
    end

    // Memory writes
    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      trk = trk_mem_wr.slot;
      if (victim_of_trk[trk] != null) begin
        victim = victim_of_trk[trk];
        if (!victim.snoop_sent && victim.fail_seen && victim.slot_poisoned) begin
          victim.snoop_done = 1'b1;
          victim.lost = 1'b1;
          count_lost++;
        end
        if (victim == null || !victim.snoop_done || !(victim.dirty || victim.lost) ||
            victim.write_sent) begin
          fail($sformatf("unexpected write from victim tracker %0d", trk));
        end else begin
          if (trk_mem_wr.line != lines[victim.line_index]) fail("victim write line");
          if (trk_mem_wr.poison) fail("victim write poison");
          if (victim.lost && !victim.slot_poisoned)
            fail("lost victim line written without slot poison");
          victim.write_sent = 1'b1;
          schedule(write_events, cycle + $urandom_range(10, 1), trk, 0);
        end
      end else begin
        txn = trk_owner[trk];
        if (txn == null || !txn.decided || !write_owed(txn) || txn.write_sent) begin
          if (txn != null) show_txn(txn);
          fail($sformatf("unexpected write from tracker %0d", trk));
        end else begin
          if (!snoops_finished(
              txn
            ) || !reads_finished(
              txn
            ) || (data_owed(
              txn
            ) && txn.beats != BEATS)) begin
            fail($sformatf("write from tracker %0d before its data is in", trk));
          end
          if (trk_mem_wr.line != lines[txn.line_index]) fail("write line");
          if (trk_mem_wr.poison != write_poison(txn)) begin
            fail($sformatf("write poison of tracker %0d", trk));
          end
          if (txn.lost && !txn.slot_poisoned) begin
            fail($sformatf("lost line of tracker %0d written without slot poison", trk));
          end
          txn.write_sent = 1'b1;
          schedule(write_events, cycle + (chance(10) ? $urandom_range(60, 20) : $urandom_range(10, 1
                   )), trk, 0);
        end
      end
    end

    // Responses
    if (trk_rsp_cmd_valid) begin
      if (!rsp_trk_port_ready[trk_rsp_cmd.port]) fail("response to a port without room");
      if (rcm_trk_failed_port(trk_rsp_cmd.port)) fail("response to a failed region");
      check_response();
    end

    // Victim slot freed
    if (trk_sf_vic_free_valid_q) begin
      victim = victims[trk_sf_vic_free_slot_q];
      if (victim == null) begin
        fail("free of an idle victim slot");
      end else begin
        if (victim.snoop && !victim.snoop_done)
          fail("victim slot freed before its snoop was answered");
        if ((victim.dirty || victim.lost) && !victim.write_done)
          fail("victim slot freed before its write");
        if (victim.blocker != null && !victim.blocker.complete)
          fail("victim freed before its blocker");
        if (victim.trk == NONE) fail("victim slot freed before the victim started");
        else victim_of_trk[victim.trk] = null;
        for (int unsigned index = 0; index < all_txns.size(); index++) begin
          if (all_txns[index].parked && all_txns[index].park_slot == trk_sf_vic_free_slot_q) begin
            allow_replay(all_txns[index]);
          end
        end
        victims[trk_sf_vic_free_slot_q] = null;
        victim_free_cycle[trk_sf_vic_free_slot_q] = cycle;
      end
    end

    // A park on the slot freed in this cycle replays at once
    if (sf_trk_dec_valid_c6 && sf_trk_dec_c6.park && trk_sf_vic_free_valid_q &&
        sf_trk_dec_c6.park_slot == trk_sf_vic_free_slot_q) begin
      allow_replay(trk_owner[sf_trk_dec_c6.trk]);
    end

    // Replays and progress within bounds
    if (cycle % 64 == 0) begin
      txn_c open_txns[$];
      foreach (all_txns[index]) begin
        if (!all_txns[index].complete) open_txns.push_back(all_txns[index]);
      end
      all_txns = open_txns;
    end
    foreach (all_txns[index]) begin
      if (!all_txns[index].complete && all_txns[index].replay_allowed && !all_txns[index].orphan &&
          cycle > all_txns[index].replay_cycle + 64) begin
        show_txn(all_txns[index]);
        fail($sformatf("tracker %0d did not look up again within 64 cycles", all_txns[index].trk));
        all_txns[index].replay_cycle = NONE - 1000;
      end
    end
    if (all_txns.size() != 0 && cycle > last_progress + 5000) begin
      dump_open();
      fail("no transaction completed for 5000 cycles");
      $display("TEST cha_tracker_tb FAILED: no progress for 5000 cycles");
      $finish;
    end

    // Pulses
    if (trk_walk_spawn_done) walk_done_pulses++;
    if (walk_done_pulses > walks_complete) fail("more walk done pulses than complete walks");
    if (trk_err_valid) begin
      error_records++;
      if (trk_err.code != ERR_UNEXP_RSP) fail("error record code");
    end
  endtask

  // List the open transactions after a stall
  function automatic void dump_open();
    int unsigned shown;
    shown = 0;
    foreach (all_txns[index]) begin
      if (!all_txns[index].complete && shown < 12) begin
        shown++;
        show_txn(all_txns[index]);
      end
    end
  endfunction

  function automatic void show_txn(txn_c txn);
    $display(
      "txn %0d: trk %0d line %0d port %0d opcode %0d walk %0d orphan %0d looked %0d decided %0d parked %0d replay %0d",
      txn.id, txn.trk, txn.line_index, txn.port, txn.opcode, txn.walk, txn.orphan, txn.looked_up,
      txn.decided, txn.parked, txn.replay_allowed);
    $display(
      "  snoop %0d/%0d read %0d/%0d dreq %0d beats %0d data %0d comp %0d write %0d/%0d ack %0d evict %0d/%0d/%0d lost %0d cancel %0d",
      txn.snoop_sent, txn.snoop_done, txn.read_sent, txn.read_done, txn.datareq_sent, txn.beats,
      txn.data_sent, txn.comp_sent, txn.write_sent, txn.write_done, txn.ack_sent, txn.evict_owed,
      txn.evict_started, txn.evict_done, txn.lost, txn.cancelled);
    $display("  decision %p", txn.decision);
  endfunction

  function automatic void drop_orphan(txn_c txn);
    txn.complete = 1'b1;
    completed++;
    count_dropped++;
  endfunction

  task automatic check_response();
    txn_c txn;
    int unsigned trk;
    trk = trk_rsp_cmd.slot;

    // Error answers match the oldest error request of that port and ID
    if (trk_rsp_cmd.error) begin
      txn = null;
      foreach (error_queue[index]) begin
        if (error_queue[index].port == trk_rsp_cmd.port &&
            error_queue[index].txn_id == trk_rsp_cmd.txn_id) begin
          txn = error_queue[index];
          error_queue.delete(index);
          break;
        end
      end
      if (txn == null) begin
        fail("error answer without an error request");
        return;
      end
      if (trk_owner[trk] != txn) fail($sformatf("error answer from tracker %0d, not its own", trk));
      if (trk_rsp_cmd.kind != (txn.opcode inside {OP_CLEAN_UNIQUE, OP_WRITEBACK, OP_EVICT,
                                                   OP_WRITE_PARTIAL} ? RSPK_COMP : RSPK_DATA)) begin
        fail("error answer kind");
      end
      if (trk_rsp_cmd.grant != GRANT_NONE) fail("error answer grant");
      txn.data_sent = 1'b1;
      update_complete(txn);
      return;
    end

    txn = trk_owner[trk];
    if (txn == null || !txn.decided || txn.error_req) begin
      fail($sformatf("response from idle tracker %0d", trk));
      return;
    end
    if (txn.orphan) fail($sformatf("response of tracker %0d to a failed requester", trk));
    if (trk_rsp_cmd.port != txn.port || trk_rsp_cmd.txn_id != txn.txn_id) begin
      fail($sformatf("response of tracker %0d to the wrong requester", trk));
    end
    if (!snoops_finished(txn)) fail($sformatf("response of tracker %0d before its snoop", trk));
    case (trk_rsp_cmd.kind)
      RSPK_DATAREQ: begin
        if (!txn.decision.data_request || txn.datareq_sent) fail("unexpected data request");
        txn.datareq_sent = 1'b1;
        if (txn.port < NUM_REGIONS) begin
          schedule(datareq_events, cycle + $urandom_range(20, 1), trk, 0);
        end else begin
          txn.datareq_taken = 1'b1;
          schedule(beat_events, cycle + $urandom_range(20, 2), trk, 0);
          schedule(beat_events, cycle + $urandom_range(20, 2), trk, 1);
        end
      end
      RSPK_DATA: begin
        if (!txn.decision.send_data || txn.data_sent) fail("unexpected data");
        if (!reads_finished(txn)) fail("data before the memory read returned");
        if (trk_rsp_cmd.grant != txn.decision.grant) fail("data grant");
        if (trk_rsp_cmd.poison) fail("data poison");
        if (txn.lost && !txn.slot_poisoned) fail("lost line answered without slot poison");
        txn.data_sent = 1'b1;
        if (txn.decision.wait_ack && txn.port < NUM_REGIONS) begin
          schedule(take_events, cycle + $urandom_range(30, 1), trk, 0);
        end else if (txn.decision.wait_ack) begin
          schedule(ack_events, cycle + $urandom_range(100, 2), trk, 0);
        end
      end
      default: begin
        if (!txn.decision.send_comp || txn.comp_sent) fail("unexpected completion");
        if (!reads_finished(txn)) fail("completion before the memory read returned");
        if (trk_rsp_cmd.grant != txn.decision.grant) fail("completion grant");
        txn.comp_sent = 1'b1;
        if (txn.decision.wait_ack) schedule(ack_events, cycle + $urandom_range(100, 2), trk, 0);
      end
    endcase
    update_complete(txn);
  endtask

  always @(posedge clk) begin
    if (rst_n) observe();
  end

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      drive_inputs();
      if (cycle > MAX_CYCLES) begin
        $display("TEST cha_tracker_tb FAILED: cycle watchdog expired after %0d cycles", cycle);
        $error("cycle watchdog expired");
        $finish;
      end
    end
  end

  // Main sequence
  initial begin
    int unsigned open_count;

    rst_n = 1'b0;
    cycle = 0;
    traffic_on = 1'b0;
    ing_trk_req_valid_c2 = 1'b0;
    ing_trk_req_c2 = '0;
    ing_trk_rsp_valid_q = 1'b0;
    ing_trk_rsp_q = '0;
    dbuf_trk_beat_valid_q = 1'b0;
    dbuf_trk_beat_slot_q = '0;
    dbuf_trk_beat_num_q = '0;
    sf_trk_lkp_ready_c3 = 1'b0;
    sf_trk_dec_valid_c6 = 1'b0;
    sf_trk_dec_c6 = '0;
    sf_trk_vic_valid_c6 = 1'b0;
    sf_trk_vic_c6 = '0;
    sf_trk_wake_valid_q = 1'b0;
    sf_trk_wake_trk_q = '0;
    snp_trk_port_ready = '0;
    snp_trk_done = '0;
    snp_trk_dirty = '0;
    snp_trk_lost = '0;
    ing_trk_held = '0;
    mem_trk_rd_ready = 1'b0;
    mem_trk_rd_done_valid = 1'b0;
    mem_trk_rd_done = '0;
    mem_trk_wr_ready = 1'b0;
    mem_trk_wr_done_valid = 1'b0;
    mem_trk_wr_done_slot = '0;
    rsp_trk_port_ready = '0;
    rsp_trk_dat_sent_q = '0;
    rsp_trk_datareq_sent_q = '0;
    walk_trk_spawn_valid = 1'b0;
    walk_trk_spawn = '0;
    rcm_trk_failed = '0;
    for (int unsigned index = 0; index < NUM_LINES; index++) begin
      lines[index] = cha_line_t'({$urandom(), $urandom()});
    end
    for (int unsigned slot = 0; slot < NUM_VICTIMS; slot++) victim_free_cycle[slot] = 0;
    victims_late = 0;
    no_requester_prev = '0;
    failed_region = NONE;
    last_progress = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tracker tb: %0d requests on %0d lines", NUM_REQUESTS, NUM_LINES);
    traffic_on = 1'b1;
    while (issued_requests < NUM_REQUESTS) begin
      @(negedge clk);
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d requests issued, %0d errors", cycle, issued_requests, errors);
      end
    end
    traffic_on = 1'b0;

    // Drain
    repeat (3000) @(negedge clk);
    open_count = 0;
    foreach (all_txns[index]) begin
      if (!all_txns[index].complete && all_txns[index].orphan && !all_txns[index].decided &&
          !all_txns[index].in_lookup) begin
        drop_orphan(all_txns[index]);
      end
      if (!all_txns[index].complete) begin
        open_count++;
        if (open_count <= 5) begin
          fail($sformatf(
               "transaction %0d (tracker %0d, opcode %0d) never completed",
               all_txns[index].id,
               all_txns[index].trk,
               all_txns[index].opcode
               ));
        end
      end
    end
    for (int unsigned slot = 0; slot < NUM_VICTIMS; slot++) begin
      if (victims[slot] != null) fail($sformatf("victim slot %0d never freed", slot));
    end
    if (victims_unstarted.size() != 0)
      fail($sformatf("%0d victims never started", victims_unstarted.size()));
    if (walk_done_pulses != walks_spawned) begin
      fail($sformatf("%0d walk done pulses for %0d walks", walk_done_pulses, walks_spawned));
    end
    if (error_records != bogus_acks) begin
      fail($sformatf("%0d error records for %0d unexpected responses", error_records, bogus_acks));
    end
    if (clear_pulses != allocations + count_victim) begin
      fail($sformatf("%0d slot clears for %0d allocations", clear_pulses, allocations + count_victim
           ));
    end
    if (!trk_ing_req_ready_c2 && !trk_walk_spawn_ready) fail("tracker not free after the drain");
    if (!dut.alloc_ok_q) fail("no free entry after the drain");
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (dut.entry_q[entry].valid) fail($sformatf("entry %0d still held after the drain", entry));
    end

    $display("requests %0d, conflicts %0d, error requests %0d, walks %0d", allocations,
             count_conflict, count_error_req, walks_spawned);
    $display("parks %0d (race %0d), alloc waits %0d (wake with decision %0d), replays %0d",
             count_park, count_park_race, count_alloc_wait, count_wake_same, count_replay);
    $display(
      "victims %0d (waiting %0d, started late %0d), fast reads %0d, dirty answers %0d, bad responses %0d",
      count_victim, count_victim_wait, victims_late, count_fast_read, count_dirty, bogus_acks);
    $display("longest wait from wake to lookup %0d cycles", max_replay_wait);
    $display("region failures %0d, orphaned requests %0d (with a read %0d), lost answers %0d",
             count_failures, count_orphans, count_orphan_read, count_lost);
    $display("dropped requests %0d, cancelled writes %0d, evict lookups %0d, poisoned slots %0d",
             count_dropped, count_cancel, count_evict, count_slot_poison);
    $display("lost acknowledges %0d, answers in flight at a failure %0d", count_ack_lost,
             count_in_flight);
    $display("read-own data never taken at a failure %0d, poisoned writes behind a write %0d",
             count_untaken, count_rewrite_wait);
    $display("victim recalls dropped by an evict %0d", count_owner_clear);
    if (trk_rcm_busy != '0) fail("region busy after the drain");
    if (count_conflict == 0 || count_park == 0 || count_alloc_wait == 0 || count_victim == 0 ||
        count_victim_wait == 0 || count_fast_read == 0 || count_error_req == 0 ||
        count_failures == 0 || count_lost == 0 || count_orphan_read == 0 || count_dropped == 0 ||
        count_cancel == 0 || count_evict == 0 || count_slot_poison == 0 || count_ack_lost == 0 ||
        count_in_flight == 0 || count_untaken == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("TEST cha_tracker_tb PASSED");
    end else begin
      $display("TEST cha_tracker_tb FAILED: %0d errors", errors);
      $error("tracker testbench failed");
    end
    $finish;
  end

endmodule
