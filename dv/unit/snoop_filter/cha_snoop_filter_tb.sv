// Snoop filter unit testbench

module cha_snoop_filter_tb;
  import cha_pkg::*;

  localparam int unsigned NUM_DECISIONS = 20000;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned TEST_SETS = (SF_SETS > 4) ? 3 : SF_SETS;
  localparam int unsigned TAGS_PER_SET = SF_WAYS + NUM_VICTIMS + 6;
  localparam int unsigned TB_TRACKERS = REQUEST_LIMIT;
  localparam int unsigned INST_BITS = SET_LSB - OFFSET_W;
  localparam logic [INST_BITS-1:0] INSTANCE = INST_BITS'(2);

  typedef struct packed {
    logic [PLRU_W-1:0]           plru;
    cha_sf_entry_t [SF_WAYS-1:0] way;
  } tb_row_t;

  typedef struct {
    cha_trk_t  trk;
    cha_port_t port;
    bit        live;
  } wait_entry_t;

  typedef enum int {
    TRK_IDLE,
    TRK_OFFERED,
    TRK_DECIDING,
    TRK_WAKE,
    TRK_PARKED,
    TRK_REPLAY
  } trk_state_e;

  typedef struct {
    bit          valid;
    bit          walk;
    cha_lookup_t lkp;
    cha_set_t    set;
    bit          vic_hit;
    cha_victim_t vic_slot;
  } stage_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Filter ports
  logic                              trk_sf_lkp_valid_c3;
  cha_lookup_t                       trk_sf_lkp_c3;
  logic                              sf_trk_lkp_ready_c3;
  logic                              walk_sf_rd_valid;
  cha_set_t                          walk_sf_rd_set;
  logic                              sf_walk_rd_ready;
  logic                              sf_walk_row_valid;
  cha_walk_row_t                     sf_walk_row;
  logic                              sf_walk_own_valid_c6;
  cha_spawn_t                        sf_walk_own_c6;
  logic                              sf_trk_dec_valid_c6;
  cha_decision_t                     sf_trk_dec_c6;
  logic                              sf_trk_vic_valid_c6;
  cha_victim_rec_t                   sf_trk_vic_c6;
  logic                              trk_sf_vic_free_valid_q;
  cha_victim_t                       trk_sf_vic_free_slot_q;
  logic                              sf_trk_wake_valid_q;
  cha_trk_t                          sf_trk_wake_trk_q;
  logic            [NUM_REGIONS-1:0] rcm_sf_failed;
  logic                              sf_init_done;

  cha_snoop_filter dut (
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
      .sf_trk_dec_valid_c6_o    (sf_trk_dec_valid_c6),
      .sf_trk_dec_c6_o          (sf_trk_dec_c6),
      .sf_trk_vic_valid_c6_o    (sf_trk_vic_valid_c6),
      .sf_trk_vic_c6_o          (sf_trk_vic_c6),
      .trk_sf_vic_free_valid_q_i(trk_sf_vic_free_valid_q),
      .trk_sf_vic_free_slot_q_i (trk_sf_vic_free_slot_q),
      .sf_trk_wake_valid_q_o    (sf_trk_wake_valid_q),
      .sf_trk_wake_trk_q_o      (sf_trk_wake_trk_q),
      .rcm_sf_failed_i          (rcm_sf_failed),
      .sf_init_done_o           (sf_init_done)
  );

  // Reference filter state
  tb_row_t         model_row            [    SF_SETS];
  bit              model_slot_valid     [NUM_VICTIMS];
  cha_victim_rec_t model_slot_rec       [NUM_VICTIMS];
  bit              model_resv_valid     [NUM_VICTIMS];
  cha_trk_t        model_resv_trk       [NUM_VICTIMS];
  cha_port_t       model_resv_port      [NUM_VICTIMS];
  wait_entry_t     model_wait_queue     [          $];

  stage_t          stage_c4;
  stage_t          stage_c5;

  // Expected outputs for the next cycle
  bit              exp_dec_valid;
  cha_decision_t   exp_dec;
  bit              exp_vic_valid;
  cha_victim_rec_t exp_vic;
  bit              exp_wake_valid;
  cha_trk_t        exp_wake_trk;
  bit              exp_walk_valid;
  bit              exp_own_valid;
  cha_spawn_t      exp_own;
  cha_walk_row_t   exp_walk_row;
  bit              row_check_valid;
  cha_set_t        row_check_set;

  // Tracker and victim tracker models
  trk_state_e      trk_state            [TB_TRACKERS];
  cha_lookup_t     trk_lkp              [TB_TRACKERS];
  cha_victim_t     trk_park_slot        [TB_TRACKERS];
  int unsigned     trk_cancel_cycle     [TB_TRACKERS];
  int unsigned     free_due             [NUM_VICTIMS];
  bit              free_pending         [NUM_VICTIMS];
  int              offered_trk;
  cha_lookup_t     directed_queue       [          $];

  // Counters
  int unsigned     cycle;
  int unsigned     errors;
  int unsigned     decisions;
  int unsigned     count_park;
  int unsigned     count_replay;
  int unsigned     count_wait;
  int unsigned     count_victim;
  int unsigned     count_wake;
  int unsigned     count_walk_rows;
  int unsigned     count_handoffs;
  int unsigned     count_row_checks;
  int unsigned     count_poison;
  int unsigned     count_cancel;
  int unsigned     count_forward_victim;
  int unsigned     count_one_behind;
  int unsigned     count_two_behind;
  bit              random_phase;

  // Free race against a victim-buffer hit
  bit              hold_frees;
  bit              race_armed;
  bit              race_taken;
  bit              race_victim_seen;
  bit              race_dec_seen;
  int unsigned     race_delay;
  int unsigned     race_take_cycle;
  int              race_trk;
  cha_line_t       race_line;
  cha_victim_t     race_slot;
  cha_decision_t   race_dec;
  int unsigned     count_race;
  bit              directed_mode;

  // Line pool
  function automatic cha_set_t test_set(int unsigned index);
    return cha_set_t'((index * 37 + 5) % SF_SETS);
  endfunction

  function automatic cha_line_t make_line(cha_set_t set, int unsigned tag_index);
    cha_tag_t tag;
    tag = cha_tag_t'(32'h1000 + tag_index * 32'h51);
    return {tag, set, INSTANCE};
  endfunction

  function automatic bit region_failed(logic [NUM_REGIONS-1:0] failed, cha_port_t port);
    return (port < cha_port_t'(NUM_REGIONS)) && failed[port];
  endfunction

  function automatic bit used(cha_sf_entry_t entry);
    return entry.owner_valid || entry.host_present;
  endfunction

  // PLRU reference: walk down the tree by array index
  function automatic int unsigned plru_victim(logic [PLRU_W-1:0] bits);
    int unsigned node;
    int unsigned way;
    node = 0;
    way  = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      way  = way * 2 + bits[node];
      node = node * 2 + 1 + bits[node];
    end
    return way;
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits, int unsigned way);
    int unsigned node;
    int unsigned dir;
    node = 0;
    for (int level = WAY_W - 1; level >= 0; level--) begin
      dir = (way >> level) & 1;
      bits[node] = (dir == 0);
      node = node * 2 + 1 + dir;
    end
    return bits;
  endfunction

  // Decision table, written from the rules
  function automatic void table_decide(
      input cha_lookup_t lkp, input bit hit, input cha_sf_entry_t entry,
      input logic [NUM_REGIONS-1:0] failed, output cha_decision_t dec, output bit track,
      output cha_sf_entry_t next, output bit touch);
    bit host;
    bit owned;
    bit present;
    bit lost;
    cha_region_t req_region;
    dec = '0;
    dec.trk = lkp.trk;
    track = 0;
    touch = hit;
    host = (lkp.port == cha_port_t'(HOST_PORT));
    req_region = cha_region_t'(lkp.port);
    owned = hit && entry.owner_valid;
    present = hit && entry.host_present;
    lost = owned && failed[entry.owner];
    next.tag = line_tag(lkp.line);
    next.owner_valid = owned;
    next.owner = entry.owner;
    next.host_present = present;

    if (lkp.opcode == OP_WALK) begin
      touch = 0;
      if (owned && entry.owner == lkp.walk_region) begin
        next.owner_valid = 0;
        if (failed[lkp.walk_region]) begin
          dec.poison = 1;
          dec.write_mem = 1;
        end else begin
          dec.recall = 1;
          dec.recall_region = lkp.walk_region;
        end
      end
    end else begin
      if (lost && !(!host && lkp.opcode == OP_EVICT && entry.owner == req_region)) begin
        dec.poison = 1;
        dec.write_mem = 1;
        next.owner_valid = 0;
      end
      if (host && (lkp.opcode == OP_READ_SHARED || lkp.opcode == OP_READ_UNIQUE
                   || (lkp.opcode == OP_CLEAN_UNIQUE && !present))) begin
        dec.recall = owned && !lost;
        dec.recall_region = dec.recall ? entry.owner : '0;
        dec.read_mem = 1;
        dec.send_data = 1;
        dec.grant = (lkp.opcode == OP_READ_SHARED) ? GRANT_SHARED : GRANT_UNIQUE;
        dec.wait_ack = 1;
        next.owner_valid = 0;
        next.host_present = 1;
        track = 1;
      end else if (host && lkp.opcode == OP_CLEAN_UNIQUE) begin
        dec.send_comp = 1;
        dec.grant = GRANT_UNIQUE;
        dec.wait_ack = 1;
      end else if (host && lkp.opcode == OP_WRITEBACK) begin
        if (present) begin
          dec.data_request = 1;
          dec.write_mem = 1;
          next.host_present = 0;
        end else begin
          dec.send_comp = 1;
        end
      end else if (host && lkp.opcode == OP_EVICT) begin
        dec.send_comp = 1;
        next.host_present = 0;
      end else if (!host && lkp.opcode == OP_READ_OWN) begin
        dec.snoop_host = present;
        dec.recall = owned && !lost;
        dec.recall_region = dec.recall ? entry.owner : '0;
        dec.read_mem = 1;
        dec.send_data = 1;
        dec.grant = GRANT_OWNED;
        dec.wait_ack = 1;
        next.owner_valid = 1;
        next.owner = req_region;
        next.host_present = 0;
        track = 1;
      end else if (!host && lkp.opcode == OP_WRITEBACK) begin
        if (owned && !lost && entry.owner == req_region) begin
          dec.data_request = 1;
          dec.write_mem = 1;
          next.owner_valid = 0;
        end else begin
          dec.send_comp = 1;
        end
      end else if (!host && lkp.opcode == OP_EVICT) begin
        dec.send_comp = 1;
        if (owned && entry.owner == req_region) next.owner_valid = 0;
      end else if (!host && lkp.opcode == OP_WRITE_PARTIAL) begin
        dec.snoop_host = present;
        dec.recall = owned && !lost;
        dec.recall_region = dec.recall ? entry.owner : '0;
        dec.data_request = 1;
        dec.write_mem = 1;
        next.owner_valid = 0;
        next.host_present = 0;
      end
    end
    if (!next.owner_valid) next.owner = '0;
  endfunction

  // Random legal lookup for one tracker
  function automatic cha_lookup_t random_lookup(int unsigned trk);
    cha_lookup_t lkp;
    int unsigned pick;
    lkp = '0;
    lkp.trk = cha_trk_t'(trk);
    lkp.kind = LKP_NEW;
    lkp.line = make_line(test_set($urandom_range(TEST_SETS - 1)), $urandom_range(TAGS_PER_SET - 1));
    pick = $urandom_range(99);
    if (pick < 45) begin
      lkp.port   = cha_port_t'(HOST_PORT);
      lkp.opcode = cha_opcode_e'($urandom_range(int'(OP_EVICT), int'(OP_READ_SHARED)));
    end else if (pick < 92) begin
      lkp.port   = cha_port_t'($urandom_range(NUM_REGIONS - 1));
      lkp.opcode = cha_opcode_e'($urandom_range(int'(OP_WRITE_PARTIAL), int'(OP_WRITEBACK)));
    end else begin
      lkp.port = cha_port_t'(HOST_PORT);
      lkp.opcode = OP_WALK;
      lkp.kind = LKP_WALK;
      lkp.walk_region = cha_region_t'($urandom_range(NUM_REGIONS - 1));
    end
    // Reads dominate so that the filter fills
    if (pick < 30 && lkp.opcode >= OP_WRITEBACK) lkp.opcode = OP_READ_SHARED;
    if (pick >= 45 && pick < 75) lkp.opcode = OP_READ_OWN;
    return lkp;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Reference for cycle 5, with the victim buffer as seen at the start of the cycle
  task automatic model_decide(input stage_t item, input logic free_valid,
                              input cha_victim_t free_slot, input logic [NUM_REGIONS-1:0] failed,
                              output bit vic_valid, output cha_victim_rec_t vic,
                              output bit push_wait);
    tb_row_t row;
    int hit_way;
    int free_way;
    int alloc_way;
    bit hit;
    bit track;
    bit touch;
    bit need_alloc;
    bit need_slot;
    bit grant;
    int slot;
    cha_sf_entry_t entry;
    cha_sf_entry_t next;
    cha_decision_t dec;

    vic_valid = 0;
    vic = '0;
    push_wait = 0;
    row = model_row[item.set];
    hit_way = -1;
    free_way = -1;
    for (int way = 0; way < SF_WAYS; way++) begin
      if (used(row.way[way]) && row.way[way].tag == line_tag(item.lkp.line)) begin
        if (hit_way >= 0) fail("reference row holds a line twice");
        hit_way = way;
      end
      if (!used(row.way[way]) && free_way < 0) free_way = way;
    end
    hit   = (hit_way >= 0);
    entry = hit ? row.way[hit_way] : '0;
    table_decide(item.lkp, hit, entry, failed, dec, track, next, touch);

    exp_dec_valid   = 1;
    row_check_valid = 1;
    row_check_set   = item.set;

    // Victim buffer hit: park, or replay if the slot has gone
    if (item.vic_hit) begin
      exp_dec = '0;
      exp_dec.trk = item.lkp.trk;
      if (model_slot_valid[item.vic_slot] && !(free_valid && free_slot == item.vic_slot)) begin
        exp_dec.park = 1;
        exp_dec.park_slot = item.vic_slot;
      end
      release_reservation(item.lkp.trk);
      return;
    end

    need_alloc = !hit && track;
    need_slot = need_alloc && (free_way < 0);
    slot = -1;
    for (int s = 0; s < NUM_VICTIMS; s++) begin
      if (model_resv_valid[s] && model_resv_trk[s] == item.lkp.trk) slot = s;
    end
    if (slot < 0 && model_wait_queue.size() == 0) begin
      for (int s = NUM_VICTIMS - 1; s >= 0; s--) begin
        if (!model_slot_valid[s] && !model_resv_valid[s]) slot = s;
      end
    end
    grant = (slot >= 0);

    // Wait in the allocation queue, or replay if it is full
    if (need_slot && !grant) begin
      exp_dec = '0;
      exp_dec.trk = item.lkp.trk;
      exp_dec.alloc_wait = (model_wait_queue.size() < ALLOC_FIFO_DEPTH);
      push_wait = exp_dec.alloc_wait;
      release_reservation(item.lkp.trk);
      return;
    end

    exp_dec = dec;
    if (dec.poison) count_poison++;
    alloc_way = (free_way >= 0) ? free_way : int'(plru_victim(row.plru));
    if (need_slot) begin
      vic_valid = 1;
      vic.slot = cha_victim_t'(slot);
      vic.line = {row.way[alloc_way].tag, item.set, item.lkp.line[INST_BITS-1:0]};
      vic.owner_valid = row.way[alloc_way].owner_valid;
      vic.owner = row.way[alloc_way].owner;
      vic.host_present = row.way[alloc_way].host_present;
    end
    // A region request that leaves its region owning the line is handed to the walk
    if ((hit || need_alloc) && next.owner_valid && item.lkp.kind != LKP_WALK
        && item.lkp.port != cha_port_t'(HOST_PORT)
        && region_port(next.owner) == item.lkp.port) begin
      exp_own_valid = 1;
      exp_own.line = item.lkp.line;
      exp_own.region = next.owner;
    end
    if (hit) begin
      row.way[hit_way] = next;
      if (touch) row.plru = plru_touch(row.plru, hit_way);
    end else if (need_alloc) begin
      row.way[alloc_way] = next;
      row.plru = plru_touch(row.plru, alloc_way);
    end
    model_row[item.set] = row;
    release_reservation(item.lkp.trk);
  endtask

  task automatic release_reservation(cha_trk_t trk);
    for (int s = 0; s < NUM_VICTIMS; s++) begin
      if (model_resv_valid[s] && model_resv_trk[s] == trk) model_resv_valid[s] = 0;
    end
  endtask

  // Compare outputs with last cycle's expectation
  task automatic check_outputs();
    if (sf_trk_dec_valid_c6 !== exp_dec_valid) begin
      fail($sformatf("decision valid %0b, expected %0b", sf_trk_dec_valid_c6, exp_dec_valid));
    end else if (exp_dec_valid && sf_trk_dec_c6 !== exp_dec) begin
      fail($sformatf(
           "decision for tracker %0d is %p, expected %p", exp_dec.trk, sf_trk_dec_c6, exp_dec));
    end
    if (sf_trk_vic_valid_c6 !== exp_vic_valid) begin
      fail($sformatf("victim valid %0b, expected %0b", sf_trk_vic_valid_c6, exp_vic_valid));
    end else if (exp_vic_valid && sf_trk_vic_c6 !== exp_vic) begin
      fail($sformatf("victim %p, expected %p", sf_trk_vic_c6, exp_vic));
    end
    if (sf_trk_wake_valid_q !== exp_wake_valid) begin
      fail($sformatf("wake valid %0b, expected %0b", sf_trk_wake_valid_q, exp_wake_valid));
    end else if (exp_wake_valid && sf_trk_wake_trk_q !== exp_wake_trk) begin
      fail($sformatf("woke tracker %0d, expected %0d", sf_trk_wake_trk_q, exp_wake_trk));
    end
    if (sf_walk_own_valid_c6 !== exp_own_valid) begin
      fail($sformatf("hand-off valid %0b, expected %0b", sf_walk_own_valid_c6, exp_own_valid));
    end else if (exp_own_valid) begin
      count_handoffs++;
      if (sf_walk_own_c6 !== exp_own)
        fail($sformatf("hand-off %p, expected %p", sf_walk_own_c6, exp_own));
    end
    if (sf_walk_row_valid !== exp_walk_valid) begin
      fail($sformatf("walk row valid %0b, expected %0b", sf_walk_row_valid, exp_walk_valid));
    end else if (exp_walk_valid) begin
      count_walk_rows++;
      if (sf_walk_row !== exp_walk_row)
        fail($sformatf("walk row of set %0d differs", exp_walk_row.set));
    end
  endtask

  // One reference cycle
  task automatic model_cycle(input bit lkp_take, input cha_lookup_t lkp, input bit walk_take,
                             input cha_set_t walk_set, input logic free_valid,
                             input cha_victim_t free_slot, input logic [NUM_REGIONS-1:0] failed);
    bit vic_valid;
    cha_victim_rec_t vic;
    bit push_wait;
    bit reserve;
    bit pop;
    int reserve_slot;
    wait_entry_t head;

    exp_dec_valid = 0;
    exp_vic_valid = 0;
    exp_own_valid = 0;
    exp_walk_valid = 0;
    row_check_valid = 0;
    vic_valid = 0;
    push_wait = 0;

    // Reservation for the queue head, from the state at the start of the cycle
    reserve = 0;
    reserve_slot = -1;
    for (int s = NUM_VICTIMS - 1; s >= 0; s--) begin
      if (!model_slot_valid[s] && !model_resv_valid[s]) reserve_slot = s;
    end
    pop = 0;
    if (model_wait_queue.size() != 0) begin
      head = model_wait_queue[0];
      if (!head.live || region_failed(failed, head.port)) begin
        pop = 1;
      end else if (reserve_slot >= 0) begin
        pop = 1;
        reserve = 1;
      end
    end

    // Cycle 5
    if (stage_c5.valid && stage_c5.walk) begin
      tb_row_t row;
      row = model_row[stage_c5.set];
      exp_walk_valid = 1;
      exp_walk_row.set = stage_c5.set;
      for (int way = 0; way < SF_WAYS; way++) begin
        exp_walk_row.owned[way] = row.way[way].owner_valid;
        exp_walk_row.owner[way] = row.way[way].owner;
        exp_walk_row.tag[way]   = row.way[way].tag;
      end
    end else if (stage_c5.valid) begin
      model_decide(stage_c5, free_valid, free_slot, failed, vic_valid, vic, push_wait);
    end
    exp_vic_valid = vic_valid;
    exp_vic = vic;

    // Cycle 4: the victim buffer as registered, plus the victim decided this cycle
    if (stage_c4.valid && !stage_c4.walk) begin
      stage_c4.vic_hit = 0;
      for (int s = 0; s < NUM_VICTIMS; s++) begin
        if (model_slot_valid[s] && model_slot_rec[s].line == stage_c4.lkp.line) begin
          stage_c4.vic_hit  = 1;
          stage_c4.vic_slot = cha_victim_t'(s);
        end
      end
      if (vic_valid && vic.line == stage_c4.lkp.line) begin
        count_forward_victim++;
        stage_c4.vic_hit  = 1;
        stage_c4.vic_slot = vic.slot;
      end
    end

    // End of cycle updates
    if (vic_valid) begin
      model_slot_valid[vic.slot] = 1;
      model_slot_rec[vic.slot]   = vic;
      model_resv_valid[vic.slot] = 0;
    end
    if (free_valid) model_slot_valid[free_slot] = 0;
    for (int s = 0; s < NUM_VICTIMS; s++) begin
      if (model_resv_valid[s] && region_failed(failed, model_resv_port[s])) model_resv_valid[s] = 0;
    end
    foreach (model_wait_queue[n]) begin
      if (region_failed(failed, model_wait_queue[n].port)) model_wait_queue[n].live = 0;
    end
    exp_wake_valid = reserve;
    if (reserve) begin
      model_resv_valid[reserve_slot] = 1;
      model_resv_trk[reserve_slot] = head.trk;
      model_resv_port[reserve_slot] = head.port;
      exp_wake_trk = head.trk;
    end
    if (pop) void'(model_wait_queue.pop_front());
    if (push_wait) begin
      model_wait_queue.push_back('{trk: stage_c5.lkp.trk, port: stage_c5.lkp.port,
                                 live: !region_failed(failed, stage_c5.lkp.port)});
    end

    // Count same-set lookups one and two cycles apart
    if (stage_c5.valid && !stage_c5.walk && stage_c4.valid && stage_c4.set == stage_c5.set) begin
      count_one_behind++;
    end
    if (stage_c5.valid && !stage_c5.walk && lkp_take && line_set(lkp.line) == stage_c5.set) begin
      count_two_behind++;
    end

    // Advance the pipeline
    stage_c5 = stage_c4;
    stage_c4.valid = lkp_take || walk_take;
    stage_c4.walk = walk_take;
    stage_c4.lkp = lkp;
    stage_c4.set = walk_take ? walk_set : line_set(lkp.line);
    stage_c4.vic_hit = 0;
    stage_c4.vic_slot = '0;
  endtask

  // Tracker reactions to the filter outputs
  task automatic tracker_cycle();
    if (sf_trk_dec_valid_c6) begin
      int trk;
      bit any_action;
      trk = int'(sf_trk_dec_c6.trk);
      decisions++;
      if (race_taken && !race_dec_seen && trk == race_trk) begin
        race_dec_seen = 1;
        race_dec = sf_trk_dec_c6;
      end
      any_action = sf_trk_dec_c6.snoop_host || sf_trk_dec_c6.recall || sf_trk_dec_c6.read_mem
          || sf_trk_dec_c6.data_request || sf_trk_dec_c6.send_data || sf_trk_dec_c6.send_comp
          || sf_trk_dec_c6.write_mem;
      if (sf_trk_dec_c6.alloc_wait) begin
        count_wait++;
        trk_state[trk] = TRK_WAKE;
      end else if (sf_trk_dec_c6.park) begin
        count_park++;
        trk_state[trk] = TRK_PARKED;
        trk_park_slot[trk] = sf_trk_dec_c6.park_slot;
      end else if (!any_action && trk_lkp[trk].opcode != OP_WALK) begin
        count_replay++;
        trk_state[trk] = TRK_REPLAY;
      end else begin
        trk_state[trk] = TRK_IDLE;
      end
    end
    if (sf_trk_wake_valid_q) begin
      count_wake++;
      if (trk_state[sf_trk_wake_trk_q] == TRK_WAKE) begin
        trk_state[sf_trk_wake_trk_q] = TRK_REPLAY;
      end else if (trk_cancel_cycle[sf_trk_wake_trk_q] != cycle) begin
        fail("woke a tracker that was not waiting");
      end
    end
    if (sf_trk_vic_valid_c6) begin
      count_victim++;
      free_pending[sf_trk_vic_c6.slot] = 1;
      free_due[sf_trk_vic_c6.slot] = cycle +
          $urandom_range(directed_mode ? 60 : 12 * NUM_VICTIMS, 1);
      if (hold_frees) begin
        free_due[sf_trk_vic_c6.slot] = '1;
        race_victim_seen = 1;
        race_slot = sf_trk_vic_c6.slot;
        race_line = sf_trk_vic_c6.line;
      end
    end
    if (trk_sf_vic_free_valid_q) begin
      for (int trk = 0; trk < TB_TRACKERS; trk++) begin
        if (trk_state[trk] == TRK_PARKED && trk_park_slot[trk] == trk_sf_vic_free_slot_q) begin
          trk_state[trk] = TRK_REPLAY;
        end
      end
    end
  endtask

  // Drive the next inputs
  task automatic drive_inputs();
    int pick;
    // Offer a replay first, else a new lookup
    if (!trk_sf_lkp_valid_c3) begin
      pick = -1;
      for (int trk = 0; trk < TB_TRACKERS; trk++) begin
        if (trk_state[trk] == TRK_REPLAY && pick < 0) pick = trk;
      end
      if (pick >= 0) begin
        trk_lkp[pick].kind = (trk_lkp[pick].opcode == OP_WALK) ? LKP_WALK : LKP_REPLAY;
      end else if (directed_queue.size() != 0) begin
        for (int trk = 0; trk < TB_TRACKERS; trk++) begin
          if (trk_state[trk] == TRK_IDLE && pick < 0) pick = trk;
        end
        if (pick >= 0) begin
          trk_lkp[pick] = directed_queue.pop_front();
          trk_lkp[pick].trk = cha_trk_t'(pick);
        end
      end else if (random_phase && $urandom_range(9) < 8) begin
        int start;
        start = $urandom_range(TB_TRACKERS - 1);
        for (int n = 0; n < TB_TRACKERS; n++) begin
          int trk;
          trk = (start + n) % TB_TRACKERS;
          if (trk_state[trk] == TRK_IDLE && pick < 0) pick = trk;
        end
        if (pick >= 0) trk_lkp[pick] = random_lookup(pick);
      end
      if (pick >= 0) begin
        trk_state[pick] = TRK_OFFERED;
        trk_sf_lkp_valid_c3 = 1'b1;
        trk_sf_lkp_c3 = trk_lkp[pick];
        offered_trk = pick;
      end
    end

    // Walk reads now and then
    if (!walk_sf_rd_valid && random_phase && $urandom_range(15) == 0) begin
      walk_sf_rd_valid = 1'b1;
      walk_sf_rd_set   = test_set($urandom_range(TEST_SETS - 1));
    end

    // Free one due victim slot a cycle, or the raced slot in its chosen cycle
    trk_sf_vic_free_valid_q = 1'b0;
    if (race_armed && race_taken && cycle == race_take_cycle + race_delay) begin
      trk_sf_vic_free_valid_q = 1'b1;
      trk_sf_vic_free_slot_q  = race_slot;
      free_pending[race_slot] = 0;
    end
    for (int s = 0; s < NUM_VICTIMS; s++) begin
      if (free_pending[s] && free_due[s] <= cycle && !trk_sf_vic_free_valid_q) begin
        trk_sf_vic_free_valid_q = 1'b1;
        trk_sf_vic_free_slot_q = cha_victim_t'(s);
        free_pending[s] = 0;
      end
    end

    // Fail and restore regions rarely
    if (random_phase && $urandom_range(499) == 0) begin
      rcm_sf_failed[$urandom_range(NUM_REGIONS-1)] ^= 1'b1;
    end

    // Cancel the undecided requests of a failed region, as the tracker does
    for (int trk = 0; trk < TB_TRACKERS; trk++) begin
      if ((trk_state[trk] == TRK_WAKE || trk_state[trk] == TRK_REPLAY
           || trk_state[trk] == TRK_PARKED) && trk_lkp[trk].opcode != OP_WALK
          && region_failed(
              rcm_sf_failed, trk_lkp[trk].port
          )) begin
        trk_state[trk] = TRK_IDLE;
        trk_cancel_cycle[trk] = cycle;
        count_cancel++;
      end
    end
  endtask

  // Compare the written row with the reference
  task automatic check_row();
    tb_row_t dut_row;
    if (!row_check_valid) return;
    dut_row = tb_row_t'(dut.u_ram.g_model.mem_q[row_check_set]);
    count_row_checks++;
    if (dut_row !== model_row[row_check_set]) begin
      fail($sformatf(
           "row of set %0d is %h, expected %h", row_check_set, dut_row, model_row[row_check_set]));
    end
  endtask

  // Queue one directed lookup and wait until the filter takes it
  task automatic offer(cha_opcode_e opcode, cha_port_t port, cha_line_t line);
    cha_lookup_t lkp;
    lkp = '0;
    lkp.opcode = opcode;
    lkp.port = port;
    lkp.line = line;
    directed_queue.push_back(lkp);
    do @(negedge clk); while (directed_queue.size() != 0 || trk_sf_lkp_valid_c3);
  endtask

  // Wait until every tracker is idle and no victim slot is held
  task automatic settle();
    bit busy;
    hold_frees = 0;
    for (int s = 0; s < NUM_VICTIMS; s++) begin
      if (free_pending[s] && free_due[s] > cycle) free_due[s] = cycle;
    end
    do begin
      @(negedge clk);
      busy = trk_sf_lkp_valid_c3 || (directed_queue.size() != 0);
      for (int trk = 0; trk < TB_TRACKERS; trk++) busy |= (trk_state[trk] != TRK_IDLE);
      for (int s = 0; s < NUM_VICTIMS; s++) busy |= free_pending[s] || model_slot_valid[s];
    end while (busy);
  endtask

  // Make a victim, look it up, and free its slot a chosen number of cycles after the lookup is
  // taken: 1 frees it in the compare cycle, 2 in the decision cycle, 3 in the output cycle
  task automatic free_race(int unsigned delay, int unsigned index);
    cha_set_t set;
    int unsigned count;
    settle();
    hold_frees = 1;
    race_victim_seen = 0;
    set = test_set((TEST_SETS < SF_SETS) ? TEST_SETS + index : index + 1);
    count = 0;
    while (!race_victim_seen && count < SF_WAYS + 4) begin
      offer(OP_READ_SHARED, cha_port_t'(HOST_PORT), make_line(set, 1000 + index * 64 + count));
      repeat (4) @(negedge clk);
      count++;
    end
    if (!race_victim_seen) fail("free race: no victim was made");
    race_armed = 1;
    race_taken = 0;
    race_dec_seen = 0;
    race_delay = delay;
    offer(OP_READ_SHARED, cha_port_t'(HOST_PORT), race_line);
    repeat (6) @(negedge clk);
    if (!race_dec_seen) begin
      fail("free race: no decision");
    end else if (delay < 3 && (race_dec.park || race_dec.send_data || race_dec.read_mem)) begin
      fail($sformatf("free race %0d: decision %p, expected an empty replay", delay, race_dec));
    end else if (delay >= 3 && !(race_dec.park && race_dec.park_slot == race_slot)) begin
      fail($sformatf(
           "free race %0d: decision %p, expected a park on slot %0d", delay, race_dec, race_slot));
    end else begin
      count_race++;
      $display("free race %0d cycles after the take: %s", delay,
               race_dec.park ? "parked, then woken by the free" : "sent back to look up again");
    end
    race_armed = 0;
    settle();
  endtask

  // Sample at the clock edge
  always @(posedge clk) begin
    if (rst_n && sf_init_done) begin
      bit lkp_take;
      bit walk_take;
      lkp_take  = trk_sf_lkp_valid_c3 && sf_trk_lkp_ready_c3;
      walk_take = walk_sf_rd_valid && sf_walk_rd_ready;
      check_outputs();
      tracker_cycle();
      model_cycle(lkp_take, trk_sf_lkp_c3, walk_take, walk_sf_rd_set, trk_sf_vic_free_valid_q,
                  trk_sf_vic_free_slot_q, rcm_sf_failed);
      if (lkp_take && race_armed && !race_taken && trk_sf_lkp_c3.line == race_line) begin
        race_taken = 1;
        race_take_cycle = cycle;
        race_trk = offered_trk;
      end
      if (lkp_take) begin
        trk_state[offered_trk] = TRK_DECIDING;
        trk_sf_lkp_valid_c3 <= 1'b0;
      end
      if (walk_take) walk_sf_rd_valid <= 1'b0;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      check_row();
      drive_inputs();
      if (cycle > MAX_CYCLES) begin
        $error("cycle watchdog expired after %0d cycles with %0d decisions", cycle, decisions);
        $finish;
      end
    end
  end

  // Main sequence
  initial begin
    int unsigned clear_cycles;
    cha_set_t set;
    cha_line_t lines[SF_WAYS + 2];

    rst_n = 1'b0;
    trk_sf_lkp_valid_c3 = 1'b0;
    trk_sf_lkp_c3 = '0;
    walk_sf_rd_valid = 1'b0;
    walk_sf_rd_set = '0;
    trk_sf_vic_free_valid_q = 1'b0;
    trk_sf_vic_free_slot_q = '0;
    rcm_sf_failed = '0;
    cycle = 0;
    errors = 0;
    decisions = 0;
    random_phase = 0;
    directed_mode = 1;
    offered_trk = 0;
    exp_dec_valid = 0;
    exp_vic_valid = 0;
    exp_own_valid = 0;
    exp_wake_valid = 0;
    exp_walk_valid = 0;
    row_check_valid = 0;
    stage_c4 = '{valid: 0, walk: 0, lkp: '0, set: '0, vic_hit: 0, vic_slot: '0};
    stage_c5 = stage_c4;
    for (int s = 0; s < SF_SETS; s++) model_row[s] = '0;
    for (int s = 0; s < NUM_VICTIMS; s++) begin
      model_slot_valid[s] = 0;
      model_resv_valid[s] = 0;
      free_pending[s] = 0;
    end
    count_cancel = 0;
    count_forward_victim = 0;
    count_race = 0;
    hold_frees = 0;
    race_armed = 0;
    race_taken = 0;
    race_dec_seen = 0;
    count_one_behind = 0;
    count_two_behind = 0;
    for (int trk = 0; trk < TB_TRACKERS; trk++) begin
      trk_state[trk] = TRK_IDLE;
      trk_cancel_cycle[trk] = 0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("snoop filter tb: %0d sets, %0d ways, %0d victim slots", SF_SETS, SF_WAYS,
             NUM_VICTIMS);

    // Clear takes one cycle a set with no lookup taken
    clear_cycles = 0;
    while (!sf_init_done) begin
      if (sf_trk_lkp_ready_c3 || sf_walk_rd_ready) fail("ready during the clear");
      @(negedge clk);
      clear_cycles++;
    end
    if (clear_cycles != SF_SETS) fail($sformatf("clear took %0d cycles", clear_cycles));
    $display("clear done after %0d cycles", clear_cycles);

    // Fill one set back to back, then evict and touch the victim one and two cycles behind
    set = test_set(0);
    for (int n = 0; n < SF_WAYS + 2; n++) lines[n] = make_line(set, n);
    for (int n = 0; n < SF_WAYS; n++) begin
      offer((n % 2 == 0) ? OP_READ_SHARED : OP_READ_OWN,
            (n % 2 == 0) ? cha_port_t'(HOST_PORT) : cha_port_t'(n % NUM_REGIONS), lines[n]);
    end
    offer(OP_READ_UNIQUE, cha_port_t'(HOST_PORT), lines[SF_WAYS]);
    for (int n = 0; n < SF_WAYS; n++) begin
      offer(OP_READ_OWN, cha_port_t'(0), lines[n]);
    end
    offer(OP_READ_UNIQUE, cha_port_t'(HOST_PORT), lines[SF_WAYS+1]);
    repeat (8) @(negedge clk);
    $display("directed fill and victim phase done: %0d decisions, %0d victims, %0d parks",
             decisions, count_victim, count_park);

    // Slot freed in the compare, decision and output cycles of a lookup that hits it
    for (int unsigned delay = 1; delay <= 3; delay++) free_race(delay, delay);
    if (count_race != 3) fail("a free race case did not run");

    // Random traffic on a few sets
    directed_mode = 0;
    random_phase  = 1;
    while (decisions < NUM_DECISIONS) begin
      @(negedge clk);
      if (cycle % 20000 == 0)
        $display("cycle %0d: %0d decisions, %0d errors", cycle, decisions, errors);
    end
    random_phase = 0;

    // Every waiting, parked or replaying tracker must come back; the watchdog catches a hang
    settle();
    $display("cycle %0d: every tracker idle and every victim slot free", cycle);

    $display("decisions %0d, victims %0d, parks %0d, replays %0d, alloc waits %0d, wakes %0d",
             decisions, count_victim, count_park, count_replay, count_wait, count_wake);
    $display("same set one behind %0d, two behind %0d, forwarded victim hits %0d",
             count_one_behind, count_two_behind, count_forward_victim);
    $display("poisoned %0d, cancelled %0d, walk rows %0d, row checks %0d, hand-offs %0d",
             count_poison, count_cancel, count_walk_rows, count_row_checks, count_handoffs);
    if (count_victim == 0 || count_park == 0 || count_wait == 0 || count_wake == 0
        || count_walk_rows == 0 || count_handoffs == 0 || count_poison == 0 || count_one_behind == 0
        || count_two_behind == 0 || count_cancel == 0 || count_forward_victim == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("TEST cha_snoop_filter_tb PASSED (%0d checks)",
               decisions + count_row_checks + count_walk_rows + count_handoffs);
    end else begin
      $error("TEST cha_snoop_filter_tb FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
