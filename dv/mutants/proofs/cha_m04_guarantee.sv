// Tracker and snoop engine with the region busy guarantee

module cha_m04_guarantee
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
    input logic              [   NUM_PORTS-1:0] port_snp_ready_i,
    input logic              [ NUM_REGIONS-1:0] rsp_snp_stall_i,
    input logic              [   TIMEOUT_W-1:0] reg_snp_timeout_i,
    input cha_region_state_e [ NUM_REGIONS-1:0] rcm_state_i
);

  // Nets between the two units, named as in the top level
  logic                            trk_snp_cmd_valid;
  cha_snp_cmd_t                    trk_snp_cmd;
  logic         [   NUM_PORTS-1:0] snp_trk_port_ready;
  logic         [NUM_TRACKERS-1:0] snp_trk_done;
  logic         [NUM_TRACKERS-1:0] snp_trk_dirty;
  logic         [NUM_TRACKERS-1:0] snp_trk_lost;
  logic         [NUM_TRACKERS-1:0] trk_snp_wait_valid;
  cha_region_t  [NUM_TRACKERS-1:0] trk_snp_wait_region;
  logic         [NUM_TRACKERS-1:0] trk_dbuf_clear;
  logic         [ NUM_REGIONS-1:0] rcm_failed;
  logic         [ NUM_REGIONS-1:0] trk_rcm_busy;
  logic         [ NUM_REGIONS-1:0] snp_rcm_idle;

  // Outputs that lead out of the two units
  logic                            trk_ing_req_ready_c2;
  cha_trk_t                        trk_ing_alloc_idx_c2;
  logic         [NUM_TRACKERS-1:0] trk_ing_no_requester;
  logic         [NUM_TRACKERS-1:0] trk_ing_dat_expect;
  cha_port_t    [NUM_TRACKERS-1:0] trk_ing_dat_port;
  logic         [NUM_TRACKERS-1:0] trk_dbuf_poison;
  logic                            trk_sf_lkp_valid_c3;
  cha_lookup_t                     trk_sf_lkp_c3;
  logic                            trk_sf_vic_free_valid_q;
  cha_victim_t                     trk_sf_vic_free_slot_q;
  logic                            trk_mem_rd_valid;
  cha_mem_rd_t                     trk_mem_rd;
  logic                            trk_mem_wr_valid;
  cha_mem_wr_t                     trk_mem_wr;
  logic                            trk_rsp_cmd_valid;
  cha_rsp_cmd_t                    trk_rsp_cmd;
  logic                            trk_walk_spawn_ready;
  logic                            trk_walk_spawn_done;
  logic                            trk_err_valid;
  cha_err_rec_t                    trk_err;
  logic         [   NUM_PORTS-1:0] port_snp_valid;
  cha_snp_t     [   NUM_PORTS-1:0] port_snp;
  logic         [NUM_TRACKERS-1:0] snp_ing_dat_expect;
  cha_port_t    [NUM_TRACKERS-1:0] snp_ing_dat_port;
  logic         [ NUM_REGIONS-1:0] snp_rcm_expire;
  logic                            snp_err_valid;
  cha_err_rec_t                    snp_err;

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
      .snp_trk_port_ready_i     (snp_trk_port_ready),
      .snp_trk_done_i           (snp_trk_done),
      .snp_trk_dirty_i          (snp_trk_dirty),
      .snp_trk_lost_i           (snp_trk_lost),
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

  cha_snoop_engine u_snoop_engine (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .trk_snp_cmd_valid_i    (trk_snp_cmd_valid),
      .trk_snp_cmd_i          (trk_snp_cmd),
      .snp_trk_port_ready_o   (snp_trk_port_ready),
      .port_snp_valid_o       (port_snp_valid),
      .port_snp_ready_i       (port_snp_ready_i),
      .port_snp_o             (port_snp),
      .ing_snp_rsp_valid_q_i  (ing_rsp_valid_q_i),
      .ing_snp_rsp_q_i        (ing_rsp_q_i),
      .dbuf_snp_beat_valid_q_i(dbuf_beat_valid_q_i),
      .dbuf_snp_beat_slot_q_i (dbuf_beat_slot_q_i),
      .snp_ing_dat_expect_o   (snp_ing_dat_expect),
      .snp_ing_dat_port_o     (snp_ing_dat_port),
      .snp_trk_done_o         (snp_trk_done),
      .snp_trk_dirty_o        (snp_trk_dirty),
      .snp_trk_lost_o         (snp_trk_lost),
      .trk_snp_wait_valid_i   (trk_snp_wait_valid),
      .trk_snp_wait_region_i  (trk_snp_wait_region),
      .rsp_snp_stall_i        (rsp_snp_stall_i),
      .rcm_snp_state_i        (rcm_state_i),
      .ing_snp_held_i         (ing_held_i),
      .reg_snp_timeout_i      (reg_snp_timeout_i),
      .trk_snp_alloc_i        (trk_dbuf_clear),
      .snp_rcm_expire_o       (snp_rcm_expire),
      .snp_rcm_idle_o         (snp_rcm_idle),
      .snp_err_valid_o        (snp_err_valid),
      .snp_err_o              (snp_err)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Take the filter's decisions and victims as the tracker's bound checker asserts them
  cha_trk_entry_t [NUM_TRACKERS-1:0] entry_q;

  assign entry_q = u_tracker.entry_q;

  always_comb begin
    if (sf_trk_dec_valid_c6_i) begin
      assume (!entry_q[sf_trk_dec_c6_i.trk].victim && entry_q[sf_trk_dec_c6_i.trk].valid
          && entry_q[sf_trk_dec_c6_i.trk].lookup_busy);
      assume (!(sf_trk_dec_c6_i.snoop_host && sf_trk_dec_c6_i.recall));
    end
    if (sf_trk_vic_valid_c6_i) begin
      for (int unsigned entry = 0; entry < NUM_TRACKERS; entry++) begin
        assume (!(entry_q[entry].valid && entry_q[entry].victim
            && (entry_q[entry].victim_slot == sf_trk_vic_c6_i.slot)));
      end
      for (int unsigned position = 0; position < NUM_VICTIMS; position++) begin
        assume (!(u_tracker.victim_queue_valid[position]
            && (u_tracker.victim_queue_rec[position].slot == sf_trk_vic_c6_i.slot)));
      end
    end
  end

  // Requesters answer only a snoop or recall they have taken and not yet answered, in task
  // formal only. The snoop engine drops an answer to a recall still queued at its port, so the
  // invariants below hold with or without this assumption.
`ifdef ANSWER_TAKEN_ONLY
  logic      [NUM_TRACKERS-1:0] taken_q;
  cha_port_t [NUM_TRACKERS-1:0] taken_port_q;
  logic                         answer;

  assign answer = ing_rsp_valid_q_i
      && ((ing_rsp_q_i.opcode == RSP_SNP_ACK) || (ing_rsp_q_i.opcode == RSP_SNP_ACK_DATA));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      taken_port_q <= '0;
    end else begin
      for (int unsigned trk = 0; trk < NUM_TRACKERS; trk++) begin
        if (trk_snp_cmd_valid && (trk_snp_cmd.trk == cha_trk_t'(trk))) begin
          taken_q[trk] <= 1'b0;
        end else if (answer && (ing_rsp_q_i.trk == cha_trk_t'(trk))) begin
          taken_q[trk] <= 1'b0;
        end
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (port_snp_valid[port] && port_snp_ready_i[port]
              && (port_snp[port].trk_id == TXN_ID_W'(trk))) begin
            taken_q[trk] <= 1'b1;
            taken_port_q[trk] <= cha_port_t'(port);
          end
        end
      end
    end
  end

  always_comb begin
    if (answer) begin
      assume (taken_q[ing_rsp_q_i.trk] && (taken_port_q[ing_rsp_q_i.trk] == ing_rsp_q_i.port));
    end
  end
`endif

  // Invariants that make the guarantee inductive
  localparam int unsigned QUEUE_DEPTH = 4;

  logic      [NUM_TRACKERS-1:0] out_valid_q;
  cha_port_t [NUM_TRACKERS-1:0] out_port_q;

  assign out_valid_q = u_snoop_engine.out_valid_q;
  assign out_port_q  = u_snoop_engine.out_port_q;

  // Tracker invariants shared with the M36 harness
  logic [NUM_TRACKERS-1:0] settled;

  cha_tracker_invariants u_invariants (
      .check_i       (started_q && rst_n),
      .entry_q_i     (entry_q),
      .line_q_i      (u_tracker.line_q),
      .alloc_ok_q_i  (u_tracker.alloc_ok_q),
      .alloc_idx_q_i (u_tracker.alloc_idx_q),
      .victim_ok_q_i (u_tracker.victim_ok_q),
      .victim_idx_q_i(u_tracker.victim_idx_q),
      .settled_o     (settled)
  );

  // Queued and outstanding snoops belong to settled entries
  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_outstanding
    always_comb begin
      if (started_q && rst_n) begin
        if (out_valid_q[trk]) begin
          assert (entry_q[trk].valid && entry_q[trk].snoop_out && !entry_q[trk].done
              && (entry_q[trk].snoop_port == out_port_q[trk]));
        end
      end
    end
  end

  // A command in the tracker's snoop register names an entry that has not sent it
  logic         issue_valid_q;
  cha_snp_cmd_t issue_data_q;

  assign issue_valid_q = u_tracker.u_snoop_issue.valid_q;
  assign issue_data_q  = u_tracker.u_snoop_issue.data_q;

  always_comb begin
    if (started_q && rst_n && issue_valid_q) begin
      assert (settled[issue_data_q.trk]
          && !entry_q[issue_data_q.trk].snoop_out && !out_valid_q[issue_data_q.trk]
          && (entry_q[issue_data_q.trk].snoop_port == issue_data_q.port));
    end
  end

  localparam int unsigned SLOTS = NUM_PORTS * QUEUE_DEPTH;

  logic     [SLOTS-1:0] slot_used;
  cha_trk_t [SLOTS-1:0] slot_trk;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    logic [1:0] read_ptr;
    logic [1:0] write_ptr;
    logic [2:0] count;

    assign read_ptr  = u_snoop_engine.g_port[port].u_queue.read_ptr_q;
    assign write_ptr = u_snoop_engine.g_port[port].u_queue.write_ptr_q;
    assign count     = u_snoop_engine.g_port[port].u_queue.count_q;

    always_comb begin
      if (started_q && rst_n) begin
        assert ((count <= 3'(QUEUE_DEPTH)) && (write_ptr == 2'(read_ptr + count)));
      end
    end

    for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
      logic     used;
      cha_trk_t trk;

      assign used = 3'(2'(slot - read_ptr)) < count;
      assign trk = u_snoop_engine.g_port[port].u_queue.storage_q[slot].trk;
      assign slot_used[port*QUEUE_DEPTH+slot] = used;
      assign slot_trk[port*QUEUE_DEPTH+slot] = trk;

      always_comb begin
        if (started_q && rst_n && used) begin
          assert (out_valid_q[trk] && (out_port_q[trk] == cha_port_t'(port))
              && !u_snoop_engine.out_sent_q[trk] && !u_snoop_engine.rsp_seen_q[trk]);
        end
      end
    end
  end

  // A tracker is queued once at most
  always_comb begin
    if (started_q && rst_n) begin
      for (int unsigned first = 0; first < SLOTS; first++) begin
        for (int unsigned second = first + 1; second < SLOTS; second++) begin
          if (slot_used[first] && slot_used[second]) assert (slot_trk[first] != slot_trk[second]);
        end
      end
    end
  end

  // Reach a recall to a region, and an answer to it while it is still queued
  logic early_answer;

  always_comb begin
    early_answer = 1'b0;
    for (int unsigned trk = 0; trk < NUM_TRACKERS; trk++) begin
      if (ing_rsp_valid_q_i && (ing_rsp_q_i.trk == cha_trk_t'(trk))
          && ((ing_rsp_q_i.opcode == RSP_SNP_ACK) || (ing_rsp_q_i.opcode == RSP_SNP_ACK_DATA))
          && out_valid_q[trk] && !u_snoop_engine.out_sent_q[trk]
          && (out_port_q[trk] == ing_rsp_q_i.port) && (out_port_q[trk] != cha_port_t'(HOST_PORT)))
        early_answer = 1'b1;
    end
  end

`ifdef COVER_REACH
  always_comb begin
    if (started_q && rst_n) begin
      c_recall_queued : cover (snp_rcm_idle != '1);
      c_early_answer : cover (early_answer);
    end
  end
`endif

  // The guarantee: busy for every region with a recall queued or outstanding
  always_comb begin
    if (started_q && rst_n) begin
      assert (&(trk_rcm_busy | snp_rcm_idle));
    end
  end

endmodule
