// Cartmel-HA transaction tracker

module cha_tracker
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Requests from the ingress
  input  logic                            ing_trk_req_valid_c2_i,
  input  cha_ing_req_t                    ing_trk_req_c2_i,
  output logic                            trk_ing_req_ready_c2_o,
  output cha_trk_t                        trk_ing_alloc_idx_c2_o,
  output logic         [NUM_TRACKERS-1:0] trk_ing_no_requester_o,
  input  logic                            ing_trk_rsp_valid_q_i,
  input  cha_ing_rsp_t                    ing_trk_rsp_q_i,
  output logic         [NUM_TRACKERS-1:0] trk_ing_dat_expect_o,
  output cha_port_t    [NUM_TRACKERS-1:0] trk_ing_dat_port_o,

  // Data buffer
  input  logic     [       BEATS-1:0] dbuf_trk_beat_valid_q_i,
  input  cha_trk_t [       BEATS-1:0] dbuf_trk_beat_slot_q_i,
  output logic     [NUM_TRACKERS-1:0] trk_dbuf_clear_o,
  output logic     [NUM_TRACKERS-1:0] trk_dbuf_poison_o,

  // Snoop filter
  output logic            trk_sf_lkp_valid_c3_o,
  output cha_lookup_t     trk_sf_lkp_c3_o,
  input  logic            sf_trk_lkp_ready_c3_i,
  input  logic            sf_trk_dec_valid_c6_i,
  input  cha_decision_t   sf_trk_dec_c6_i,
  input  logic            sf_trk_vic_valid_c6_i,
  input  cha_victim_rec_t sf_trk_vic_c6_i,
  input  logic            sf_trk_wake_valid_q_i,
  input  cha_trk_t        sf_trk_wake_trk_q_i,
  output logic            trk_sf_vic_free_valid_q_o,
  output cha_victim_t     trk_sf_vic_free_slot_q_o,

  // Snoop engine
  output logic                            trk_snp_cmd_valid_o,
  output cha_snp_cmd_t                    trk_snp_cmd_o,
  input  logic         [   NUM_PORTS-1:0] snp_trk_port_ready_i,
  input  logic         [NUM_TRACKERS-1:0] snp_trk_done_i,
  input  logic         [NUM_TRACKERS-1:0] snp_trk_dirty_i,
  input  logic         [NUM_TRACKERS-1:0] snp_trk_lost_i,
  input  logic         [ NUM_REGIONS-1:0] ing_trk_held_i,
  output logic         [NUM_TRACKERS-1:0] trk_snp_wait_valid_o,
  output cha_region_t  [NUM_TRACKERS-1:0] trk_snp_wait_region_o,

  // Memory interface
  output logic             trk_mem_rd_valid_o,
  output cha_mem_rd_t      trk_mem_rd_o,
  input  logic             mem_trk_rd_ready_i,
  input  logic             mem_trk_rd_done_valid_i,
  input  cha_mem_rd_done_t mem_trk_rd_done_i,
  output logic             trk_mem_wr_valid_o,
  output cha_mem_wr_t      trk_mem_wr_o,
  input  logic             mem_trk_wr_ready_i,
  input  logic             mem_trk_wr_done_valid_i,
  input  cha_trk_t         mem_trk_wr_done_slot_i,

  // Response unit
  output logic                            trk_rsp_cmd_valid_o,
  output cha_rsp_cmd_t                    trk_rsp_cmd_o,
  input  logic         [   NUM_PORTS-1:0] rsp_trk_port_ready_i,
  input  logic         [NUM_TRACKERS-1:0] rsp_trk_dat_sent_q_i,
  input  logic         [NUM_TRACKERS-1:0] rsp_trk_datareq_sent_q_i,

  // Walk
  input  logic       walk_trk_spawn_valid_i,
  input  cha_spawn_t walk_trk_spawn_i,
  output logic       trk_walk_spawn_ready_o,
  output logic       trk_walk_spawn_done_o,

  // Region control and error log
  input  logic         [NUM_REGIONS-1:0] rcm_trk_failed_i,
  output logic         [NUM_REGIONS-1:0] trk_rcm_busy_o,
  output logic                           trk_err_valid_o,
  output cha_err_rec_t                   trk_err_o
);

  // Entry state
  cha_trk_entry_t [NUM_TRACKERS-1:0] entry_q;
  logic           [NUM_TRACKERS-1:0] data_wait_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      data_wait_vec[entry] = entry_q[entry].data_wait;
    end
  end

  // Request record
  cha_line_t   [NUM_TRACKERS-1:0]               line_q;
  cha_port_t   [NUM_TRACKERS-1:0]               port_q;
  cha_opcode_e [NUM_TRACKERS-1:0]               opcode_q;
  logic        [NUM_TRACKERS-1:0][TXN_ID_W-1:0] txn_id_q;
  cha_region_t [NUM_TRACKERS-1:0]               walk_region_q;

  // Port status, sized to every value of a port number so that no index passes the end
  localparam int unsigned PORT_SPACE = 2 ** PORT_W;

  logic [PORT_SPACE-1:0] port_failed;
  logic [PORT_SPACE-1:0] port_is_region;
  logic [PORT_SPACE-1:0] snoop_room;
  logic [PORT_SPACE-1:0] response_room;
  logic [PORT_SPACE-1:0] snoop_port_ok;
  logic [PORT_SPACE-1:0] response_port_ok;

  assign port_is_region = PORT_SPACE'({NUM_REGIONS{1'b1}});
  assign port_failed = PORT_SPACE'(rcm_trk_failed_i);
  assign snoop_room = PORT_SPACE'(snp_trk_port_ready_i);
  assign response_room = PORT_SPACE'(rsp_trk_port_ready_i);

  // Schedulers pick with the port status of the cycle before and check the
  // current one at the output, which keeps the neighbours off the pick path
  logic [PORT_SPACE-1:0] port_failed_q;
  logic [PORT_SPACE-1:0] snoop_ready_q;
  logic [PORT_SPACE-1:0] response_ready_q;
  logic [PORT_SPACE-1:0] snoop_pick_ok;
  logic [PORT_SPACE-1:0] response_pick_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_failed_q <= '0;
      snoop_ready_q <= '0;
      response_ready_q <= '0;
    end else begin
      port_failed_q <= port_failed;
      snoop_ready_q <= snoop_room;
      response_ready_q <= response_room;
    end
  end

  // Count the first cycles of a failure, in which answers already past the
  // port may still reach the tracker. The count waits while one of them is
  // still held at the ingress.
  localparam int unsigned FAIL_GRACE = 8;
  localparam int unsigned FAIL_AGE_W = $clog2(FAIL_GRACE + 1);

  logic [NUM_REGIONS-1:0][FAIL_AGE_W-1:0] fail_age_q;
  logic [ PORT_SPACE-1:0]                 port_grace_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_age_q <= '0;
    end else begin
      for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
        if (!rcm_trk_failed_i[region]) begin
          fail_age_q[region] <= '0;
        end else if (!ing_trk_held_i[region] &&
                     (fail_age_q[region] != FAIL_AGE_W'(FAIL_GRACE))) begin
          fail_age_q[region] <= fail_age_q[region] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    port_grace_over = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      port_grace_over[region] = rcm_trk_failed_i[region] &&
                                (fail_age_q[region] == FAIL_AGE_W'(FAIL_GRACE));
    end
  end

  assign snoop_pick_ok = snoop_ready_q & ~port_failed_q;
  assign response_pick_ok = response_ready_q & ~port_failed_q;

  assign snoop_port_ok = snoop_room & ~port_failed;
  assign response_port_ok = response_room & ~port_failed;

  // Region number of a region port; callers check the port is a region
  function automatic cha_region_t port_region(cha_port_t port);
    logic unused_port_msb;
    unused_port_msb = ^port;
    return port[REGION_W-1:0];
  endfunction

  // Requester failure by entry
  logic [NUM_TRACKERS-1:0] requester_failed;
  logic [NUM_TRACKERS-1:0] requester_failed_q;
  logic [NUM_TRACKERS-1:0] requester_grace_over;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      requester_failed[entry] = port_failed[port_q[entry]];
      requester_failed_q[entry] = port_failed_q[port_q[entry]];
      requester_grace_over[entry] = port_grace_over[port_q[entry]];
    end
  end

  // Allocation and line CAM. The pick flags and the queue state are read by the bound
  // checkers only.
  // verilator lint_off UNUSEDSIGNAL
  logic                                          alloc_ok_q;
  logic                                          victim_ok_q;
  logic                                          victim_queue_push;
  logic            [$clog2(NUM_VICTIMS + 1)-1:0] victim_queue_count;
  // verilator lint_on UNUSEDSIGNAL
  cha_trk_t                                      alloc_idx_q;
  cha_trk_t                                      victim_idx_q;
  logic                                          victim_start;
  cha_victim_rec_t                               victim_start_rec;
  logic            [            NUM_VICTIMS-1:0] victim_queue_valid;
  cha_victim_rec_t [            NUM_VICTIMS-1:0] victim_queue_rec;
  logic                                          unused_victim_owner;

  assign unused_victim_owner = ^victim_start_rec.owner;
  logic                           walk_fire;
  logic                           owner_clear_q;
  cha_victim_t                    owner_clear_slot_q;
  cha_port_t                      owner_clear_port_q;
  logic                           insert_error;
  logic                           insert_lookup;
  logic                           cam_hit;
  logic        [NUM_TRACKERS-1:0] cam_match;
  logic        [NUM_TRACKERS-1:0] insert_onehot;
  cha_line_t                      insert_line;
  cha_port_t                      insert_port;
  cha_opcode_e                    insert_opcode;
  cha_region_t                    insert_region;
  logic        [NUM_TRACKERS-1:0] victim_alloc;
  cha_port_t                      victim_port;

  cha_tracker_alloc u_alloc (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ing_trk_req_valid_c2_i(ing_trk_req_valid_c2_i),
    .ing_trk_req_c2_i      (ing_trk_req_c2_i),
    .trk_ing_req_ready_c2_o(trk_ing_req_ready_c2_o),
    .walk_trk_spawn_valid_i(walk_trk_spawn_valid_i),
    .walk_trk_spawn_i      (walk_trk_spawn_i),
    .trk_walk_spawn_ready_o(trk_walk_spawn_ready_o),
    .ing_port_failed_i     (port_failed[ing_trk_req_c2_i.port]),
    .sf_trk_vic_valid_c6_i (sf_trk_vic_valid_c6_i),
    .sf_trk_vic_c6_i       (sf_trk_vic_c6_i),
    .owner_clear_i         (owner_clear_q),
    .owner_clear_slot_i    (owner_clear_slot_q),
    .owner_clear_port_i    (owner_clear_port_q),
    .entry_i               (entry_q),
    .alloc_ok_q_o          (alloc_ok_q),
    .alloc_idx_q_o         (alloc_idx_q),
    .victim_ok_q_o         (victim_ok_q),
    .victim_idx_q_o        (victim_idx_q),
    .victim_start_o        (victim_start),
    .victim_start_rec_o    (victim_start_rec),
    .victim_queue_push_o   (victim_queue_push),
    .victim_queue_count_o  (victim_queue_count),
    .victim_queue_valid_o  (victim_queue_valid),
    .victim_queue_rec_o    (victim_queue_rec),
    .walk_fire_o           (walk_fire),
    .insert_error_o        (insert_error),
    .insert_lookup_o       (insert_lookup),
    .cam_hit_o             (cam_hit),
    .cam_match_o           (cam_match),
    .insert_onehot_o       (insert_onehot),
    .insert_line_o         (insert_line),
    .insert_port_o         (insert_port),
    .insert_opcode_o       (insert_opcode),
    .insert_region_o       (insert_region),
    .victim_alloc_o        (victim_alloc),
    .victim_port_o         (victim_port),
    .line_q_o              (line_q),
    .port_q_o              (port_q),
    .opcode_q_o            (opcode_q),
    .txn_id_q_o            (txn_id_q),
    .walk_region_q_o       (walk_region_q)
  );

  // Victim search
  logic     [NUM_TRACKERS-1:0] search_done;
  logic                        search_found;
  cha_trk_t                    search_idx;
  logic     [NUM_TRACKERS-1:0] victim_release;

  cha_tracker_victim u_victim (
    .clk             (clk),
    .rst_n           (rst_n),
    .victim_start_i  (victim_start),
    .victim_idx_i    (victim_idx_q),
    .victim_line_i   (victim_start_rec.line),
    .entry_i         (entry_q),
    .line_i          (line_q),
    .search_done_o   (search_done),
    .search_found_o  (search_found),
    .search_idx_o    (search_idx),
    .victim_release_o(victim_release)
  );

  // Lookup scheduling
  logic [NUM_TRACKERS-1:0] lookup_load;
  logic                    lookup_load_new;

  cha_tracker_lookup u_lookup (
    .clk                  (clk),
    .rst_n                (rst_n),
    .entry_i              (entry_q),
    .line_i               (line_q),
    .port_i               (port_q),
    .opcode_i             (opcode_q),
    .walk_region_i        (walk_region_q),
    .requester_failed_q_i (requester_failed_q),
    .requester_failed_i   (requester_failed),
    .insert_lookup_i      (insert_lookup),
    .insert_onehot_i      (insert_onehot),
    .alloc_idx_i          (alloc_idx_q),
    .walk_fire_i          (walk_fire),
    .insert_line_i        (insert_line),
    .insert_port_i        (insert_port),
    .insert_opcode_i      (insert_opcode),
    .insert_region_i      (insert_region),
    .trk_sf_lkp_valid_c3_o(trk_sf_lkp_valid_c3_o),
    .trk_sf_lkp_c3_o      (trk_sf_lkp_c3_o),
    .sf_trk_lkp_ready_c3_i(sf_trk_lkp_ready_c3_i),
    .lookup_load_o        (lookup_load),
    .lookup_load_new_o    (lookup_load_new)
  );

  // Decisions
  cha_decision_t                    decision;
  logic          [NUM_TRACKERS-1:0] decision_hit;

  assign decision = sf_trk_dec_c6_i;
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      decision_hit[entry] = sf_trk_dec_valid_c6_i && (decision.trk == cha_trk_t'(entry));
    end
  end

  // Register the ownership clear of a failed read-own whose evict lookup parked on a
  // victim slot, so that the victim of that slot drops its recall of the region
  logic      [NUM_TRACKERS-1:0] evict_decision;
  cha_port_t                    evict_port;

  always_comb begin
    evict_port = '0;
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      evict_decision[entry] = decision_hit[entry] && entry_q[entry].evict_busy;
      evict_port = evict_port | ({PORT_W{evict_decision[entry]}} & port_q[entry]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_clear_q <= 1'b0;
    end else begin
      owner_clear_q <= (evict_decision != '0) && decision.park;
    end
  end

  always_ff @(posedge clk) begin
    if ((evict_decision != '0) && decision.park) begin
      owner_clear_slot_q <= decision.park_slot;
      owner_clear_port_q <= evict_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Action schedulers
  // ---------------------------------------------------------------------------

  logic         [NUM_TRACKERS-1:0] snoops_done;
  logic         [NUM_TRACKERS-1:0] reads_done;
  logic         [NUM_TRACKERS-1:0] response_ready;
  logic         [NUM_TRACKERS-1:0] snoop_req;
  logic         [NUM_TRACKERS-1:0] write_req;
  logic         [NUM_TRACKERS-1:0] ack_armed;

  cha_snp_cmd_t [NUM_TRACKERS-1:0] snoop_payload;
  cha_mem_wr_t  [NUM_TRACKERS-1:0] write_payload;
  cha_mem_rd_t  [NUM_TRACKERS-1:0] read_payload;
  cha_rsp_cmd_t [NUM_TRACKERS-1:0] response_payload;
  logic         [NUM_TRACKERS-1:0] read_req;
  logic         [NUM_TRACKERS-1:0] response_req;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      snoops_done[entry] = !entry_q[entry].snoop_pend && !entry_q[entry].snoop_out;
      reads_done[entry] = !entry_q[entry].read_pend && !entry_q[entry].read_out;
      response_ready[entry] = entry_q[entry].valid && (entry_q[entry].decided || entry_q[entry].error) &&
                              snoops_done[entry] &&
                              (entry_q[entry].datareq_pend ||
                               ((entry_q[entry].data_pend || entry_q[entry].comp_pend) && reads_done[entry]));
      ack_armed[entry] = entry_q[entry].ack_wait && !entry_q[entry].datareq_pend && !entry_q[entry].data_pend &&
                         !entry_q[entry].comp_pend;
      snoop_req[entry] = entry_q[entry].valid && entry_q[entry].snoop_pend &&
                         snoop_pick_ok[entry_q[entry].snoop_port];
      write_req[entry] = entry_q[entry].valid && entry_q[entry].decided && entry_q[entry].write_pend &&
                         !entry_q[entry].write_out &&
                         snoops_done[entry] && reads_done[entry] && !entry_q[entry].datareq_pend &&
                         !entry_q[entry].data_wait;

      snoop_payload[entry].trk = cha_trk_t'(entry);
      snoop_payload[entry].port = entry_q[entry].snoop_port;
      snoop_payload[entry].line = line_q[entry];
      write_payload[entry].slot = cha_trk_t'(entry);
      write_payload[entry].line = line_q[entry];
      write_payload[entry].poison = entry_q[entry].poison;

      read_req[entry] = entry_q[entry].valid && entry_q[entry].read_pend;
      response_req[entry] = response_ready[entry] && response_pick_ok[port_q[entry]];

      read_payload[entry].trk = cha_trk_t'(entry);
      read_payload[entry].line = line_q[entry];
      response_payload[entry].port = port_q[entry];
      response_payload[entry].kind = entry_q[entry].datareq_pend ? RSPK_DATAREQ :
                                     entry_q[entry].data_pend ? RSPK_DATA : RSPK_COMP;
      response_payload[entry].txn_id = txn_id_q[entry];
      response_payload[entry].grant = entry_q[entry].error ? GRANT_NONE : entry_q[entry].grant;
      response_payload[entry].error = entry_q[entry].error;
      response_payload[entry].poison = entry_q[entry].poison || entry_q[entry].error;
      response_payload[entry].slot = cha_trk_t'(entry);
    end
  end

  // Snoops and recalls
  logic                    snoop_take;
  logic [NUM_TRACKERS-1:0] snoop_load_unused;
  logic                    snoop_inject_unused;

  cha_tracker_issue #(
    .N   (NUM_TRACKERS),
    .T   (cha_snp_cmd_t),
    .HOLD(1'b0)
  ) u_snoop_issue (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_i         (snoop_req),
    .payload_i     (snoop_payload),
    .inject_valid_i(1'b0),
    .inject_i      ('0),
    .inject_taken_o(snoop_inject_unused),
    .load_o        (snoop_load_unused),
    .ready_i       (snoop_port_ok[trk_snp_cmd_o.port]),
    .valid_o       (trk_snp_cmd_valid_o),
    .data_o        (trk_snp_cmd_o),
    .take_o        (snoop_take)
  );

  // Memory reads, with the decision presented directly when the queue is empty
  logic                           read_inject_valid;
  cha_mem_rd_t                    read_inject;
  logic                           read_inject_taken;
  logic        [NUM_TRACKERS-1:0] read_load;
  logic                           read_take_unused;

  assign read_inject_valid = sf_trk_dec_valid_c6_i && decision.read_mem &&
                             !decision.park && !decision.alloc_wait;
  assign read_inject.trk = decision.trk;
  assign read_inject.line = line_q[decision.trk];

  // A read error poisons the slot in the memory interface, so only the number is used here
  logic                    unused_read_error;
  logic [NUM_TRACKERS-1:0] read_done;

  assign unused_read_error = mem_trk_rd_done_i.error;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      read_done[entry] = mem_trk_rd_done_valid_i && (mem_trk_rd_done_i.trk == cha_trk_t'(entry));
    end
  end

  cha_tracker_issue #(
    .N   (NUM_TRACKERS),
    .T   (cha_mem_rd_t),
    .HOLD(1'b1)
  ) u_read_issue (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_i         (read_req),
    .payload_i     (read_payload),
    .inject_valid_i(read_inject_valid),
    .inject_i      (read_inject),
    .inject_taken_o(read_inject_taken),
    .load_o        (read_load),
    .ready_i       (mem_trk_rd_ready_i),
    .valid_o       (trk_mem_rd_valid_o),
    .data_o        (trk_mem_rd_o),
    .take_o        (read_take_unused)
  );

  // Memory writes
  logic [NUM_TRACKERS-1:0] write_load;
  logic                    write_take_unused;
  logic                    write_inject_unused;
  logic [NUM_TRACKERS-1:0] write_walk;
  logic [NUM_TRACKERS-1:0] write_pick_req;
  logic                    write_shared;
  logic                    write_walk_turn_q;

  // Share the writeback buffer between walk copies and the others
  // While both kinds wait, they take turns, because a dirty drain under load is bound by W and
  // would otherwise take most of it from the running regions.
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      write_walk[entry] = entry_q[entry].walk;
    end
  end

  assign write_shared = ((write_req & write_walk) != '0) && ((write_req & ~write_walk) != '0);
  assign write_pick_req = !write_shared ? write_req :
                          (write_walk_turn_q ? (write_req & write_walk) : (write_req & ~write_walk));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_walk_turn_q <= 1'b0;
    end else if (write_load != '0) begin
      write_walk_turn_q <= ((write_load & write_walk) == '0);
    end
  end

  cha_tracker_issue #(
    .N   (NUM_TRACKERS),
    .T   (cha_mem_wr_t),
    .HOLD(1'b1)
  ) u_write_issue (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_i         (write_pick_req),
    .payload_i     (write_payload),
    .inject_valid_i(1'b0),
    .inject_i      ('0),
    .inject_taken_o(write_inject_unused),
    .load_o        (write_load),
    .ready_i       (mem_trk_wr_ready_i),
    .valid_o       (trk_mem_wr_valid_o),
    .data_o        (trk_mem_wr_o),
    .take_o        (write_take_unused)
  );

  // Responses
  logic                    response_take;
  logic [NUM_TRACKERS-1:0] response_load_unused;
  logic                    response_inject_unused;

  cha_tracker_issue #(
    .N   (NUM_TRACKERS),
    .T   (cha_rsp_cmd_t),
    .HOLD(1'b0)
  ) u_response_issue (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_i         (response_req),
    .payload_i     (response_payload),
    .inject_valid_i(1'b0),
    .inject_i      ('0),
    .inject_taken_o(response_inject_unused),
    .load_o        (response_load_unused),
    .ready_i       (response_port_ok[trk_rsp_cmd_o.port]),
    .valid_o       (trk_rsp_cmd_valid_o),
    .data_o        (trk_rsp_cmd_o),
    .take_o        (response_take)
  );

  // ---------------------------------------------------------------------------
  // Acknowledges
  // ---------------------------------------------------------------------------

  logic                            rsp_is_snoop;
  logic                            ack_ok;
  logic         [NUM_TRACKERS-1:0] ack_hit;
  logic                            err_valid_q;
  cha_err_rec_t                    err_q;

  assign rsp_is_snoop = (ing_trk_rsp_q_i.opcode == RSP_SNP_ACK) ||
                        (ing_trk_rsp_q_i.opcode == RSP_SNP_ACK_DATA);
  assign ack_ok = ing_trk_rsp_valid_q_i && (ing_trk_rsp_q_i.opcode == RSP_ACK) &&
                  entry_q[ing_trk_rsp_q_i.trk].valid && ack_armed[ing_trk_rsp_q_i.trk] &&
                  (port_q[ing_trk_rsp_q_i.trk] == ing_trk_rsp_q_i.port);

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      ack_hit[entry] = ack_ok && (ing_trk_rsp_q_i.trk == cha_trk_t'(entry));
    end
  end

  // Log a requester response that no entry expects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= ing_trk_rsp_valid_q_i && !rsp_is_snoop && !ack_ok;
      if (ing_trk_rsp_valid_q_i && !rsp_is_snoop && !ack_ok) begin
        err_q.code <= ERR_UNEXP_RSP;
        err_q.port <= ing_trk_rsp_q_i.port;
        err_q.addr <= entry_q[ing_trk_rsp_q_i.trk].valid ? line_addr(
          line_q[ing_trk_rsp_q_i.trk]
        ) : '0;
        err_q.txn_id <= TXN_ID_W'(ing_trk_rsp_q_i.trk);
      end
    end
  end

  assign trk_err_valid_o = err_valid_q;
  assign trk_err_o = err_q;

  // Ends and wakes
  logic        [NUM_TRACKERS-1:0] end_grant;
  logic        [NUM_TRACKERS-1:0] list_wake;
  logic        [NUM_TRACKERS-1:0] wake_hit;
  logic                           victim_free_valid_q;
  cha_victim_t                    victim_free_slot_q;

  cha_tracker_end u_end (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .entry_i                  (entry_q),
    .snoops_done_i            (snoops_done),
    .reads_done_i             (reads_done),
    .sf_trk_wake_valid_q_i    (sf_trk_wake_valid_q_i),
    .sf_trk_wake_trk_q_i      (sf_trk_wake_trk_q_i),
    .end_grant_o              (end_grant),
    .list_wake_o              (list_wake),
    .wake_hit_o               (wake_hit),
    .trk_walk_spawn_done_o    (trk_walk_spawn_done_o),
    .trk_sf_vic_free_valid_q_o(victim_free_valid_q),
    .trk_sf_vic_free_slot_q_o (victim_free_slot_q)
  );

  assign trk_sf_vic_free_valid_q_o = victim_free_valid_q;
  assign trk_sf_vic_free_slot_q_o  = victim_free_slot_q;

  // Match inbound beats to entries
  // The data buffer reports a slot in one bank at most in a cycle.
  logic [NUM_TRACKERS-1:0][ BEATS-1:0] beat_hit;
  logic [NUM_TRACKERS-1:0][BEAT_W-1:0] beat_hit_num;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      beat_hit_num[entry] = '0;
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        beat_hit[entry][bank] = dbuf_trk_beat_valid_q_i[bank] &&
                                (dbuf_trk_beat_slot_q_i[bank] == cha_trk_t'(entry));
        if (beat_hit[entry][bank]) beat_hit_num[entry] = BEAT_W'(bank);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  for (genvar entry = 0; entry < NUM_TRACKERS; entry++) begin : g_entry
    cha_tracker_entry u_entry (
      .clk(clk),
      .rst_n(rst_n),
      .insert_i(insert_onehot[entry]),
      .insert_error_i(insert_error),
      .insert_walk_i(walk_fire),
      .insert_wait_i(cam_hit),
      .insert_lookup_i(insert_lookup && !lookup_load_new),
      .insert_lookup_busy_i(lookup_load_new),
      .insert_opcode_i(insert_opcode),
      .read_own_i(opcode_q[entry] == OP_READ_OWN),
      .writeback_i(opcode_q[entry] == OP_WRITEBACK),
      .append_i(cam_hit && cam_match[entry]),
      .append_next_i(alloc_idx_q),
      .victim_alloc_i(victim_alloc[entry]),
      .victim_snoop_i(victim_start_rec.host_present || victim_start_rec.owner_valid),
      .victim_port_i(victim_port),
      .victim_slot_i(victim_start_rec.slot),
      .owner_clear_i(owner_clear_q),
      .owner_clear_slot_i(owner_clear_slot_q),
      .owner_clear_port_i(owner_clear_port_q),
      .search_done_i(search_done[entry]),
      .search_found_i(search_found),
      .search_idx_i(search_idx),
      .victim_release_i(victim_release[entry]),
      .lookup_load_i(lookup_load[entry] && !insert_onehot[entry]),
      .list_wake_i(list_wake[entry]),
      .wake_i(wake_hit[entry]),
      .free_valid_i(victim_free_valid_q),
      .free_slot_i(victim_free_slot_q),
      .decision_i(decision_hit[entry]),
      .decision_rec_i(decision),
      .read_inject_taken_i(read_inject_taken),
      .snoop_take_i(snoop_take && (trk_snp_cmd_o.trk == cha_trk_t'(entry))),
      .snoop_done_i(snp_trk_done_i[entry]),
      .snoop_dirty_i(snp_trk_dirty_i[entry]),
      .snoop_lost_i(snp_trk_lost_i[entry]),
      .read_load_i(read_load[entry]),
      .read_done_i(read_done[entry]),
      .response_take_i(response_take && (trk_rsp_cmd_o.slot == cha_trk_t'(entry))),
      .response_kind_i(trk_rsp_cmd_o.kind),
      .data_sent_i(rsp_trk_dat_sent_q_i[entry]),
      .datareq_sent_i(rsp_trk_datareq_sent_q_i[entry]),
      .beat_i(beat_hit[entry] != '0),
      .beat_num_i(beat_hit_num[entry]),
      .write_load_i(write_load[entry]),
      .write_done_i(mem_trk_wr_done_valid_i && (mem_trk_wr_done_slot_i == cha_trk_t'(entry))),
      .ack_i(ack_hit[entry]),
      .requester_failed_i(requester_failed[entry]),
      .requester_grace_over_i(requester_grace_over[entry]),
      .snoop_target_failed_i(port_failed[entry_q[entry].snoop_port]),
      .end_i(end_grant[entry]),
      .entry_o(entry_q[entry])
    );
  end

  // ---------------------------------------------------------------------------
  // Data buffer, snoop engine and region status
  // ---------------------------------------------------------------------------

  logic [NUM_TRACKERS-1:0] clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '0;
    end else begin
      clear_q <= insert_onehot | victim_alloc;
    end
  end

  assign trk_dbuf_clear_o = clear_q;

  // Allocation index for the ingress transaction-ID table
  assign trk_ing_alloc_idx_c2_o = alloc_idx_q;
  assign trk_ing_no_requester_o = (walk_fire ? insert_onehot : '0) | victim_alloc;

  // Poison the slot of a line lost with a failed region, ahead of any requester data: in the
  // decision cycle, when a recall is lost, or when the recall target fails before it was queued
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      trk_dbuf_poison_o[entry] = (decision_hit[entry] && decision.poison && !decision.park &&
                                  !decision.alloc_wait) ||
                                 snp_trk_lost_i[entry] ||
                                 (entry_q[entry].valid && entry_q[entry].snoop_pend &&
                                  port_failed[entry_q[entry].snoop_port]);
    end
  end
  assign trk_ing_dat_expect_o = data_wait_vec;
  assign trk_ing_dat_port_o   = port_q;

  // Waits on a requester region: write data, the acknowledge, or a blocked response
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      trk_snp_wait_valid_o[entry] = entry_q[entry].valid && !entry_q[entry].victim && !entry_q[entry].walk &&
                                    port_is_region[port_q[entry]] && !entry_q[entry].orphan &&
                                    (entry_q[entry].data_wait || ack_armed[entry] ||
                                     (response_ready[entry] &&
                                      !response_room[port_q[entry]]));
      trk_snp_wait_region_o[entry] = port_region(port_q[entry]);
    end
  end

  // Region busy: a request from it, a snoop or recall to it, or a victim naming it, running
  // or queued
  always_comb begin
    trk_rcm_busy_o = '0;
    for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (entry_q[entry].valid && !entry_q[entry].victim && !entry_q[entry].walk && !entry_q[entry].orphan &&
          port_is_region[port_q[entry]]) begin
        trk_rcm_busy_o[port_region(port_q[entry])] = 1'b1;
      end
      if (entry_q[entry].valid && (entry_q[entry].snoop_pend || entry_q[entry].snoop_out ||
                             (entry_q[entry].victim && !entry_q[entry].decided &&
                              entry_q[entry].victim_snoop)) &&
          port_is_region[entry_q[entry].snoop_port]) begin
        trk_rcm_busy_o[port_region(entry_q[entry].snoop_port)] = 1'b1;
      end
    end
    if (ing_trk_req_valid_c2_i && port_is_region[ing_trk_req_c2_i.port]) begin
      trk_rcm_busy_o[port_region(ing_trk_req_c2_i.port)] = 1'b1;
    end
    if (sf_trk_dec_valid_c6_i && decision.recall) begin
      trk_rcm_busy_o[decision.recall_region] = 1'b1;
    end
    if (sf_trk_vic_valid_c6_i && sf_trk_vic_c6_i.owner_valid && !sf_trk_vic_c6_i.host_present) begin
      trk_rcm_busy_o[sf_trk_vic_c6_i.owner] = 1'b1;
    end
    for (int unsigned position = 0; position < NUM_VICTIMS; position++) begin
      if (victim_queue_valid[position] && victim_queue_rec[position].owner_valid &&
          !victim_queue_rec[position].host_present) begin
        trk_rcm_busy_o[victim_queue_rec[position].owner] = 1'b1;
      end
    end
  end

endmodule
