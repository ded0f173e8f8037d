// Region cache writeback table

module cha_rc_wb
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Reservations
    output logic                             wb_pipe_reserve_ok_o,
    input  logic                             pipe_wb_reserve_i,
    input  logic                             pipe_wb_release_i,
    input  logic              [ RC_MISS_W:0] pipe_wb_release_count_i,
    // Line lookup
    input  cha_line_t                        pipe_wb_lookup_line_i,
    output logic                             wb_pipe_lookup_hit_o,
    output cha_rc_wb_idx_t                   wb_pipe_lookup_entry_o,
    output logic                             wb_pipe_lookup_writeback_o,
    output logic                             wb_miss_free_valid_o,
    output cha_rc_wb_idx_t                   wb_miss_free_entry_o,
    // Victims and recalls
    input  logic                             pipe_wb_victim_valid_i,
    input  cha_rc_victim_t                   pipe_wb_victim_i,
    input  logic                             pipe_wb_recall_valid_i,
    input  cha_rc_wb_idx_t                   pipe_wb_recall_entry_i,
    output cha_rc_line_data_t                wb_pipe_recall_data_o,
    // Home ports
    output logic              [RC_HOMES-1:0] wb_home_req_valid_o,
    input  logic              [RC_HOMES-1:0] home_wb_req_ready_i,
    output cha_rc_wb_req_t    [RC_HOMES-1:0] wb_home_req_o,
    output logic              [RC_HOMES-1:0] wb_home_data_valid_o,
    input  logic              [RC_HOMES-1:0] home_wb_data_ready_i,
    output cha_rc_wb_data_t   [RC_HOMES-1:0] wb_home_data_o,
    input  logic              [RC_HOMES-1:0] home_tbl_rsp_valid_i,
    input  cha_rsp_t          [RC_HOMES-1:0] home_tbl_rsp_i,
    input  logic              [RC_HOMES-1:0] home_abort_i,
    input  logic              [RC_HOMES-1:0] home_wb_answer_sent_i,
    input  logic              [RC_HOMES-1:0] home_wb_answer_data_i,
    // Timeouts, errors and events
    input  logic                             regs_all_timeout_tick_i,
    output logic              [RC_HOMES-1:0] wb_home_busy_o,
    output logic              [RC_HOMES-1:0] wb_regs_err_valid_o,
    output cha_rc_err_rec_t   [RC_HOMES-1:0] wb_regs_err_rec_o,
    output cha_rc_events_t                   wb_regs_events_o
);

  localparam int unsigned COUNT_W = $clog2(RC_WB + 1);
  localparam int unsigned LINE_DATA_W = $bits(cha_rc_line_data_t);
  localparam logic [1:0] AGE_TIMEOUT = 2'd2;

  typedef enum logic [2:0] {
    WB_FREE    = 3'd0,
    WB_QUEUED  = 3'd1,
    WB_SENT    = 3'd2,
    WB_DATA    = 3'd3,
    WB_READ    = 3'd4,
    WB_CLOSING = 3'd5
  } wb_state_e;

  // Entries
  wb_state_e                                       state_q                [RC_WB];
  wb_state_e                                       state_d                [RC_WB];
  cha_line_t       [      RC_WB-1:0]               line_q;
  logic            [      RC_WB-1:0]               dirty_q;
  logic            [      RC_WB-1:0]               recalled_q;
  logic            [      RC_WB-1:0]               recalled_d;
  logic            [      RC_WB-1:0][TXN_ID_W-1:0] trk_q;
  logic            [      RC_WB-1:0][         1:0] age_q;
  logic            [      RC_WB-1:0]               timeout_pending_q;
  logic            [      RC_WB-1:0]               timeout_pending_d;
  cha_rc_home_t    [      RC_WB-1:0]               entry_home;
  logic            [      RC_WB-1:0]               entry_valid;
  logic            [      RC_WB-1:0]               entry_queued;
  logic            [      RC_WB-1:0]               entry_closing;
  logic            [      RC_WB-1:0]               entry_dropped;
  logic            [      RC_WB-1:0]               entry_recall;

  // Reservations and allocation
  logic            [    COUNT_W-1:0]               reserved_q;
  logic            [    COUNT_W-1:0]               free_count;
  logic            [    COUNT_W-1:0]               release_total;
  logic                                            victim_take;
  logic            [      RC_WB-1:0]               alloc_onehot;
  cha_rc_wb_idx_t                                  alloc_entry;

  // Requests toward the homes
  logic            [   RC_HOMES-1:0][   RC_WB-1:0] req_candidates;
  // The request arbiters are read by index
  // verilator lint_off UNUSEDSIGNAL
  logic            [   RC_HOMES-1:0][   RC_WB-1:0] req_arb_gnt;
  // verilator lint_on UNUSEDSIGNAL
  cha_rc_wb_idx_t  [   RC_HOMES-1:0]               req_arb_entry;
  logic            [   RC_HOMES-1:0]               req_arb_valid;
  logic            [   RC_HOMES-1:0]               req_lock_valid_q;
  cha_rc_wb_idx_t  [   RC_HOMES-1:0]               req_lock_entry_q;
  logic            [   RC_HOMES-1:0]               req_lock_hold;
  cha_rc_wb_idx_t  [   RC_HOMES-1:0]               req_entry;
  logic            [   RC_HOMES-1:0]               req_sent;
  logic            [      RC_WB-1:0]               entry_sent;

  // Inbound responses
  logic            [   RC_HOMES-1:0]               rsp_table_hit;
  cha_rc_wb_idx_t  [   RC_HOMES-1:0]               rsp_entry;
  logic            [   RC_HOMES-1:0]               rsp_expected;
  logic            [   RC_HOMES-1:0]               rsp_error_answer;
  logic            [   RC_HOMES-1:0]               rsp_unexpected;
  logic            [      RC_WB-1:0]               entry_rsp;
  cha_rsp_t        [      RC_WB-1:0]               entry_rsp_msg;

  // Data reads and the data toward the homes
  logic            [      RC_WB-1:0]               read_candidates;
  logic            [      RC_WB-1:0]               read_arb_gnt;
  cha_rc_wb_idx_t                                  read_arb_entry;
  logic                                            read_arb_valid;
  logic            [   RC_HOMES-1:0]               data_slot_open;
  logic                                            data_read;
  logic                                            data_read_q;
  cha_rc_home_t                                    data_read_home_q;
  cha_rc_wb_idx_t                                  data_read_entry_q;
  logic            [   RC_HOMES-1:0]               out_valid_q;
  cha_rc_wb_idx_t  [   RC_HOMES-1:0]               out_entry_q;
  cha_rc_wb_data_t [   RC_HOMES-1:0]               out_data_q;
  logic            [      RC_WB-1:0]               entry_taken;
  logic                                            ram_rd_en;
  cha_rc_wb_idx_t                                  ram_rd_addr;
  logic            [LINE_DATA_W-1:0]               ram_rd_data;

  // Closing and freeing
  logic            [      RC_WB-1:0]               free_arb_gnt;
  cha_rc_wb_idx_t                                  free_arb_entry;
  logic                                            free_arb_valid;

  // Timeouts and error lanes
  logic            [      RC_WB-1:0]               age_reached;
  logic            [   RC_HOMES-1:0][   RC_WB-1:0] timeout_candidates;
  logic            [   RC_HOMES-1:0][   RC_WB-1:0] timeout_gnt;
  logic            [   RC_HOMES-1:0]               timeout_report;
  cha_rc_wb_idx_t  [   RC_HOMES-1:0]               timeout_entry;
  logic            [      RC_WB-1:0]               entry_timeout_reported;
  logic            [   RC_HOMES-1:0]               err_valid_q;
  cha_rc_err_rec_t [   RC_HOMES-1:0]               err_rec_q;
  cha_rc_events_t                                  events_q;
  cha_rc_events_t                                  events_d;

  // Decode entry state
  for (genvar e = 0; e < RC_WB; e++) begin : g_entry_decode
    assign entry_home[e] = rc_line_home(line_q[e]);
    assign entry_valid[e] = (state_q[e] != WB_FREE);
    assign entry_queued[e] = (state_q[e] == WB_QUEUED);
    assign entry_closing[e] = (state_q[e] == WB_CLOSING);
    assign entry_dropped[e] = entry_valid[e] && home_abort_i[entry_home[e]];
  end

  // Homes with an entry
  always_comb begin
    wb_home_busy_o = '0;
    for (int unsigned e = 0; e < RC_WB; e++) begin
      if (entry_valid[e]) wb_home_busy_o[entry_home[e]] = 1'b1;
    end
  end

  // Count free entries and reservations
  always_comb begin
    free_count = '0;
    for (int unsigned e = 0; e < RC_WB; e++) begin
      free_count = free_count + COUNT_W'(!entry_valid[e]);
    end
  end

  // Releases come as a count, or as a single pulse with the count left at zero
  assign release_total = (pipe_wb_release_count_i != '0) ? COUNT_W'(pipe_wb_release_count_i)
      : COUNT_W'(pipe_wb_release_i);
  assign wb_pipe_reserve_ok_o = (free_count > reserved_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (pipe_wb_reserve_i || pipe_wb_victim_valid_i || (release_total != '0)) begin
      reserved_q <= reserved_q + COUNT_W'(pipe_wb_reserve_i) - COUNT_W'(pipe_wb_victim_valid_i)
          - release_total;
    end
  end

  // Take a victim unless its home aborts in the same cycle
  assign victim_take = pipe_wb_victim_valid_i && !home_abort_i[rc_line_home(pipe_wb_victim_i.line)];

  // Pick the lowest free entry for a victim
  always_comb begin
    alloc_onehot = '0;
    alloc_entry  = '0;
    for (int e = RC_WB - 1; e >= 0; e--) begin
      if (!entry_valid[e]) begin
        alloc_onehot = '0;
        alloc_onehot[e] = victim_take;
        alloc_entry = cha_rc_wb_idx_t'(e);
      end
    end
  end

  // Look up a line
  // An entry that is closing, or whose line a recall has already taken, no longer holds the
  // line, so a recall that meets it is answered without data.
  always_comb begin
    wb_pipe_lookup_hit_o = 1'b0;
    wb_pipe_lookup_entry_o = '0;
    wb_pipe_lookup_writeback_o = 1'b0;
    for (int unsigned e = 0; e < RC_WB; e++) begin
      if (entry_valid[e] && (line_q[e] == pipe_wb_lookup_line_i)) begin
        wb_pipe_lookup_hit_o = 1'b1;
        wb_pipe_lookup_entry_o = cha_rc_wb_idx_t'(e);
        wb_pipe_lookup_writeback_o = dirty_q[e] && !recalled_q[e] && !entry_closing[e];
      end
    end
  end

  // Offer one queued entry per home
  // An offered entry stays offered until it is sent, unless a recall cancels it or its home
  // aborts.
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_req
    for (genvar e = 0; e < RC_WB; e++) begin : g_candidate
      assign req_candidates[h][e] = entry_queued[e] && (entry_home[e] == cha_rc_home_t'(h));
    end

    cha_rr_arb #(
        .N(RC_WB)
    ) u_req_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (req_candidates[h]),
        .advance_i  (req_sent[h]),
        .gnt_o      (req_arb_gnt[h]),
        .gnt_idx_o  (req_arb_entry[h]),
        .gnt_valid_o(req_arb_valid[h])
    );

    assign req_lock_hold[h] = req_lock_valid_q[h] && entry_queued[req_lock_entry_q[h]];
    assign req_entry[h] = req_lock_hold[h] ? req_lock_entry_q[h] : req_arb_entry[h];
    assign wb_home_req_valid_o[h] = (req_lock_hold[h] || req_arb_valid[h]) && !home_abort_i[h];
    assign wb_home_req_o[h].writeback = dirty_q[req_entry[h]];
    assign wb_home_req_o[h].entry = req_entry[h];
    assign wb_home_req_o[h].line = line_q[req_entry[h]];
    assign req_sent[h] = wb_home_req_valid_o[h] && home_wb_req_ready_i[h];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_lock_valid_q[h] <= 1'b0;
        req_lock_entry_q[h] <= '0;
      end else begin
        req_lock_valid_q[h] <= wb_home_req_valid_o[h] && !req_sent[h];
        req_lock_entry_q[h] <= req_entry[h];
      end
    end
  end

  always_comb begin
    entry_sent = '0;
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      if (req_sent[h]) entry_sent[req_entry[h]] = 1'b1;
    end
  end

  // Match responses to entries
  // The home unit passes every completion of its home; the entry must belong to that home and
  // be waiting for its answer.
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_rsp
    logic [TXN_ID_W-1:0] rsp_txn;
    assign rsp_txn = home_tbl_rsp_i[h].txn_id;
    assign rsp_table_hit[h] = home_tbl_rsp_valid_i[h] && rsp_txn[RC_TXN_TABLE_BIT];
    assign rsp_entry[h] = cha_rc_wb_idx_t'(rsp_txn);
    assign rsp_expected[h] = rsp_table_hit[h]
        && (rsp_txn[RC_TXN_TABLE_BIT-1:0] == (RC_TXN_TABLE_BIT)'(rsp_entry[h]))
        && (state_q[rsp_entry[h]] == WB_SENT)
        && (entry_home[rsp_entry[h]] == cha_rc_home_t'(h))
        && ((home_tbl_rsp_i[h].opcode == RSP_COMP) || (home_tbl_rsp_i[h].opcode == RSP_COMP_DATAREQ));
    assign rsp_error_answer[h] = rsp_expected[h] && home_tbl_rsp_i[h].error;
    // A data request for an evict is served, with every word poisoned, and logged
    assign rsp_unexpected[h] = rsp_table_hit[h] && (!rsp_expected[h]
        || (!home_tbl_rsp_i[h].error && (home_tbl_rsp_i[h].opcode == RSP_COMP_DATAREQ)
        && !dirty_q[rsp_entry[h]]));
  end

  always_comb begin
    entry_rsp = '0;
    for (int unsigned e = 0; e < RC_WB; e++) begin
      entry_rsp_msg[e] = home_tbl_rsp_i[entry_home[e]];
    end
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      if (rsp_expected[h]) entry_rsp[rsp_entry[h]] = 1'b1;
    end
  end

  // Read writeback data for a home whose data slot is open
  // A recall read takes the port first; a home's slot opens when its line has been taken and
  // no read of its own is on the way.
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_slot
    assign data_slot_open[h] = (!out_valid_q[h] || home_wb_data_ready_i[h])
        && !(data_read_q && (data_read_home_q == cha_rc_home_t'(h)));
  end

  for (genvar e = 0; e < RC_WB; e++) begin : g_read_candidate
    assign read_candidates[e] = (state_q[e] == WB_DATA) && data_slot_open[entry_home[e]]
        && !entry_dropped[e];
  end

  cha_rr_arb #(
      .N(RC_WB)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (read_candidates),
      .advance_i  (data_read),
      .gnt_o      (read_arb_gnt),
      .gnt_idx_o  (read_arb_entry),
      .gnt_valid_o(read_arb_valid)
  );

  assign data_read   = read_arb_valid && !pipe_wb_recall_valid_i;
  assign ram_rd_en   = pipe_wb_recall_valid_i || data_read;
  assign ram_rd_addr = pipe_wb_recall_valid_i ? pipe_wb_recall_entry_i : read_arb_entry;

  // Data of every victim, written whole
  cha_ram_1r1w #(
      .DEPTH(RC_WB),
      .WIDTH(LINE_DATA_W)
  ) u_data_ram (
      .clk      (clk),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (victim_take),
      .wr_addr_i(alloc_entry),
      .wr_data_i(pipe_wb_victim_i.line_data),
      .wr_mask_i('1)
  );

  assign wb_pipe_recall_data_o = cha_rc_line_data_t'(ram_rd_data);

  // Track the data read on its way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_read_q <= 1'b0;
      data_read_home_q <= '0;
      data_read_entry_q <= '0;
    end else begin
      data_read_q <= data_read;
      data_read_home_q <= entry_home[read_arb_entry];
      data_read_entry_q <= read_arb_entry;
    end
  end

  // Hold one line per home until the home unit takes it
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_out
    logic out_load;
    assign out_load = data_read_q && (data_read_home_q == cha_rc_home_t'(h)) && !home_abort_i[h];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[h] <= 1'b0;
        out_entry_q[h] <= '0;
      end else if (home_abort_i[h]) begin
        out_valid_q[h] <= 1'b0;
      end else if (out_load) begin
        out_valid_q[h] <= 1'b1;
        out_entry_q[h] <= data_read_entry_q;
      end else if (home_wb_data_ready_i[h]) begin
        out_valid_q[h] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (out_load) begin
        out_data_q[h].trk_id <= trk_q[data_read_entry_q];
        out_data_q[h].line_data <= cha_rc_line_data_t'(ram_rd_data);
        if (!dirty_q[data_read_entry_q]) out_data_q[h].line_data.poison <= '1;
      end
    end

    assign wb_home_data_valid_o[h] = out_valid_q[h] && !home_abort_i[h];
    assign wb_home_data_o[h] = out_data_q[h];
  end

  always_comb begin
    entry_taken = '0;
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      if (wb_home_data_valid_o[h] && home_wb_data_ready_i[h]) entry_taken[out_entry_q[h]] = 1'b1;
    end
  end

  // Free one closing entry a cycle, so that the miss table sees every free
  cha_rr_arb #(
      .N(RC_WB)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (entry_closing & ~entry_dropped),
      .advance_i  (free_arb_valid),
      .gnt_o      (free_arb_gnt),
      .gnt_idx_o  (free_arb_entry),
      .gnt_valid_o(free_arb_valid)
  );

  assign wb_miss_free_valid_o = free_arb_valid;
  assign wb_miss_free_entry_o = free_arb_entry;

  // Move every entry through its states
  for (genvar e = 0; e < RC_WB; e++) begin : g_recall
    assign entry_recall[e] = pipe_wb_recall_valid_i
        && (pipe_wb_recall_entry_i == cha_rc_wb_idx_t'(e));
  end

  always_comb begin
    for (int unsigned e = 0; e < RC_WB; e++) begin
      state_d[e] = state_q[e];
      recalled_d[e] = recalled_q[e];
      unique case (state_q[e])
        WB_FREE: begin
          if (alloc_onehot[e]) begin
            state_d[e] = WB_QUEUED;
            recalled_d[e] = 1'b0;
          end
        end
        // A request sent in the cycle of its recall counts as sent
        WB_QUEUED: begin
          if (entry_sent[e]) begin
            state_d[e] = WB_SENT;
            recalled_d[e] = entry_recall[e];
          end else if (entry_recall[e]) begin
            state_d[e] = WB_CLOSING;
          end
        end
        WB_SENT: begin
          if (entry_rsp[e]) begin
            if (!entry_rsp_msg[e].error && (entry_rsp_msg[e].opcode == RSP_COMP_DATAREQ)) begin
              state_d[e] = WB_DATA;
            end else begin
              state_d[e] = WB_CLOSING;
            end
          end
          if (entry_recall[e]) recalled_d[e] = 1'b1;
        end
        WB_DATA: begin
          if (data_read && read_arb_gnt[e]) state_d[e] = WB_READ;
          if (entry_recall[e]) recalled_d[e] = 1'b1;
        end
        WB_READ: begin
          if (entry_taken[e]) state_d[e] = WB_CLOSING;
          if (entry_recall[e]) recalled_d[e] = 1'b1;
        end
        WB_CLOSING: begin
          if (free_arb_valid && free_arb_gnt[e]) state_d[e] = WB_FREE;
        end
        default: state_d[e] = WB_FREE;
      endcase
      if (entry_dropped[e]) state_d[e] = WB_FREE;
    end
  end

  for (genvar e = 0; e < RC_WB; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[e] <= WB_FREE;
        recalled_q[e] <= 1'b0;
      end else begin
        state_q[e] <= state_d[e];
        recalled_q[e] <= recalled_d[e];
      end
    end

    // Victim line and kind
    always_ff @(posedge clk) begin
      if (alloc_onehot[e]) begin
        line_q[e]  <= pipe_wb_victim_i.line;
        dirty_q[e] <= pipe_wb_victim_i.dirty;
      end
    end

    // Tracker of the data request
    always_ff @(posedge clk) begin
      if (entry_rsp[e] && (state_q[e] == WB_SENT)) trk_q[e] <= entry_rsp_msg[e].trk_id;
    end

    // Age in timeout ticks, reported once on reaching two
    assign age_reached[e] = regs_all_timeout_tick_i && (age_q[e] == AGE_TIMEOUT - 2'd1)
        && entry_valid[e] && !entry_closing[e];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[e] <= '0;
      end else if (alloc_onehot[e]) begin
        age_q[e] <= '0;
      end else if (regs_all_timeout_tick_i && entry_valid[e] && (age_q[e] != AGE_TIMEOUT)) begin
        age_q[e] <= age_q[e] + 2'd1;
      end
    end

    assign timeout_pending_d[e] = (timeout_pending_q[e] || age_reached[e])
        && !entry_timeout_reported[e] && (state_d[e] != WB_FREE) && !alloc_onehot[e];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timeout_pending_q[e] <= 1'b0;
      end else begin
        timeout_pending_q[e] <= timeout_pending_d[e];
      end
    end
  end

  // Report one timeout a home a cycle, after any answer record of that home
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_timeout
    for (genvar e = 0; e < RC_WB; e++) begin : g_candidate
      assign timeout_candidates[h][e] = timeout_pending_q[e]
          && (entry_home[e] == cha_rc_home_t'(h)) && !entry_dropped[e];
    end

    // Lowest pending entry of the home
    always_comb begin
      timeout_gnt[h]   = '0;
      timeout_entry[h] = '0;
      for (int e = RC_WB - 1; e >= 0; e--) begin
        if (timeout_candidates[h][e]) begin
          timeout_gnt[h] = '0;
          timeout_gnt[h][e] = 1'b1;
          timeout_entry[h] = cha_rc_wb_idx_t'(e);
        end
      end
    end

    assign timeout_report[h] = (timeout_candidates[h] != '0)
        && !(rsp_error_answer[h] || rsp_unexpected[h]) && !home_abort_i[h];
  end

  always_comb begin
    entry_timeout_reported = '0;
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      if (timeout_report[h]) entry_timeout_reported = entry_timeout_reported | timeout_gnt[h];
    end
  end

  // Error lanes
  // A home's response and its record come at most one a cycle, so a response record never
  // waits; timeouts wait in their entries for a cycle without one.
  for (genvar h = 0; h < RC_HOMES; h++) begin : g_err
    cha_rc_err_rec_t rsp_rec;
    cha_rc_err_rec_t timeout_rec;

    assign rsp_rec.code = rsp_error_answer[h] ? RC_ERR_ANSWER : RC_ERR_UNEXP_RSP;
    assign rsp_rec.home = cha_rc_home_t'(h);
    // An unexpected response names no line, since its entry may be free or another's
    assign rsp_rec.line = rsp_error_answer[h] ? line_q[rsp_entry[h]] : '0;
    assign rsp_rec.id = home_tbl_rsp_i[h].txn_id;
    assign timeout_rec.code = RC_ERR_WB_TIMEOUT;
    assign timeout_rec.home = cha_rc_home_t'(h);
    assign timeout_rec.line = line_q[timeout_entry[h]];
    assign timeout_rec.id = rc_wb_txn(timeout_entry[h]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_valid_q[h] <= 1'b0;
        err_rec_q[h]   <= '0;
      end else begin
        err_valid_q[h] <= rsp_error_answer[h] || rsp_unexpected[h] || timeout_report[h];
        err_rec_q[h]   <= (rsp_error_answer[h] || rsp_unexpected[h]) ? rsp_rec : timeout_rec;
      end
    end
  end

  assign wb_regs_err_valid_o = err_valid_q;
  assign wb_regs_err_rec_o   = err_rec_q;

  // Note the victim requests that each home port took, which leave on the port a cycle later
  // An abort in that cycle withdraws the request, so it is counted only once it has left.
  logic [RC_HOMES-1:0] writeback_taken_q;
  logic [RC_HOMES-1:0] evict_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_taken_q <= '0;
      evict_taken_q <= '0;
    end else begin
      for (int unsigned h = 0; h < RC_HOMES; h++) begin
        writeback_taken_q[h] <= req_sent[h] && wb_home_req_o[h].writeback;
        evict_taken_q[h] <= req_sent[h] && !wb_home_req_o[h].writeback;
      end
    end
  end

  // Count events
  always_comb begin
    events_d = '0;
    for (int unsigned h = 0; h < RC_HOMES; h++) begin
      if (writeback_taken_q[h] && !home_abort_i[h]) events_d.writebacks += RC_EVENT_W'(1);
      if (evict_taken_q[h] && !home_abort_i[h]) events_d.evicts += RC_EVENT_W'(1);
      if (home_wb_answer_sent_i[h]) events_d.recall += RC_EVENT_W'(1);
      if (home_wb_answer_data_i[h]) events_d.recall_data += RC_EVENT_W'(1);
      if (rsp_error_answer[h]) events_d.error_answers += RC_EVENT_W'(1);
      if (timeout_report[h]) events_d.timeouts += RC_EVENT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign wb_regs_events_o = events_q;

endmodule
