// Snoop filter with the decision guarantee

module cha_m36_filter_guarantee
  import cha_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          trk_sf_lkp_valid_c3_i,
    input cha_lookup_t                   trk_sf_lkp_c3_i,
    input logic                          walk_sf_rd_valid_i,
    input cha_set_t                      walk_sf_rd_set_i,
    input logic                          trk_sf_vic_free_valid_q_i,
    input cha_victim_t                   trk_sf_vic_free_slot_q_i,
    input logic        [NUM_REGIONS-1:0] rcm_sf_failed_i
);

  logic            sf_trk_lkp_ready_c3;
  logic            sf_walk_rd_ready;
  logic            sf_walk_row_valid;
  cha_walk_row_t   sf_walk_row;
  logic            sf_walk_own_valid_c6;
  cha_spawn_t      sf_walk_own_c6;
  logic            sf_walk_contend_c3;
  logic            sf_trk_dec_valid_c6;
  cha_decision_t   sf_trk_dec_c6;
  logic            sf_trk_vic_valid_c6;
  cha_victim_rec_t sf_trk_vic_c6;
  logic            sf_trk_wake_valid_q;
  cha_trk_t        sf_trk_wake_trk_q;
  logic            sf_init_done;

  cha_snoop_filter u_snoop_filter (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .trk_sf_lkp_valid_c3_i    (trk_sf_lkp_valid_c3_i),
      .trk_sf_lkp_c3_i          (trk_sf_lkp_c3_i),
      .sf_trk_lkp_ready_c3_o    (sf_trk_lkp_ready_c3),
      .walk_sf_rd_valid_i       (walk_sf_rd_valid_i),
      .walk_sf_rd_set_i         (walk_sf_rd_set_i),
      .sf_walk_rd_ready_o       (sf_walk_rd_ready),
      .sf_walk_row_valid_o      (sf_walk_row_valid),
      .sf_walk_row_o            (sf_walk_row),
      .sf_walk_own_valid_c6_o   (sf_walk_own_valid_c6),
      .sf_walk_own_c6_o         (sf_walk_own_c6),
      .sf_walk_contend_c3_o     (sf_walk_contend_c3),
      .sf_trk_dec_valid_c6_o    (sf_trk_dec_valid_c6),
      .sf_trk_dec_c6_o          (sf_trk_dec_c6),
      .sf_trk_vic_valid_c6_o    (sf_trk_vic_valid_c6),
      .sf_trk_vic_c6_o          (sf_trk_vic_c6),
      .trk_sf_vic_free_valid_q_i(trk_sf_vic_free_valid_q_i),
      .trk_sf_vic_free_slot_q_i (trk_sf_vic_free_slot_q_i),
      .sf_trk_wake_valid_q_o    (sf_trk_wake_valid_q),
      .sf_trk_wake_trk_q_o      (sf_trk_wake_trk_q),
      .rcm_sf_failed_i          (rcm_sf_failed_i),
      .sf_init_done_o           (sf_init_done)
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

  assign lookup_take = trk_sf_lkp_valid_c3_i && sf_trk_lkp_ready_c3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      taken_opcode_q <= cha_opcode_e'('0);
    end else begin
      if (sf_trk_dec_valid_c6) taken_q[sf_trk_dec_c6.trk] <= 1'b0;
      if (lookup_take) begin
        taken_q[trk_sf_lkp_c3_i.trk] <= 1'b1;
        taken_opcode_q[trk_sf_lkp_c3_i.trk] <= trk_sf_lkp_c3_i.opcode;
      end
    end
  end

  // The tracker offers no lookup for an entry whose lookup the filter has not yet decided
  always_comb begin
    if (trk_sf_lkp_valid_c3_i) assume (!taken_q[trk_sf_lkp_c3_i.trk]);
  end

  // Lookups in the pipeline are taken and distinct, with the opcodes they were taken with
  logic        c4_lookup;
  logic        c5_lookup;
  cha_lookup_t c4_lkp;
  cha_lookup_t c5_lkp;

  assign c4_lookup = u_snoop_filter.c4_valid_q && !u_snoop_filter.c4_walk_q;
  assign c5_lookup = u_snoop_filter.c5_valid_q && !u_snoop_filter.c5_walk_q;
  assign c4_lkp = u_snoop_filter.c4_lkp_q;
  assign c5_lkp = u_snoop_filter.c5_lkp_q;

  always_comb begin
    if (started_q && rst_n) begin
      if (c4_lookup) begin
        assert (taken_q[c4_lkp.trk] && (taken_opcode_q[c4_lkp.trk] == c4_lkp.opcode));
      end
      if (c5_lookup) begin
        assert (taken_q[c5_lkp.trk] && (taken_opcode_q[c5_lkp.trk] == c5_lkp.opcode));
      end
      if (c4_lookup && c5_lookup) assert (c4_lkp.trk != c5_lkp.trk);
      if (c4_lookup && sf_trk_dec_valid_c6) assert (c4_lkp.trk != sf_trk_dec_c6.trk);
      if (c5_lookup && sf_trk_dec_valid_c6) assert (c5_lkp.trk != sf_trk_dec_c6.trk);
    end
  end

  // The guarantee: a decision answers a taken lookup, and one that snoops or recalls with no
  // other action, park or allocation wait answers a walk lookup
  logic decision_other;

  assign decision_other = sf_trk_dec_c6.park || sf_trk_dec_c6.alloc_wait || sf_trk_dec_c6.read_mem
      || sf_trk_dec_c6.data_request || sf_trk_dec_c6.send_data || sf_trk_dec_c6.send_comp
      || sf_trk_dec_c6.write_mem || sf_trk_dec_c6.wait_ack;

  always_comb begin
    if (started_q && rst_n && sf_trk_dec_valid_c6) begin
      assert (taken_q[sf_trk_dec_c6.trk]);
      if ((sf_trk_dec_c6.snoop_host || sf_trk_dec_c6.recall) && !decision_other) begin
        assert (taken_opcode_q[sf_trk_dec_c6.trk] == OP_WALK);
      end
    end
  end

  // Reach both kinds of decision that snoop or recall
  always_comb begin
    if (started_q && rst_n && sf_trk_dec_valid_c6) begin
      cover ((sf_trk_dec_c6.snoop_host || sf_trk_dec_c6.recall) && !decision_other);
      cover ((sf_trk_dec_c6.snoop_host || sf_trk_dec_c6.recall) && decision_other);
    end
  end

endmodule
