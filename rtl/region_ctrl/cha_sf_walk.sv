// Snoop filter walk

module cha_sf_walk
  import cha_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic          [  INSTANCE_W-1:0] instance_id_i,
    input  logic          [ NUM_REGIONS-1:0] rcm_walk_join_i,
    // Recall and scrub passes walk alike, and the tracker tells them apart by the failed state
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [ NUM_REGIONS-1:0] rcm_walk_scrub_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [ NUM_REGIONS-1:0] rcm_walk_handoff_i,
    input  logic          [WALK_LIMIT_W-1:0] reg_walk_limit_i,
    output logic                             walk_sf_rd_valid_o,
    output cha_set_t                         walk_sf_rd_set_o,
    input  logic                             sf_walk_rd_ready_i,
    input  logic                             sf_walk_row_valid_i,
    input  cha_walk_row_t                    sf_walk_row_i,
    input  logic                             sf_walk_own_valid_c6_i,
    input  cha_spawn_t                       sf_walk_own_c6_i,
    input  logic                             sf_walk_contend_c3_i,
    output logic                             walk_trk_spawn_valid_o,
    output cha_spawn_t                       walk_trk_spawn_o,
    input  logic                             trk_walk_spawn_ready_i,
    input  logic                             trk_walk_spawn_done_i,
    output logic          [ NUM_REGIONS-1:0] walk_rcm_done_o
);

  // Four rows cover the round trip of a set read through the filter pipeline
  localparam int unsigned ROW_DEPTH = 4;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned SET_COUNT_W = SET_W + 1;
  localparam int unsigned HANDOFF_COUNT_W = $clog2(HANDOFF_DEPTH + 1);
  // Pacing lasts this many cycles past another source's last lookup
  localparam int unsigned PACE_HOLD = 8;
  localparam int unsigned PACE_HOLD_W = $clog2(PACE_HOLD + 1);
  // Rows read ahead before spawns take precedence over set reads
  localparam int unsigned ROW_AHEAD = 2;

  typedef logic [NUM_REGIONS-1:0] region_mask_t;

  logic          [ NUM_REGIONS-1:0]                  member_q;
  logic          [ NUM_REGIONS-1:0]                  done_q;
  logic          [ NUM_REGIONS-1:0][SET_COUNT_W-1:0] issue_left_q;
  logic          [ NUM_REGIONS-1:0][ROW_COUNT_W-1:0] rows_left_q;
  logic          [ NUM_REGIONS-1:0]                  issuing;
  logic          [ NUM_REGIONS-1:0]                  finishing;
  logic          [ NUM_REGIONS-1:0]                  handoff_ending;
  logic          [ NUM_REGIONS-1:0]                  owed_q;
  cha_set_t                                          pointer_q;
  logic                                              read_fire;

  logic                                              mask_push_ready;
  region_mask_t                                      head_mask;
  logic                                              row_valid;
  cha_walk_row_t                                     head_row;
  logic          [ ROW_COUNT_W-1:0]                  mask_count;
  // Only the bound checker reads the row FIFO ready, and the other FIFO flags are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic                                              mask_pop_valid;
  logic                                              row_push_ready;
  logic          [ ROW_COUNT_W-1:0]                  row_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                              row_pop;

  logic          [     SF_WAYS-1:0]                  spawned_ways_q;
  logic          [     SF_WAYS-1:0]                  pending_ways;
  logic          [     SF_WAYS-1:0]                  pick_way;
  logic          [       WAY_W-1:0]                  pick_index;
  logic                                              spawn_load;
  logic                                              row_load;
  logic                                              spawn_room;
  logic                                              spawn_valid_q;
  cha_spawn_t                                        spawn_q;
  logic          [WALK_LIMIT_W-1:0]                  inflight_q;
  logic          [WALK_LIMIT_W-1:0]                  limit;
  logic                                              barrier;
  logic                                              barrier_clear;

  logic          [ PACE_HOLD_W-1:0]                  pace_hold_q;
  logic                                              paced;
  logic                                              walk_slot_q;
  logic                                              read_wait_q;
  logic                                              read_want;
  logic                                              read_go;
  logic                                              spawn_want;
  logic                                              spawn_go;

  // Set reads, one pass of every set per joined region
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_issue
    assign issuing[region] = member_q[region] && (issue_left_q[region] != '0);
    assign finishing[region] = member_q[region] && (issue_left_q[region] == '0)
        && (rows_left_q[region] == '0);
  end

  assign read_want = (issuing != '0) && mask_push_ready;
  assign walk_sf_rd_valid_o = read_go;
  assign walk_sf_rd_set_o = pointer_q;
  assign read_fire = walk_sf_rd_valid_o && sf_walk_rd_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (read_fire) begin
      pointer_q <= pointer_q + 1'b1;
    end
  end

  // Regions that count each read, matched to the rows in order
  cha_fifo #(
      .T    (region_mask_t),
      .DEPTH(ROW_DEPTH)
  ) u_mask_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (1'b0),
      .push_valid_i(read_fire),
      .push_ready_o(mask_push_ready),
      .push_data_i (issuing),
      .pop_valid_o (mask_pop_valid),
      .pop_ready_i (row_pop),
      .pop_data_o  (head_mask),
      .count_o     (mask_count)
  );

  // Queue the returned rows, at most one per read in flight
  cha_fifo #(
      .T    (cha_walk_row_t),
      .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (1'b0),
      .push_valid_i(sf_walk_row_valid_i),
      .push_ready_o(row_push_ready),
      .push_data_i (sf_walk_row_i),
      .pop_valid_o (row_valid),
      .pop_ready_i (row_pop),
      .pop_data_o  (head_row),
      .count_o     (row_count)
  );

  // Pick the next owned line of a walked region in the head row
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      pending_ways[way] = row_valid && head_row.owned[way] && !spawned_ways_q[way]
          && head_mask[head_row.owner[way]];
    end
    pick_way   = pending_ways & ~(pending_ways - 1'b1);
    pick_index = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (pick_way[way]) pick_index = WAY_W'(way);
    end
  end

  // Queue read-owns that quiescing regions won after joining
  // The queue never refuses a hand-off, because a region that joined holds at most
  // REGION_CREDITS requests and every region's hand-offs are spawned before it is isolated.
  logic                                                  handoff_push;
  logic                                                  handoff_valid;
  logic                                                  handoff_load;
  cha_spawn_t                                            handoff_head;
  logic       [    NUM_REGIONS-1:0]                      handoff_push_region;
  logic       [    NUM_REGIONS-1:0]                      handoff_idle;
  logic       [    NUM_REGIONS-1:0][HANDOFF_COUNT_W-1:0] handoff_count_q;
  // Only the bound checker reads the queue's ready and count
  // verilator lint_off UNUSEDSIGNAL
  logic                                                  handoff_push_ready;
  logic       [HANDOFF_COUNT_W-1:0]                      handoff_fill;
  // verilator lint_on UNUSEDSIGNAL

  assign handoff_push = sf_walk_own_valid_c6_i && rcm_walk_handoff_i[sf_walk_own_c6_i.region];

  cha_fifo #(
      .T    (cha_spawn_t),
      .DEPTH(HANDOFF_DEPTH)
  ) u_handoff_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (1'b0),
      .push_valid_i(handoff_push),
      .push_ready_o(handoff_push_ready),
      .push_data_i (sf_walk_own_c6_i),
      .pop_valid_o (handoff_valid),
      .pop_ready_i (handoff_load),
      .pop_data_o  (handoff_head),
      .count_o     (handoff_fill)
  );

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_handoff
    logic push_here;
    logic pop_here;

    assign push_here = handoff_push && (sf_walk_own_c6_i.region == cha_region_t'(region));
    assign pop_here = handoff_load && (handoff_head.region == cha_region_t'(region));
    assign handoff_push_region[region] = push_here;
    assign handoff_idle[region] = (handoff_count_q[region] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        handoff_count_q[region] <= '0;
      end else if (push_here != pop_here) begin
        handoff_count_q[region] <= push_here ? handoff_count_q[region] + 1'b1
            : handoff_count_q[region] - 1'b1;
      end
    end

    // A region's spawned hand-offs are owed until no walk transaction is in flight
    assign handoff_ending[region] = owed_q[region] && handoff_idle[region] && !member_q[region];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q[region] <= 1'b0;
      end else if (barrier_clear) begin
        owed_q[region] <= 1'b0;
      end else if (pop_here) begin
        owed_q[region] <= 1'b1;
      end
    end
  end

  // Stop spawning while a finished pass or hand-off waits for its transactions to end
  // The tracker reports ends without a region, so a region's last transactions are known to
  // have ended only once none is in flight.
  assign barrier = (finishing != '0) || (handoff_ending != '0);
  assign barrier_clear = barrier && (inflight_q == '0) && !spawn_valid_q;

  // Clamp the programmed limit to 1..WALK_MAX
  logic [WALK_LIMIT_W-1:0] limit_high;

  if (((1 << WALK_LIMIT_W) - 1) > WALK_MAX) begin : g_limit_clamp
    assign limit_high = (reg_walk_limit_i > WALK_LIMIT_W'(WALK_MAX)) ? WALK_LIMIT_W'(WALK_MAX)
        : reg_walk_limit_i;
  end else begin : g_limit_fits
    assign limit_high = reg_walk_limit_i;
  end

  assign limit = (reg_walk_limit_i == '0) ? WALK_LIMIT_W'(1) : limit_high;

  // Pace set reads and spawns together
  // While another source has offered a lookup within PACE_HOLD cycles, the walk starts at most one
  // set read or spawn a cycle and none in the cycle after one. A read that the filter has not yet
  // taken stays valid, and no spawn starts beside it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_hold_q <= '0;
    end else if (sf_walk_contend_c3_i) begin
      pace_hold_q <= PACE_HOLD_W'(PACE_HOLD);
    end else if (pace_hold_q != '0) begin
      pace_hold_q <= pace_hold_q - 1'b1;
    end
  end

  assign paced = sf_walk_contend_c3_i || (pace_hold_q != '0);
  assign spawn_want = (handoff_valid || (pending_ways != '0)) && spawn_room;
  assign read_go = read_want && (!paced || read_wait_q
      || (!walk_slot_q && (!spawn_want || (mask_count < ROW_COUNT_W'(ROW_AHEAD)))));
  assign spawn_go = !paced || (!walk_slot_q && !read_go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_q <= 1'b0;
      read_wait_q <= 1'b0;
    end else begin
      walk_slot_q <= read_fire || spawn_load;
      read_wait_q <= walk_sf_rd_valid_o && !sf_walk_rd_ready_i;
    end
  end

  // Hand-offs go ahead of row spawns, since there are few of them
  assign spawn_room = !barrier && (inflight_q < limit) && (!spawn_valid_q || trk_walk_spawn_ready_i);
  assign handoff_load = handoff_valid && spawn_room && spawn_go;
  assign row_load = (pending_ways != '0) && !handoff_valid && spawn_room && spawn_go;
  assign spawn_load = handoff_load || row_load;
  assign row_pop = row_valid && (pending_ways == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spawned_ways_q <= '0;
    end else if (row_pop) begin
      spawned_ways_q <= '0;
    end else if (row_load) begin
      spawned_ways_q <= spawned_ways_q | pick_way;
    end
  end

  // Spawn register toward the tracker
  // The filter holds no instance bits, so the line takes them from the strap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spawn_valid_q <= 1'b0;
    end else if (spawn_load) begin
      spawn_valid_q <= 1'b1;
    end else if (trk_walk_spawn_ready_i) begin
      spawn_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_load) begin
      spawn_q <= handoff_head;
    end else if (row_load) begin
      spawn_q.line   <= {head_row.tag[pick_index], head_row.set, instance_id_i};
      spawn_q.region <= head_row.owner[pick_index];
    end
  end

  assign walk_trk_spawn_valid_o = spawn_valid_q;
  assign walk_trk_spawn_o = spawn_q;

  // Walk transactions in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (spawn_load && !trk_walk_spawn_done_i) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (!spawn_load && trk_walk_spawn_done_i && (inflight_q != '0)) begin
      inflight_q <= inflight_q - 1'b1;
    end
  end

  // Per-region pass accounting
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    logic rows_inc;
    logic rows_dec;

    assign rows_inc = read_fire && issuing[region];
    assign rows_dec = row_pop && head_mask[region];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        member_q[region] <= 1'b0;
        done_q[region] <= 1'b0;
        issue_left_q[region] <= '0;
      end else if (rcm_walk_join_i[region]) begin
        member_q[region] <= 1'b1;
        done_q[region] <= 1'b0;
        issue_left_q[region] <= SET_COUNT_W'(SF_SETS);
      end else if (barrier_clear && finishing[region]) begin
        member_q[region] <= 1'b0;
        done_q[region]   <= 1'b1;
      end else if (rows_inc) begin
        issue_left_q[region] <= issue_left_q[region] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_left_q[region] <= '0;
      end else if (rows_inc != rows_dec) begin
        rows_left_q[region] <= rows_inc ? rows_left_q[region] + 1'b1 : rows_left_q[region] - 1'b1;
      end
    end
  end

  // A region is done once its pass and every hand-off it made have ended
  assign walk_rcm_done_o = done_q & handoff_idle & ~owed_q & ~handoff_push_region;

endmodule
