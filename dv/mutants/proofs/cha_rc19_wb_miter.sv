// Writeback table with the original and the faulty recalled reset

module cha_rc19_wb_miter
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pipe_wb_reserve_i,
    input logic                           pipe_wb_release_i,
    input logic            [RC_MISS_W:0]  pipe_wb_release_count_i,
    input cha_line_t                      pipe_wb_lookup_line_i,
    input logic                           pipe_wb_victim_valid_i,
    input cha_rc_victim_t                 pipe_wb_victim_i,
    input logic                           pipe_wb_recall_valid_i,
    input cha_rc_wb_idx_t                 pipe_wb_recall_entry_i,
    input logic            [RC_HOMES-1:0] home_wb_req_ready_i,
    input logic            [RC_HOMES-1:0] home_wb_data_ready_i,
    input logic            [RC_HOMES-1:0] home_tbl_rsp_valid_i,
    input cha_rsp_t        [RC_HOMES-1:0] home_tbl_rsp_i,
    input logic            [RC_HOMES-1:0] home_abort_i,
    input logic            [RC_HOMES-1:0] home_wb_answer_sent_i,
    input logic            [RC_HOMES-1:0] home_wb_answer_data_i,
    input logic                           regs_all_timeout_tick_i
);

  // Outputs of both copies
  typedef struct packed {
    logic                               reserve_ok;
    logic                               lookup_hit;
    cha_rc_wb_idx_t                     lookup_entry;
    logic                               lookup_writeback;
    logic                               free_valid;
    cha_rc_wb_idx_t                     free_entry;
    cha_rc_line_data_t                  recall_data;
    logic [RC_HOMES-1:0]                req_valid;
    cha_rc_wb_req_t [RC_HOMES-1:0]      req;
    logic [RC_HOMES-1:0]                data_valid;
    cha_rc_wb_data_t [RC_HOMES-1:0]     data;
    logic [RC_HOMES-1:0]                busy;
    logic [RC_HOMES-1:0]                err_valid;
    cha_rc_err_rec_t [RC_HOMES-1:0]     err_rec;
    cha_rc_events_t                     events;
  } wb_outputs_t;

  // Entry states of the table, as it numbers them
  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_CLOSING = 3'd5;

  wb_outputs_t gold;
  wb_outputs_t fault;

  cha_rc_wb u_gold (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .wb_pipe_reserve_ok_o      (gold.reserve_ok),
      .pipe_wb_reserve_i         (pipe_wb_reserve_i),
      .pipe_wb_release_i         (pipe_wb_release_i),
      .pipe_wb_release_count_i   (pipe_wb_release_count_i),
      .pipe_wb_lookup_line_i     (pipe_wb_lookup_line_i),
      .wb_pipe_lookup_hit_o      (gold.lookup_hit),
      .wb_pipe_lookup_entry_o    (gold.lookup_entry),
      .wb_pipe_lookup_writeback_o(gold.lookup_writeback),
      .wb_miss_free_valid_o      (gold.free_valid),
      .wb_miss_free_entry_o      (gold.free_entry),
      .pipe_wb_victim_valid_i    (pipe_wb_victim_valid_i),
      .pipe_wb_victim_i          (pipe_wb_victim_i),
      .pipe_wb_recall_valid_i    (pipe_wb_recall_valid_i),
      .pipe_wb_recall_entry_i    (pipe_wb_recall_entry_i),
      .wb_pipe_recall_data_o     (gold.recall_data),
      .wb_home_req_valid_o       (gold.req_valid),
      .home_wb_req_ready_i       (home_wb_req_ready_i),
      .wb_home_req_o             (gold.req),
      .wb_home_data_valid_o      (gold.data_valid),
      .home_wb_data_ready_i      (home_wb_data_ready_i),
      .wb_home_data_o            (gold.data),
      .home_tbl_rsp_valid_i      (home_tbl_rsp_valid_i),
      .home_tbl_rsp_i            (home_tbl_rsp_i),
      .home_abort_i              (home_abort_i),
      .home_wb_answer_sent_i     (home_wb_answer_sent_i),
      .home_wb_answer_data_i     (home_wb_answer_data_i),
      .regs_all_timeout_tick_i   (regs_all_timeout_tick_i),
      .wb_home_busy_o            (gold.busy),
      .wb_regs_err_valid_o       (gold.err_valid),
      .wb_regs_err_rec_o         (gold.err_rec),
      .wb_regs_events_o          (gold.events)
  );

  cha_rc_wb_fault u_fault (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .wb_pipe_reserve_ok_o      (fault.reserve_ok),
      .pipe_wb_reserve_i         (pipe_wb_reserve_i),
      .pipe_wb_release_i         (pipe_wb_release_i),
      .pipe_wb_release_count_i   (pipe_wb_release_count_i),
      .pipe_wb_lookup_line_i     (pipe_wb_lookup_line_i),
      .wb_pipe_lookup_hit_o      (fault.lookup_hit),
      .wb_pipe_lookup_entry_o    (fault.lookup_entry),
      .wb_pipe_lookup_writeback_o(fault.lookup_writeback),
      .wb_miss_free_valid_o      (fault.free_valid),
      .wb_miss_free_entry_o      (fault.free_entry),
      .pipe_wb_victim_valid_i    (pipe_wb_victim_valid_i),
      .pipe_wb_victim_i          (pipe_wb_victim_i),
      .pipe_wb_recall_valid_i    (pipe_wb_recall_valid_i),
      .pipe_wb_recall_entry_i    (pipe_wb_recall_entry_i),
      .wb_pipe_recall_data_o     (fault.recall_data),
      .wb_home_req_valid_o       (fault.req_valid),
      .home_wb_req_ready_i       (home_wb_req_ready_i),
      .wb_home_req_o             (fault.req),
      .wb_home_data_valid_o      (fault.data_valid),
      .home_wb_data_ready_i      (home_wb_data_ready_i),
      .wb_home_data_o            (fault.data),
      .home_tbl_rsp_valid_i      (home_tbl_rsp_valid_i),
      .home_tbl_rsp_i            (home_tbl_rsp_i),
      .home_abort_i              (home_abort_i),
      .home_wb_answer_sent_i     (home_wb_answer_sent_i),
      .home_wb_answer_data_i     (home_wb_answer_data_i),
      .regs_all_timeout_tick_i   (regs_all_timeout_tick_i),
      .wb_home_busy_o            (fault.busy),
      .wb_regs_err_valid_o       (fault.err_valid),
      .wb_regs_err_rec_o         (fault.err_rec),
      .wb_regs_events_o          (fault.events)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Registers without a reset are one chip's, so they start alike in both copies
  for (genvar e = 0; e < RC_WB; e++) begin : g_start_entry
    always_comb begin
      if (!started_q) begin
        assume (u_gold.line_q[e] == u_fault.line_q[e]);
        assume (u_gold.dirty_q[e] == u_fault.dirty_q[e]);
        assume (u_gold.trk_q[e] == u_fault.trk_q[e]);
        assume (u_gold.u_data_ram.g_model.mem_q[e] == u_fault.u_data_ram.g_model.mem_q[e]);
      end
    end
  end

  for (genvar h = 0; h < RC_HOMES; h++) begin : g_start_home
    always_comb begin
      if (!started_q) assume (u_gold.out_data_q[h] == u_fault.out_data_q[h]);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (u_gold.u_data_ram.g_model.rd_data_q == u_fault.u_data_ram.g_model.rd_data_q);
    end
  end

  // Compare every output
  always_comb begin
    if (started_q) assert (gold == fault);
  end

  // Hold the entries alike, and each recalled flag alike while its entry is in use
  for (genvar e = 0; e < RC_WB; e++) begin : g_same_entry
    always_comb begin
      if (started_q) begin
        assert (u_gold.state_q[e] == u_fault.state_q[e]);
        if (u_gold.state_q[e] != ENTRY_FREE) begin
          assert (u_gold.recalled_q[e] == u_fault.recalled_q[e]);
        end
        assert (u_gold.line_q[e] == u_fault.line_q[e]);
        assert (u_gold.dirty_q[e] == u_fault.dirty_q[e]);
        assert (u_gold.trk_q[e] == u_fault.trk_q[e]);
        assert (u_gold.age_q[e] == u_fault.age_q[e]);
        assert (u_gold.timeout_pending_q[e] == u_fault.timeout_pending_q[e]);
        assert (u_gold.u_data_ram.g_model.mem_q[e] == u_fault.u_data_ram.g_model.mem_q[e]);
      end
    end
  end

  // Hold the home lanes alike
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_same_home
    always_comb begin
      if (started_q) begin
        assert (u_gold.g_req[h].u_req_arb.mask_q == u_fault.g_req[h].u_req_arb.mask_q);
        assert (u_gold.req_lock_valid_q[h] == u_fault.req_lock_valid_q[h]);
        assert (u_gold.req_lock_entry_q[h] == u_fault.req_lock_entry_q[h]);
        assert (u_gold.out_valid_q[h] == u_fault.out_valid_q[h]);
        assert (u_gold.out_entry_q[h] == u_fault.out_entry_q[h]);
        assert (u_gold.out_data_q[h] == u_fault.out_data_q[h]);
        assert (u_gold.err_valid_q[h] == u_fault.err_valid_q[h]);
        assert (u_gold.err_rec_q[h] == u_fault.err_rec_q[h]);
        assert (u_gold.writeback_taken_q[h] == u_fault.writeback_taken_q[h]);
        assert (u_gold.evict_taken_q[h] == u_fault.evict_taken_q[h]);
      end
    end
  end

  // Hold the shared registers alike
  always_comb begin
    if (started_q) begin
      assert (u_gold.reserved_q == u_fault.reserved_q);
      assert (u_gold.data_read_q == u_fault.data_read_q);
      assert (u_gold.data_read_home_q == u_fault.data_read_home_q);
      assert (u_gold.data_read_entry_q == u_fault.data_read_entry_q);
      assert (u_gold.events_q == u_fault.events_q);
      assert (u_gold.u_read_arb.mask_q == u_fault.u_read_arb.mask_q);
      assert (u_gold.u_free_arb.mask_q == u_fault.u_free_arb.mask_q);
      assert (u_gold.u_data_ram.g_model.rd_data_q == u_fault.u_data_ram.g_model.rd_data_q);
    end
  end

  // Reach the states in which the flag is read or cleared
  for (genvar e = 0; e < RC_WB; e++) begin : g_reach
    logic looked_up;

    assign looked_up = (u_gold.state_q[e] != ENTRY_FREE)
        && (u_gold.line_q[e] == pipe_wb_lookup_line_i);

    always_comb begin
      if (started_q && rst_n) begin
        cover (u_gold.alloc_onehot[e] && (u_gold.recalled_q[e] != u_fault.recalled_q[e]));
        cover (looked_up && u_gold.dirty_q[e] && !u_gold.recalled_q[e]
            && (u_gold.state_q[e] != ENTRY_CLOSING));
        cover (looked_up && u_gold.dirty_q[e] && u_gold.recalled_q[e]
            && (u_gold.state_q[e] != ENTRY_CLOSING));
        cover (u_gold.alloc_onehot[e] && u_gold.recalled_q[e] && u_fault.recalled_q[e]);
      end
    end
  end

endmodule
