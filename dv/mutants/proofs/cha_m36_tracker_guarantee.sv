// Tracker with the lookup guarantee

module cha_m36_tracker_guarantee
  import cha_pkg::*;
  import cha_tracker_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ing_trk_req_valid_c2_i,
    input cha_ing_req_t                         ing_trk_req_c2_i,
    input logic                                 ing_rsp_valid_q_i,
    input cha_ing_rsp_t                         ing_rsp_q_i,
    input logic              [       BEATS-1:0] dbuf_beat_valid_q_i,
    input cha_trk_t          [       BEATS-1:0] dbuf_beat_slot_q_i,
    input logic              [ NUM_REGIONS-1:0] ing_held_i,
    input logic                                 sf_trk_lkp_ready_c3_i,
    input logic                                 sf_trk_dec_valid_c6_i,
    input cha_decision_t                        sf_trk_dec_c6_i,
    input logic                                 sf_trk_vic_valid_c6_i,
    input cha_victim_rec_t                      sf_trk_vic_c6_i,
    input logic                                 sf_trk_wake_valid_q_i,
    input cha_trk_t                             sf_trk_wake_trk_q_i,
    input logic                                 mem_trk_rd_ready_i,
    input logic                                 mem_trk_rd_done_valid_i,
    input cha_mem_rd_done_t                     mem_trk_rd_done_i,
    input logic                                 mem_trk_wr_ready_i,
    input logic                                 mem_trk_wr_done_valid_i,
    input cha_trk_t                             mem_trk_wr_done_slot_i,
    input logic              [   NUM_PORTS-1:0] rsp_trk_port_ready_i,
    input logic              [NUM_TRACKERS-1:0] rsp_trk_dat_sent_q_i,
    input logic              [NUM_TRACKERS-1:0] rsp_trk_datareq_sent_q_i,
    input logic                                 walk_trk_spawn_valid_i,
    input cha_spawn_t                           walk_trk_spawn_i,
    input cha_region_state_e [ NUM_REGIONS-1:0] rcm_state_i,
    input logic              [   NUM_PORTS-1:0] snp_trk_port_ready_i,
    input logic              [NUM_TRACKERS-1:0] snp_trk_done_i,
    input logic              [NUM_TRACKERS-1:0] snp_trk_dirty_i,
    input logic              [NUM_TRACKERS-1:0] snp_trk_lost_i
);

  logic                            trk_ing_req_ready_c2;
  cha_trk_t                        trk_ing_alloc_idx_c2;
  logic         [NUM_TRACKERS-1:0] trk_ing_no_requester;
  logic         [NUM_TRACKERS-1:0] trk_ing_dat_expect;
  cha_port_t    [NUM_TRACKERS-1:0] trk_ing_dat_port;
  logic         [NUM_TRACKERS-1:0] trk_dbuf_clear;
  logic         [NUM_TRACKERS-1:0] trk_dbuf_poison;
  logic                            trk_sf_lkp_valid_c3;
  cha_lookup_t                     trk_sf_lkp_c3;
  logic                            trk_sf_vic_free_valid_q;
  cha_victim_t                     trk_sf_vic_free_slot_q;
  logic                            trk_snp_cmd_valid;
  cha_snp_cmd_t                    trk_snp_cmd;
  logic         [NUM_TRACKERS-1:0] trk_snp_wait_valid;
  cha_region_t  [NUM_TRACKERS-1:0] trk_snp_wait_region;
  logic                            trk_mem_rd_valid;
  cha_mem_rd_t                     trk_mem_rd;
  logic                            trk_mem_wr_valid;
  cha_mem_wr_t                     trk_mem_wr;
  logic                            trk_rsp_cmd_valid;
  cha_rsp_cmd_t                    trk_rsp_cmd;
  logic                            trk_walk_spawn_ready;
  logic                            trk_walk_spawn_done;
  logic         [ NUM_REGIONS-1:0] rcm_failed;
  logic         [ NUM_REGIONS-1:0] trk_rcm_busy;
  logic                            trk_err_valid;
  cha_err_rec_t                    trk_err;

  // Region control reports a failure on both of its outputs at once
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_failed
    assign rcm_failed[region] = (rcm_state_i[region] == REGION_FAILED);
  end

  cha_tracker u_tracker (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_trk_req_valid_c2_i   (ing_trk_req_valid_c2_i),
      .ing_trk_req_c2_i         (ing_trk_req_c2_i),
      .trk_ing_req_ready_c2_o   (trk_ing_req_ready_c2),
      .trk_ing_alloc_idx_c2_o   (trk_ing_alloc_idx_c2),
      .trk_ing_no_requester_o   (trk_ing_no_requester),
      .ing_trk_rsp_valid_q_i    (ing_rsp_valid_q_i),
      .ing_trk_rsp_q_i          (ing_rsp_q_i),
      .trk_ing_dat_expect_o     (trk_ing_dat_expect),
      .trk_ing_dat_port_o       (trk_ing_dat_port),
      .dbuf_trk_beat_valid_q_i  (dbuf_beat_valid_q_i),
      .dbuf_trk_beat_slot_q_i   (dbuf_beat_slot_q_i),
      .trk_dbuf_clear_o         (trk_dbuf_clear),
      .trk_dbuf_poison_o        (trk_dbuf_poison),
      .trk_sf_lkp_valid_c3_o    (trk_sf_lkp_valid_c3),
      .trk_sf_lkp_c3_o          (trk_sf_lkp_c3),
      .sf_trk_lkp_ready_c3_i    (sf_trk_lkp_ready_c3_i),
      .sf_trk_dec_valid_c6_i    (sf_trk_dec_valid_c6_i),
      .sf_trk_dec_c6_i          (sf_trk_dec_c6_i),
      .sf_trk_vic_valid_c6_i    (sf_trk_vic_valid_c6_i),
      .sf_trk_vic_c6_i          (sf_trk_vic_c6_i),
      .sf_trk_wake_valid_q_i    (sf_trk_wake_valid_q_i),
      .sf_trk_wake_trk_q_i      (sf_trk_wake_trk_q_i),
      .trk_sf_vic_free_valid_q_o(trk_sf_vic_free_valid_q),
      .trk_sf_vic_free_slot_q_o (trk_sf_vic_free_slot_q),
      .trk_snp_cmd_valid_o      (trk_snp_cmd_valid),
      .trk_snp_cmd_o            (trk_snp_cmd),
      .snp_trk_port_ready_i     (snp_trk_port_ready_i),
      .snp_trk_done_i           (snp_trk_done_i),
      .snp_trk_dirty_i          (snp_trk_dirty_i),
      .snp_trk_lost_i           (snp_trk_lost_i),
      .trk_snp_wait_valid_o     (trk_snp_wait_valid),
      .trk_snp_wait_region_o    (trk_snp_wait_region),
      .trk_mem_rd_valid_o       (trk_mem_rd_valid),
      .trk_mem_rd_o             (trk_mem_rd),
      .mem_trk_rd_ready_i       (mem_trk_rd_ready_i),
      .mem_trk_rd_done_valid_i  (mem_trk_rd_done_valid_i),
      .mem_trk_rd_done_i        (mem_trk_rd_done_i),
      .trk_mem_wr_valid_o       (trk_mem_wr_valid),
      .trk_mem_wr_o             (trk_mem_wr),
      .mem_trk_wr_ready_i       (mem_trk_wr_ready_i),
      .mem_trk_wr_done_valid_i  (mem_trk_wr_done_valid_i),
      .mem_trk_wr_done_slot_i   (mem_trk_wr_done_slot_i),
      .trk_rsp_cmd_valid_o      (trk_rsp_cmd_valid),
      .trk_rsp_cmd_o            (trk_rsp_cmd),
      .rsp_trk_port_ready_i     (rsp_trk_port_ready_i),
      .rsp_trk_dat_sent_q_i     (rsp_trk_dat_sent_q_i),
      .rsp_trk_datareq_sent_q_i (rsp_trk_datareq_sent_q_i),
      .walk_trk_spawn_valid_i   (walk_trk_spawn_valid_i),
      .walk_trk_spawn_i         (walk_trk_spawn_i),
      .trk_walk_spawn_ready_o   (trk_walk_spawn_ready),
      .trk_walk_spawn_done_o    (trk_walk_spawn_done),
      .rcm_trk_failed_i         (rcm_failed),
      .ing_trk_held_i           (ing_held_i),
      .trk_rcm_busy_o           (trk_rcm_busy),
      .trk_err_valid_o          (trk_err_valid),
      .trk_err_o                (trk_err)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Lookups the filter has taken and not yet decided, with their opcodes
  logic        [NUM_TRACKERS-1:0] taken_q;
  cha_opcode_e [NUM_TRACKERS-1:0] taken_opcode_q;
  logic                           lookup_take;

  assign lookup_take = trk_sf_lkp_valid_c3 && sf_trk_lkp_ready_c3_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      taken_opcode_q <= cha_opcode_e'('0);
    end else begin
      if (sf_trk_dec_valid_c6_i) taken_q[sf_trk_dec_c6_i.trk] <= 1'b0;
      if (lookup_take) begin
        taken_q[trk_sf_lkp_c3.trk] <= 1'b1;
        taken_opcode_q[trk_sf_lkp_c3.trk] <= trk_sf_lkp_c3.opcode;
      end
    end
  end

  // The filter decides only lookups it has taken, and the ingress sends no request without an
  // error with the walk opcode, as M36_guarantee.sby proves in its other tasks
  always_comb begin
    if (sf_trk_dec_valid_c6_i) assume (taken_q[sf_trk_dec_c6_i.trk]);
    if (ing_trk_req_valid_c2_i && (ing_trk_req_c2_i.error == ERR_NONE)) begin
      assume (ing_trk_req_c2_i.opcode != OP_WALK);
    end
  end

  // Take the snoop engine's answers as its bound checker and the tracker's assert them
  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRACKERS; trk++) begin
      if (snp_trk_done_i[trk] || snp_trk_lost_i[trk]) begin
        assume (u_tracker.entry_q[trk].valid && u_tracker.entry_q[trk].snoop_out
            && !(snp_trk_done_i[trk] && snp_trk_lost_i[trk]));
      end
      if (snp_trk_dirty_i[trk]) assume (snp_trk_done_i[trk]);
    end
  end

  // Invariants that make the guarantee inductive
  cha_trk_entry_t [NUM_TRACKERS-1:0] entry_q;
  cha_opcode_e    [NUM_TRACKERS-1:0] opcode_q;
  logic                              lookup_valid_q;
  cha_lookup_t                       lookup_q;

  assign entry_q = u_tracker.entry_q;
  assign opcode_q = u_tracker.opcode_q;
  assign lookup_valid_q = u_tracker.u_lookup.lookup_valid_q;
  assign lookup_q = u_tracker.u_lookup.lookup_q;

  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_entry
    always_comb begin
      if (started_q && rst_n) begin
        if (entry_q[trk].valid && !entry_q[trk].victim && !entry_q[trk].error) begin
          assert ((opcode_q[trk] == OP_WALK) == entry_q[trk].walk);
        end
        if (taken_q[trk]) assert (entry_q[trk].lookup_busy);
        if (entry_q[trk].tail) assert (entry_q[trk].listed);
        assert (!(entry_q[trk].lookup_pend && entry_q[trk].lookup_busy));
      end
    end
  end

  // The lookup register holds the lookup of a busy entry that the filter has not taken
  always_comb begin
    if (started_q && rst_n && lookup_valid_q) begin
      assert (entry_q[lookup_q.trk].valid && entry_q[lookup_q.trk].lookup_busy
          && !entry_q[lookup_q.trk].done && !taken_q[lookup_q.trk]
          && ((lookup_q.opcode == OP_WALK) == entry_q[lookup_q.trk].walk));
    end
  end

  // Tracker invariants shared with the M04 harness
  cha_tracker_invariants u_invariants (
      .check_i       (started_q && rst_n),
      .entry_q_i     (entry_q),
      .line_q_i      (u_tracker.line_q),
      .alloc_ok_q_i  (u_tracker.alloc_ok_q),
      .alloc_idx_q_i (u_tracker.alloc_idx_q),
      .victim_ok_q_i (u_tracker.victim_ok_q),
      .victim_idx_q_i(u_tracker.victim_idx_q),
      .settled_o     ()
  );

  // The guarantee: a lookup is offered only for an entry without one taken, and an entry with
  // a lookup taken is a walk exactly when the lookup carries the walk opcode
  always_comb begin
    if (started_q && rst_n) begin
      if (trk_sf_lkp_valid_c3) assert (!taken_q[trk_sf_lkp_c3.trk]);
      for (int unsigned trk = 0; trk < NUM_TRACKERS; trk++) begin
        if (taken_q[trk]) begin
          assert (entry_q[trk].valid && !entry_q[trk].done
              && ((taken_opcode_q[trk] == OP_WALK) == entry_q[trk].walk));
        end
      end
    end
  end

endmodule
