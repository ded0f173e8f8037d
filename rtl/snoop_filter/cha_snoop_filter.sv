// Snoop filter

module cha_snoop_filter
  import cha_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              trk_sf_lkp_valid_c3_i,
  input  cha_lookup_t                       trk_sf_lkp_c3_i,
  output logic                              sf_trk_lkp_ready_c3_o,
  input  logic                              walk_sf_rd_valid_i,
  input  cha_set_t                          walk_sf_rd_set_i,
  output logic                              sf_walk_rd_ready_o,
  output logic                              sf_walk_row_valid_o,
  output cha_walk_row_t                     sf_walk_row_o,
  output logic                              sf_walk_own_valid_c6_o,
  output cha_spawn_t                        sf_walk_own_c6_o,
  output logic                              sf_walk_contend_c3_o,
  output logic                              sf_trk_dec_valid_c6_o,
  output cha_decision_t                     sf_trk_dec_c6_o,
  output logic                              sf_trk_vic_valid_c6_o,
  output cha_victim_rec_t                   sf_trk_vic_c6_o,
  input  logic                              trk_sf_vic_free_valid_q_i,
  input  cha_victim_t                       trk_sf_vic_free_slot_q_i,
  output logic                              sf_trk_wake_valid_q_o,
  output cha_trk_t                          sf_trk_wake_trk_q_o,
  input  logic            [NUM_REGIONS-1:0] rcm_sf_failed_i,
  output logic                              sf_init_done_o
);

  typedef struct packed {
    logic [PLRU_W-1:0]           plru;
    cha_sf_entry_t [SF_WAYS-1:0] way;
  } sf_row_t;

  localparam int unsigned ROW_W = $bits(sf_row_t);
  localparam int unsigned INST_BITS = SET_LSB - OFFSET_W;

  function automatic logic entry_used(logic owner_valid, logic host_present);
    return owner_valid || host_present;
  endfunction

  // Clear after reset
  logic     clear_active_q;
  cha_set_t clear_set_q;
  logic     init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b1;
      clear_set_q <= '0;
      init_done_q <= 1'b0;
    end else if (clear_active_q) begin
      clear_set_q <= clear_set_q + 1'b1;
      if (clear_set_q == cha_set_t'(SF_SETS - 1)) begin
        clear_active_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign sf_init_done_o = init_done_q;

  // Pipeline state
  logic                      c4_valid_q;
  logic                      c4_walk_q;
  cha_lookup_t               c4_lkp_q;
  cha_set_t                  c4_set_q;
  logic                      c4_bypass_q;

  logic                      c5_valid_q;
  logic                      c5_walk_q;
  cha_lookup_t               c5_lkp_q;
  cha_set_t                  c5_set_q;
  sf_row_t                   c5_row_q;
  logic        [SF_WAYS-1:0] c5_hit_q;
  logic        [SF_WAYS-1:0] c5_free_q;
  logic                      c5_vic_hit_q;
  cha_victim_t               c5_vic_slot_q;
  logic                      c5_fwd_q;

  // Last row written, kept for the write bypass and for forwarding
  sf_row_t                   wr_row_q;
  logic                      fwd_way_valid_q;
  logic        [  WAY_W-1:0] fwd_way_q;
  logic                      fwd_used_q;
  cha_tag_t                  fwd_tag_q;
  logic                      fwd_vic_valid_q;
  cha_victim_t               fwd_vic_slot_q;
  cha_tag_t                  fwd_vic_tag_q;

  logic                      c5_lkp_valid;
  logic                      c5_walk_valid;

  assign c5_lkp_valid  = c5_valid_q && !c5_walk_q;
  assign c5_walk_valid = c5_valid_q && c5_walk_q;

  // Share the slot with the walk, which takes at most every second one while a lookup waits
  logic     walk_last_q;
  logic     lkp_take;
  logic     walk_take;
  cha_set_t rd_set;

  assign sf_walk_rd_ready_o = init_done_q && (!trk_sf_lkp_valid_c3_i || !walk_last_q);
  assign sf_trk_lkp_ready_c3_o = init_done_q && !(walk_sf_rd_valid_i && !walk_last_q);
  assign walk_take = walk_sf_rd_valid_i && sf_walk_rd_ready_o;
  assign lkp_take = trk_sf_lkp_valid_c3_i && sf_trk_lkp_ready_c3_o;
  assign rd_set = walk_take ? walk_sf_rd_set_i : line_set(trk_sf_lkp_c3_i.line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_last_q <= 1'b0;
    end else if (walk_take || lkp_take) begin
      walk_last_q <= walk_take;
    end
  end

  // Tell the walk that another source offers a lookup
  assign sf_walk_contend_c3_o = trk_sf_lkp_valid_c3_i && (trk_sf_lkp_c3_i.kind != LKP_WALK);

  // Filter RAM
  logic                 ram_wr_en;
  cha_set_t             ram_wr_set;
  logic     [ROW_W-1:0] ram_wr_data;
  logic     [ROW_W-1:0] ram_rd_data;
  sf_row_t              row_next;

  assign ram_wr_en   = clear_active_q || c5_lkp_valid;
  assign ram_wr_set  = clear_active_q ? clear_set_q : c5_set_q;
  assign ram_wr_data = clear_active_q ? '0 : ROW_W'(row_next);

  cha_ram_1r1w #(
      .DEPTH(SF_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk      (clk),
      .rd_en_i  (walk_take || lkp_take),
      .rd_addr_i(rd_set),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_set),
      .wr_data_i(ram_wr_data),
      .wr_mask_i({ROW_W{1'b1}})
  );

  // Cycle 3: take the lookup and note a write to the same set, which the RAM does not bypass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_valid_q  <= 1'b0;
      c4_walk_q   <= 1'b0;
      c4_bypass_q <= 1'b0;
    end else begin
      c4_valid_q  <= walk_take || lkp_take;
      c4_walk_q   <= walk_take;
      c4_bypass_q <= c5_lkp_valid && (c5_set_q == rd_set);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_lkp_q <= '0;
      c4_set_q <= '0;
    end else if (walk_take || lkp_take) begin
      c4_lkp_q <= trk_sf_lkp_c3_i;
      c4_set_q <= rd_set;
    end
  end

  // Cycle 4: compare the tags and the victim buffer
  sf_row_t                   c4_row;
  cha_tag_t                  c4_tag;
  logic        [SF_WAYS-1:0] c4_hit;
  logic        [SF_WAYS-1:0] c4_free;
  logic                      c4_vic_hit;
  cha_victim_t               c4_vic_slot;

  assign c4_row = c4_bypass_q ? wr_row_q : sf_row_t'(ram_rd_data);
  assign c4_tag = line_tag(c4_lkp_q.line);

  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      c4_free[way] = !entry_used(c4_row.way[way].owner_valid, c4_row.way[way].host_present);
      c4_hit[way]  = !c4_free[way] && (c4_row.way[way].tag == c4_tag);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c5_valid_q <= 1'b0;
      c5_walk_q  <= 1'b0;
      c5_fwd_q   <= 1'b0;
    end else begin
      c5_valid_q <= c4_valid_q;
      c5_walk_q  <= c4_walk_q;
      c5_fwd_q   <= c4_valid_q && c5_lkp_valid && (c5_set_q == c4_set_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c5_lkp_q <= '0;
      c5_set_q <= '0;
      c5_row_q <= '0;
      c5_hit_q <= '0;
      c5_free_q <= '0;
      c5_vic_hit_q <= 1'b0;
      c5_vic_slot_q <= '0;
    end else if (c4_valid_q) begin
      c5_lkp_q <= c4_lkp_q;
      c5_set_q <= c4_set_q;
      c5_row_q <= c4_row;
      c5_hit_q <= c4_hit;
      c5_free_q <= c4_free;
      c5_vic_hit_q <= c4_vic_hit && !c4_walk_q;
      c5_vic_slot_q <= c4_vic_slot;
    end
  end

  // Cycle 5: merge the decision of the cycle before when it wrote the same set
  sf_row_t                   row;
  cha_tag_t                  tag;
  logic        [SF_WAYS-1:0] hit;
  logic        [SF_WAYS-1:0] free;
  logic                      fwd_vic_hit;
  logic                      vic_hit;
  cha_victim_t               vic_slot;

  assign tag = line_tag(c5_lkp_q.line);
  assign row = c5_fwd_q ? wr_row_q : c5_row_q;
  assign fwd_vic_hit = c5_fwd_q && fwd_vic_valid_q && (fwd_vic_tag_q == tag);
  assign vic_hit = c5_vic_hit_q || fwd_vic_hit;
  assign vic_slot = c5_vic_hit_q ? c5_vic_slot_q : fwd_vic_slot_q;

  always_comb begin
    hit  = c5_hit_q;
    free = c5_free_q;
    if (c5_fwd_q && fwd_way_valid_q) begin
      free[fwd_way_q] = !fwd_used_q;
      hit[fwd_way_q]  = fwd_used_q && (fwd_tag_q == tag);
    end
  end

  // Find the hit way, a free way and the PLRU way
  logic                      hit_any;
  logic          [WAY_W-1:0] hit_way;
  logic                      free_any;
  logic          [WAY_W-1:0] free_way;
  logic          [WAY_W-1:0] plru_way;
  cha_sf_entry_t             hit_entry;

  always_comb begin
    hit_way  = '0;
    free_way = '0;
    for (int way = SF_WAYS - 1; way >= 0; way--) begin
      if (hit[way]) hit_way = WAY_W'(way);
      if (free[way]) free_way = WAY_W'(way);
    end
  end

  assign hit_any   = |hit;
  assign free_any  = |free;
  assign hit_entry = hit_any ? row.way[hit_way] : '0;

  // Decision table
  cha_decision_t action;
  logic          track;
  logic          new_owner_valid;
  cha_region_t   new_owner;
  logic          new_host_present;
  logic          touch;

  cha_sf_decide u_decide (
      .lkp_i         (c5_lkp_q),
      .hit_i         (hit_any),
      .entry_i       (hit_entry),
      .failed_i      (rcm_sf_failed_i),
      .action_o      (action),
      .track_o       (track),
      .owner_valid_o (new_owner_valid),
      .owner_o       (new_owner),
      .host_present_o(new_host_present),
      .touch_o       (touch)
  );

  // Allocation and victim slot
  logic                         need_alloc;
  logic                         need_slot;
  logic                         slot_grant;
  logic                         wait_room;
  cha_victim_t                  slot;
  logic                         park_ok;
  logic                         wait_alloc;
  logic                         normal;
  logic            [ WAY_W-1:0] alloc_way;
  logic            [ WAY_W-1:0] update_way;
  logic                         update_entry;
  logic                         touch_valid;
  logic                         victim_valid;
  cha_victim_rec_t              victim;
  cha_sf_entry_t                victim_entry;
  cha_sf_entry_t                new_entry;
  logic            [PLRU_W-1:0] plru_next;

  assign need_alloc = !vic_hit && !hit_any && track;
  assign need_slot = need_alloc && !free_any;
  assign wait_alloc = c5_lkp_valid && need_slot && !slot_grant && wait_room;
  assign normal = !vic_hit && !(need_slot && !slot_grant);
  assign alloc_way = free_any ? free_way : plru_way;
  assign update_way = hit_any ? hit_way : alloc_way;
  assign update_entry = normal && (hit_any || need_alloc);
  assign touch_valid = normal && ((hit_any && touch) || need_alloc);
  assign victim_entry = row.way[plru_way];
  assign victim_valid = c5_lkp_valid && normal && need_slot;

  assign new_entry.tag = tag;
  assign new_entry.owner_valid = new_owner_valid;
  assign new_entry.owner = new_owner;
  assign new_entry.host_present = new_host_present;

  assign victim.slot = slot;
  assign victim.line = {victim_entry.tag, c5_set_q, c5_lkp_q.line[INST_BITS-1:0]};
  assign victim.owner_valid = victim_entry.owner_valid;
  assign victim.owner = victim_entry.owner;
  assign victim.host_present = victim_entry.host_present;

  cha_sf_plru u_plru (
      .plru_i       (row.plru),
      .touch_valid_i(touch_valid),
      .touch_way_i  (update_way),
      .victim_way_o (plru_way),
      .plru_o       (plru_next)
  );

  always_comb begin
    row_next = row;
    row_next.plru = plru_next;
    if (update_entry) row_next.way[update_way] = new_entry;
  end

  // Final decision
  cha_decision_t decision;

  always_comb begin
    decision = '0;
    decision.trk = c5_lkp_q.trk;
    if (vic_hit) begin
      decision.park = park_ok;
      decision.park_slot = park_ok ? vic_slot : '0;
    end else if (need_slot && !slot_grant) begin
      // A full allocation queue sends the request back empty, as a replay
      decision.alloc_wait = wait_room;
    end else begin
      decision = action;
    end
  end

  cha_sf_victims u_victims (
      .clk              (clk),
      .rst_n            (rst_n),
      .lkp_line_c4_i    (c4_lkp_q.line),
      .vic_hit_c4_o     (c4_vic_hit),
      .vic_slot_c4_o    (c4_vic_slot),
      .park_slot_c5_i   (vic_slot),
      .park_ok_c5_o     (park_ok),
      .lkp_valid_c5_i   (c5_lkp_valid),
      .lkp_trk_c5_i     (c5_lkp_q.trk),
      .lkp_port_c5_i    (c5_lkp_q.port),
      .slot_grant_c5_o  (slot_grant),
      .slot_c5_o        (slot),
      .wait_room_c5_o   (wait_room),
      .insert_valid_c5_i(victim_valid),
      .insert_rec_c5_i  (victim),
      .wait_push_c5_i   (wait_alloc),
      .free_valid_q_i   (trk_sf_vic_free_valid_q_i),
      .free_slot_q_i    (trk_sf_vic_free_slot_q_i),
      .failed_i         (rcm_sf_failed_i),
      .wake_valid_q_o   (sf_trk_wake_valid_q_o),
      .wake_trk_q_o     (sf_trk_wake_trk_q_o)
  );

  // Keep the written row and its changes for the next lookups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_row_q <= '0;
      fwd_way_valid_q <= 1'b0;
      fwd_way_q <= '0;
      fwd_used_q <= 1'b0;
      fwd_tag_q <= '0;
      fwd_vic_valid_q <= 1'b0;
      fwd_vic_slot_q <= '0;
      fwd_vic_tag_q <= '0;
    end else if (c5_lkp_valid) begin
      wr_row_q <= row_next;
      fwd_way_valid_q <= update_entry;
      fwd_way_q <= update_way;
      fwd_used_q <= entry_used(new_owner_valid, new_host_present);
      fwd_tag_q <= tag;
      fwd_vic_valid_q <= victim_valid;
      fwd_vic_slot_q <= slot;
      fwd_vic_tag_q <= victim_entry.tag;
    end
  end

  // Hand a line that a region request leaves owned by that region to the walk
  // The walk keeps it only for a quiescing region whose pass has started, and recalls it
  // behind the request that won it.
  logic        own_handoff;
  cha_region_t requester;

  assign requester = c5_lkp_q.port[REGION_W-1:0];
  assign own_handoff = c5_lkp_valid && update_entry && new_owner_valid
      && (c5_lkp_q.kind != LKP_WALK) && (c5_lkp_q.port != cha_port_t'(HOST_PORT))
      && (new_owner == requester);

  // Cycle 6: registered decision, victim, hand-off and walk row
  cha_walk_row_t walk_row;

  always_comb begin
    walk_row.set = c5_set_q;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      walk_row.owned[way] = row.way[way].owner_valid;
      walk_row.owner[way] = row.way[way].owner;
      walk_row.tag[way]   = row.way[way].tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_trk_dec_valid_c6_o  <= 1'b0;
      sf_trk_vic_valid_c6_o  <= 1'b0;
      sf_walk_row_valid_o    <= 1'b0;
      sf_walk_own_valid_c6_o <= 1'b0;
    end else begin
      sf_trk_dec_valid_c6_o  <= c5_lkp_valid;
      sf_trk_vic_valid_c6_o  <= victim_valid;
      sf_walk_row_valid_o    <= c5_walk_valid;
      sf_walk_own_valid_c6_o <= own_handoff;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_trk_dec_c6_o <= '0;
    end else if (c5_lkp_valid) begin
      sf_trk_dec_c6_o <= decision;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_trk_vic_c6_o <= '0;
    end else if (victim_valid) begin
      sf_trk_vic_c6_o <= victim;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_walk_row_o <= '0;
    end else if (c5_walk_valid) begin
      sf_walk_row_o <= walk_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_walk_own_c6_o <= '0;
    end else if (own_handoff) begin
      sf_walk_own_c6_o.line   <= c5_lkp_q.line;
      sf_walk_own_c6_o.region <= requester;
    end
  end

endmodule
