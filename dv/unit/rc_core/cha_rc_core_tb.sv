// Region cache pipeline and miss table unit testbench

module cha_rc_core_tb;
  import cha_pkg::*;
  import cha_rc_pkg::*;

`ifdef CHA_FORMAL_SIZE
  localparam int unsigned NUM_LINES = 6;
  localparam int unsigned SET_BASE = 0;
`else
  localparam int unsigned NUM_LINES = 24;
  localparam int unsigned SET_BASE = 4;
`endif
  localparam int unsigned NUM_REQUESTS = 4000;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned NONE = 32'hffff_ffff;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Device under test
  logic cdc_pipe_req_valid;
  logic pipe_cdc_req_ready;
  cha_rc_acc_req_t cdc_pipe_req;
  logic pipe_cdc_rsp_valid;
  cha_rc_acc_rsp_t pipe_cdc_rsp;
  logic home_pipe_recall_valid;
  logic pipe_home_recall_ready;
  cha_rc_recall_t home_pipe_recall;
  logic pipe_home_answer_valid;
  cha_rc_recall_answer_t pipe_home_answer;
  logic [RC_HOMES-1:0] miss_home_req_valid;
  logic [RC_HOMES-1:0] home_miss_req_ready;
  cha_rc_miss_req_t [RC_HOMES-1:0] miss_home_req;
  logic [RC_HOMES-1:0] home_tbl_rsp_valid;
  cha_rsp_t [RC_HOMES-1:0] home_tbl_rsp;
  logic [RC_HOMES-1:0] home_miss_dat_valid;
  logic [RC_HOMES-1:0] miss_home_dat_ready;
  cha_dat_t [RC_HOMES-1:0] home_miss_dat;
  logic [RC_HOMES-1:0] miss_home_ack_valid;
  logic [RC_HOMES-1:0] home_miss_ack_ready;
  logic [RC_HOMES-1:0][TXN_ID_W-1:0] miss_home_ack_trk;
  logic wb_pipe_reserve_ok;
  logic pipe_wb_reserve;
  logic pipe_wb_release;
  logic [RC_MISS_W:0] pipe_wb_release_count;
  cha_line_t pipe_wb_lookup_line;
  logic wb_pipe_lookup_hit;
  cha_rc_wb_idx_t wb_pipe_lookup_entry;
  logic wb_pipe_lookup_writeback;
  logic wb_miss_free_valid;
  cha_rc_wb_idx_t wb_miss_free_entry;
  logic pipe_wb_victim_valid;
  cha_rc_victim_t pipe_wb_victim;
  logic pipe_wb_recall_valid;
  cha_rc_wb_idx_t pipe_wb_recall_entry;
  cha_rc_line_data_t wb_pipe_recall_data;
  logic [RC_HOMES-1:0] home_abort;
  logic [RC_HOMES-1:0] pipe_regs_abort_busy;
  logic timeout_tick;
  logic [RC_HOMES-1:0] miss_regs_err_valid;
  cha_rc_err_rec_t [RC_HOMES-1:0] miss_regs_err_rec;
  logic pipe_regs_err_valid;
  cha_rc_err_rec_t pipe_regs_err_rec;
  cha_rc_events_t pipe_regs_events;
  logic [RC_HOMES-1:0][RC_LINES_W-1:0] pipe_regs_lines_valid;

  cha_rc_pipe u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cdc_pipe_req_valid_i      (cdc_pipe_req_valid),
      .pipe_cdc_req_ready_o      (pipe_cdc_req_ready),
      .cdc_pipe_req_i            (cdc_pipe_req),
      .pipe_cdc_rsp_valid_o      (pipe_cdc_rsp_valid),
      .pipe_cdc_rsp_o            (pipe_cdc_rsp),
      .home_pipe_recall_valid_i  (home_pipe_recall_valid),
      .pipe_home_recall_ready_o  (pipe_home_recall_ready),
      .home_pipe_recall_i        (home_pipe_recall),
      .pipe_home_answer_valid_o  (pipe_home_answer_valid),
      .pipe_home_answer_o        (pipe_home_answer),
      .miss_home_req_valid_o     (miss_home_req_valid),
      .home_miss_req_ready_i     (home_miss_req_ready),
      .miss_home_req_o           (miss_home_req),
      .home_tbl_rsp_valid_i      (home_tbl_rsp_valid),
      .home_tbl_rsp_i            (home_tbl_rsp),
      .home_miss_dat_valid_i     (home_miss_dat_valid),
      .miss_home_dat_ready_o     (miss_home_dat_ready),
      .home_miss_dat_i           (home_miss_dat),
      .miss_home_ack_valid_o     (miss_home_ack_valid),
      .home_miss_ack_ready_i     (home_miss_ack_ready),
      .miss_home_ack_trk_o       (miss_home_ack_trk),
      .wb_pipe_reserve_ok_i      (wb_pipe_reserve_ok),
      .pipe_wb_reserve_o         (pipe_wb_reserve),
      .pipe_wb_release_o         (pipe_wb_release),
      .pipe_wb_release_count_o   (pipe_wb_release_count),
      .pipe_wb_lookup_line_o     (pipe_wb_lookup_line),
      .wb_pipe_lookup_hit_i      (wb_pipe_lookup_hit),
      .wb_pipe_lookup_entry_i    (wb_pipe_lookup_entry),
      .wb_pipe_lookup_writeback_i(wb_pipe_lookup_writeback),
      .wb_miss_free_valid_i      (wb_miss_free_valid),
      .wb_miss_free_entry_i      (wb_miss_free_entry),
      .pipe_wb_victim_valid_o    (pipe_wb_victim_valid),
      .pipe_wb_victim_o          (pipe_wb_victim),
      .pipe_wb_recall_valid_o    (pipe_wb_recall_valid),
      .pipe_wb_recall_entry_o    (pipe_wb_recall_entry),
      .wb_pipe_recall_data_i     (wb_pipe_recall_data),
      .home_abort_i              (home_abort),
      .pipe_regs_abort_busy_o    (pipe_regs_abort_busy),
      .regs_all_timeout_tick_i   (timeout_tick),
      .miss_regs_err_valid_o     (miss_regs_err_valid),
      .miss_regs_err_rec_o       (miss_regs_err_rec),
      .pipe_regs_err_valid_o     (pipe_regs_err_valid),
      .pipe_regs_err_rec_o       (pipe_regs_err_rec),
      .pipe_regs_events_o        (pipe_regs_events),
      .pipe_regs_lines_valid_o   (pipe_regs_lines_valid)
  );

  // Lines under test share two sets so that fills make victims
  function automatic cha_line_t test_line(int unsigned index);
    cha_line_t line;
    line = '0;
    line[RC_SET_W-1:0] = cha_rc_set_t'(SET_BASE + index % 2);
    line[LINE_W-1:RC_SET_W] = cha_rc_ctag_t'(index / 2 + 1);
    return line;
  endfunction

  function automatic int unsigned line_index(cha_line_t line);
    for (int unsigned index = 0; index < NUM_LINES; index++) begin
      if (test_line(index) == line) return index;
    end
    return NONE;
  endfunction

  // Memory as the home holds it, and the bytes the accelerator must read
  cha_rc_line_data_t memory[NUM_LINES];
  cha_rc_line_data_t shadow[NUM_LINES];
  bit owned[NUM_LINES];
  bit granting[NUM_LINES];
  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Accelerator side
  bit tag_busy[RC_TAGS];
  logic [DATA_W-1:0] expect_data[RC_TAGS];
  logic [POISON_W-1:0] expect_poison[RC_TAGS];
  cha_rc_acc_op_e expect_op[RC_TAGS];
  int unsigned sent = 0;
  int unsigned answered = 0;
  int unsigned load_checks = 0;
  int unsigned error_responses = 0;
  int unsigned request_limit = NUM_REQUESTS;
  bit load_only = 1'b0;
  bit abort_window = 1'b0;
  int failed_home = -1;
  bit error_expected[RC_TAGS];
  bit error_allowed[RC_TAGS];

  // The last line is outside the region's windows: every read-own of it gets an error answer
  function automatic bit bad_line(int unsigned index);
    return index == NUM_LINES - 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (pipe_cdc_rsp_valid) begin
        automatic cha_rc_tag_t tag = pipe_cdc_rsp.tag;
        if (!tag_busy[tag]) fail($sformatf("response for idle tag %0d", tag));
        else if (pipe_cdc_rsp.opcode != expect_op[tag]) fail($sformatf("opcode of tag %0d", tag));
        else if (pipe_cdc_rsp.error) begin
          error_responses++;
          if (!error_expected[tag] && !error_allowed[tag])
            fail($sformatf("error response for tag %0d", tag));
          if (pipe_cdc_rsp.data != '0 || pipe_cdc_rsp.poison != '0)
            fail("error response carries data");
        end else if (error_expected[tag]) fail($sformatf("no error response for tag %0d", tag));
        else if (expect_op[tag] == ACC_LOAD) begin
          load_checks++;
          if (pipe_cdc_rsp.data != expect_data[tag] || pipe_cdc_rsp.poison != expect_poison[tag])
            fail($sformatf(
                 "load data of tag %0d: %h/%h, expected %h/%h",
                 tag,
                 pipe_cdc_rsp.data[63:0],
                 pipe_cdc_rsp.poison,
                 expect_data[tag][63:0],
                 expect_poison[tag]
                 ));
        end else if (pipe_cdc_rsp.data != '0 || pipe_cdc_rsp.poison != '0) begin
          fail($sformatf("store response of tag %0d carries data", tag));
        end
        tag_busy[tag] = 1'b0;
        answered++;
      end

      // Apply an accepted request to the shadow
      if (cdc_pipe_req_valid && pipe_cdc_req_ready) begin
        automatic int unsigned index = line_index(rc_addr_line(cdc_pipe_req.addr));
        automatic int unsigned beat = rc_addr_beat(cdc_pipe_req.addr);
        automatic logic [DATA_W-1:0] mask = expand_bytes(cdc_pipe_req.byte_en);
        tag_busy[cdc_pipe_req.tag] = 1'b1;
        expect_op[cdc_pipe_req.tag] = cdc_pipe_req.opcode;
        error_expected[cdc_pipe_req.tag] = bad_line(index);
        error_allowed[cdc_pipe_req.tag] = abort_window &&
            (rc_line_home(test_line(index)) == cha_rc_home_t'(0));
        if (bad_line(index)) begin
        end else if (cdc_pipe_req.opcode == ACC_LOAD) begin
          expect_data[cdc_pipe_req.tag]   = shadow[index].data[beat];
          expect_poison[cdc_pipe_req.tag] = shadow[index].poison[beat];
        end else begin
          shadow[index].data[beat] = (shadow[index].data[beat] & ~mask) | (cdc_pipe_req.data & mask);
          shadow[index].poison[beat] =
              merge_poison(shadow[index].poison[beat], '0, cdc_pipe_req.byte_en);
        end
        sent++;
        cdc_pipe_req_valid <= 1'b0;
      end

      // Offer the next request
      if ((!cdc_pipe_req_valid || pipe_cdc_req_ready) && sent < request_limit && ($urandom % 4 != 0)) begin
        automatic int tag = -1;
        automatic int unsigned start = $urandom % RC_TAGS;
        for (int unsigned step = 0; step < RC_TAGS; step++) begin
          automatic int unsigned candidate = (start + step) % RC_TAGS;
          if (!tag_busy[candidate] && !(cdc_pipe_req_valid && pipe_cdc_req_ready
                                        && cdc_pipe_req.tag == cha_rc_tag_t'(candidate))) begin
            tag = candidate;
            break;
          end
        end
        if (tag >= 0) begin
          automatic cha_rc_acc_req_t request = '0;
          automatic int unsigned pick = $urandom % 8;
          request.tag = cha_rc_tag_t'(tag);
          request.opcode = ($urandom % 2 && !load_only) ? ACC_STORE : ACC_LOAD;
          request.addr = line_addr(test_line($urandom % NUM_LINES));
          request.addr[OFFSET_W-1] = $urandom % 2;
          for (int unsigned word = 0; word < DATA_W / 32; word++)
          request.data[word*32+:32] = $urandom;
          if (pick < 3) request.byte_en = '1;
          else if (pick == 3) request.byte_en = '0;
          else request.byte_en = {$urandom, $urandom} & {$urandom, $urandom};
          cdc_pipe_req <= request;
          cdc_pipe_req_valid <= 1'b1;
        end
      end
    end
  end

  // Home: read-owns granted after a delay, acknowledges, recalls of owned lines
  typedef struct {
    int unsigned home;
    int unsigned entry;
    int unsigned index;
    int unsigned due;
    int unsigned trk;
  } grant_t;

  grant_t grants[$];
  int unsigned grant_index_of_trk[256];
  int unsigned next_trk = 0;
  int unsigned beat_sent[RC_HOMES];
  grant_t active_grant[RC_HOMES];
  bit grant_active[RC_HOMES];
  bit recall_out = 1'b0;
  int unsigned recall_index;
  int unsigned recalls_done = 0;
  int unsigned read_owns = 0;

  // Writeback table stand-in
  typedef struct {
    bit valid;
    int unsigned index;
    bit dirty;
    bit recalled;
    int unsigned due;
    cha_rc_line_data_t data;
  } wb_entry_t;

  wb_entry_t wb_entries[RC_WB];
  int unsigned wb_reserved = 0;
  int unsigned wb_used = 0;
  int free_pending = -1;

  // The table's outputs come from registered copies, so the design samples them free of races
  logic [RC_WB-1:0] wb_valid_q;
  cha_line_t [RC_WB-1:0] wb_line_q;
  logic [RC_WB-1:0] wb_dirty_q;
  logic wb_reserve_ok_q;

  always_comb begin
    wb_pipe_lookup_hit = 1'b0;
    wb_pipe_lookup_entry = '0;
    wb_pipe_lookup_writeback = 1'b0;
    for (int unsigned entry = 0; entry < RC_WB; entry++) begin
      if (wb_valid_q[entry] && wb_line_q[entry] == pipe_wb_lookup_line) begin
        wb_pipe_lookup_hit = 1'b1;
        wb_pipe_lookup_entry = cha_rc_wb_idx_t'(entry);
        wb_pipe_lookup_writeback = wb_dirty_q[entry];
      end
    end
  end

  assign wb_pipe_reserve_ok = wb_reserve_ok_q;


  function automatic bit in_wb(int unsigned index);
    for (int unsigned entry = 0; entry < RC_WB; entry++) begin
      if (wb_entries[entry].valid && wb_entries[entry].index == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Abort of home 0: its grants, recalls, ownership and writeback entries are dropped
      if (home_abort[0]) begin
        for (int position = grants.size() - 1; position >= 0; position--) begin
          if (grants[position].home == 0) grants.delete(position);
        end
        if (grant_active[0]) begin
          grant_active[0] = 1'b0;
          beat_sent[0] = 0;
          home_miss_dat_valid[0] <= 1'b0;
        end
        for (int unsigned index = 0; index < NUM_LINES; index++) begin
          if (rc_line_home(test_line(index)) == cha_rc_home_t'(0)) begin
            owned[index] = 1'b0;
            granting[index] = 1'b0;
            shadow[index] = memory[index];
          end
        end
        if (recall_out && rc_line_home(test_line(recall_index)) == cha_rc_home_t'(0)) begin
          recall_out = 1'b0;
          home_pipe_recall_valid <= 1'b0;
        end
        for (int unsigned entry = 0; entry < RC_WB; entry++) begin
          if (wb_entries[entry].valid && rc_line_home(
                  test_line(wb_entries[entry].index)
              ) == cha_rc_home_t'(0) && free_pending != int'(entry)) begin
            wb_entries[entry].valid = 1'b0;
            wb_used--;
          end
        end
      end

      // Recall answers
      if (pipe_home_answer_valid) begin
        if (!recall_out || pipe_home_answer.trk_id != 8'ha5) fail("recall answer without a recall");
        if (pipe_home_answer.with_data) memory[recall_index] = pipe_home_answer.line_data;
        owned[recall_index] = 1'b0;
        recall_out = 1'b0;
        recalls_done++;
      end

      // Read-owns: the cache must hold the line Invalid with nothing outstanding for it
      for (int unsigned home = 0; home < RC_HOMES; home++) begin
        if (miss_home_req_valid[home] && home_miss_req_ready[home]) begin
          automatic grant_t grant;
          grant.home = home;
          grant.entry = miss_home_req[home].entry;
          grant.index = line_index(miss_home_req[home].line);
          grant.due = cycle + 5 + $urandom % 30;
          grant.trk = next_trk;
          next_trk = (next_trk + 1) % 256;
          if (grant.index == NONE) fail("read-own of an unknown line");
          else
          if (failed_home == int'(home)) begin
          end else if (owned[grant.index] || granting[grant.index] || in_wb(grant.index))
            fail($sformatf(
                 "read-own of line %0d that is owned %0d, granting %0d or in the writeback table %0d, entry %0d",
                 grant.index,
                 owned[grant.index],
                 granting[grant.index],
                 in_wb(
                     grant.index
                 ),
                 grant.entry
                 ));
          else begin
            granting[grant.index] = 1'b1;
            grant_index_of_trk[grant.trk] = grant.index;
            grants.push_back(grant);
          end
          read_owns++;
        end
        home_miss_req_ready[home] <= ($urandom % 4 != 0);
      end

      // Grant beats, beat 0 then beat 1
      for (int unsigned home = 0; home < RC_HOMES; home++) begin
        if (home_miss_dat_valid[home] && miss_home_dat_ready[home]) begin
          if (beat_sent[home] == 1) begin
            grant_active[home] = 1'b0;
            if (bad_line(active_grant[home].index)) granting[active_grant[home].index] = 1'b0;
            beat_sent[home] = 0;
            home_miss_dat_valid[home] <= 1'b0;
          end else begin
            beat_sent[home] = 1;
          end
        end
        if (!grant_active[home]) begin
          foreach (grants[position]) begin
            if (grants[position].home == home && grants[position].due <= cycle) begin
              active_grant[home] = grants[position];
              grant_active[home] = 1'b1;
              grants.delete(position);
              break;
            end
          end
        end
        if (grant_active[home]) begin
          automatic cha_dat_t beat = '0;
          beat.txn_id = rc_miss_txn(cha_rc_miss_idx_t'(active_grant[home].entry));
          beat.trk_id = TXN_ID_W'(active_grant[home].trk);
          beat.beat = BEAT_W'(beat_sent[home]);
          beat.grant = GRANT_OWNED;
          beat.byte_en = '1;
          beat.data = memory[active_grant[home].index].data[beat_sent[home]];
          beat.poison = memory[active_grant[home].index].poison[beat_sent[home]];
          if (bad_line(active_grant[home].index)) begin
            beat.grant  = GRANT_NONE;
            beat.error  = 1'b1;
            beat.data   = '0;
            beat.poison = '1;
          end
          home_miss_dat[home] <= beat;
          home_miss_dat_valid[home] <= 1'b1;
        end
      end

      // Acknowledges
      for (int unsigned home = 0; home < RC_HOMES; home++) begin
        if (miss_home_ack_valid[home] && home_miss_ack_ready[home]) begin
          automatic int unsigned index = grant_index_of_trk[miss_home_ack_trk[home]];
          if (!granting[index]) fail($sformatf("acknowledge for line %0d not granted", index));
          granting[index] = 1'b0;
          owned[index] = 1'b1;
        end
        home_miss_ack_ready[home] <= ($urandom % 3 != 0);
      end

      // Recalls, one at a time
      if (home_pipe_recall_valid && pipe_home_recall_ready) home_pipe_recall_valid <= 1'b0;
      if (!recall_out && !home_abort[0] && ($urandom % 16 == 0)) begin
        automatic int unsigned index = $urandom % NUM_LINES;
        if (owned[index]) begin
          recall_out   = 1'b1;
          recall_index = index;
          home_pipe_recall.line   <= test_line(index);
          home_pipe_recall.home   <= rc_line_home(test_line(index));
          home_pipe_recall.trk_id <= 8'ha5;
          home_pipe_recall_valid  <= 1'b1;
        end
      end

      // Writeback table stand-in
      wb_miss_free_valid <= 1'b0;
      if (free_pending >= 0) begin
        wb_entries[free_pending].valid = 1'b0;
        wb_used--;
        free_pending = -1;
      end
      if (pipe_wb_reserve) wb_reserved++;
      wb_reserved -= pipe_wb_release_count;
      if (pipe_wb_recall_valid) begin
        if (!wb_entries[pipe_wb_recall_entry].valid) fail("recall of a free writeback entry");
        wb_entries[pipe_wb_recall_entry].recalled = 1'b1;
        wb_pipe_recall_data <= wb_entries[pipe_wb_recall_entry].data;
      end
      if (pipe_wb_victim_valid) begin
        automatic int unsigned index = line_index(pipe_wb_victim.line);
        if (wb_reserved == 0) fail("victim without a reservation");
        wb_reserved--;
        if (index == NONE || !owned[index]) fail("victim of a line not owned");
        for (int unsigned entry = 0; entry < RC_WB; entry++) begin
          if (!wb_entries[entry].valid) begin
            wb_entries[entry].valid = 1'b1;
            wb_entries[entry].index = index;
            wb_entries[entry].dirty = pipe_wb_victim.dirty;
            wb_entries[entry].recalled = 1'b0;
            wb_entries[entry].due = cycle + 3 + $urandom % 40;
            wb_entries[entry].data = pipe_wb_victim.line_data;
            wb_used++;
            break;
          end
        end
      end
      for (int unsigned entry = 0; entry < RC_WB; entry++) begin
        if (free_pending < 0 && wb_entries[entry].valid && wb_entries[entry].due <= cycle
            && !(pipe_wb_recall_valid && pipe_wb_recall_entry == cha_rc_wb_idx_t'(entry))) begin
          automatic int unsigned index = wb_entries[entry].index;
          if (!wb_entries[entry].recalled && !(recall_out && recall_index == index)) begin
            if (!owned[index]) fail("writeback of a line not owned");
            if (wb_entries[entry].dirty) memory[index] = wb_entries[entry].data;
            owned[index] = 1'b0;
            free_pending = entry;
            wb_miss_free_valid <= 1'b1;
            wb_miss_free_entry <= cha_rc_wb_idx_t'(entry);
          end else if (wb_entries[entry].recalled) begin
            free_pending = entry;
            wb_miss_free_valid <= 1'b1;
            wb_miss_free_entry <= cha_rc_wb_idx_t'(entry);
          end
        end
      end

      // Publish the table for the next cycle
      for (int unsigned entry = 0; entry < RC_WB; entry++) begin
        wb_valid_q[entry] <= wb_entries[entry].valid;
        wb_line_q[entry]  <= test_line(wb_entries[entry].index);
        wb_dirty_q[entry] <= wb_entries[entry].dirty;
      end
      wb_reserve_ok_q <= (wb_reserved + wb_used < RC_WB);
    end
  end

  // Error records of the miss table
  int unsigned timeout_records = 0;
  int unsigned answer_records = 0;
  int unsigned timeout_events = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned home = 0; home < RC_HOMES; home++) begin
        if (miss_regs_err_valid[home]) begin
          if (miss_regs_err_rec[home].home != cha_rc_home_t'(home))
            fail("error record on another home's lane");
          case (miss_regs_err_rec[home].code)
            RC_ERR_MISS_TIMEOUT: begin
              timeout_records++;
              if (home != 0) fail("timeout reported for a home that answers");
            end
            RC_ERR_ANSWER: begin
              answer_records++;
              if (line_index(miss_regs_err_rec[home].line) != NUM_LINES - 1)
                fail("error answer record for a line inside the windows");
            end
            default:
            fail($sformatf("unexpected error record %s", miss_regs_err_rec[home].code.name()));
          endcase
        end
      end
      timeout_events += pipe_regs_events.timeouts;
      if (pipe_regs_err_valid) fail("pipeline error record");
    end
  end

  // Reset, stimulus, drain and summary
  initial begin
    cdc_pipe_req_valid = 1'b0;
    cdc_pipe_req = '0;
    home_pipe_recall_valid = 1'b0;
    home_pipe_recall = '0;
    home_miss_req_ready = '0;
    home_tbl_rsp_valid = '0;
    home_tbl_rsp = '0;
    home_miss_dat_valid = '0;
    home_miss_dat = '0;
    home_miss_ack_ready = '0;
    wb_miss_free_valid = 1'b0;
    wb_miss_free_entry = '0;
    wb_pipe_recall_data = '0;
    home_abort = '0;
    timeout_tick = 1'b0;
    for (int unsigned index = 0; index < NUM_LINES; index++) begin
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        for (int unsigned word = 0; word < DATA_W / 32; word++)
        memory[index].data[beat][word*32+:32] = {index[7:0], beat[3:0], word[3:0], 16'h5a00};
        memory[index].poison[beat] = ($urandom % 8 == 0) ? POISON_W'($urandom) : '0;
      end
      shadow[index] = memory[index];
      owned[index] = 1'b0;
      granting[index] = 1'b0;
    end
    for (int unsigned home = 0; home < RC_HOMES; home++) begin
      beat_sent[home] = 0;
      grant_active[home] = 1'b0;
    end
    for (int unsigned entry = 0; entry < RC_WB; entry++) wb_entries[entry].valid = 1'b0;
    wb_valid_q = '0;
    wb_line_q = '0;
    wb_dirty_q = '0;
    wb_reserve_ok_q = 1'b1;
    for (int unsigned tag = 0; tag < RC_TAGS; tag++) begin
      tag_busy[tag] = 1'b0;
      error_expected[tag] = 1'b0;
      error_allowed[tag] = 1'b0;
    end
    $display("rc_core: reset");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("rc_core: %0d requests over %0d lines", NUM_REQUESTS, NUM_LINES);
    while ((sent < NUM_REQUESTS || answered < sent || recall_out) && cycle < MAX_CYCLES) begin
      @(posedge clk);
      if (cycle % 20000 == 0)
        $display("rc_core: cycle %0d, %0d sent, %0d answered", cycle, sent, answered);
    end
    if (cycle >= MAX_CYCLES)
      fail($sformatf("watchdog: %0d of %0d requests answered", answered, sent));

    // Home 0 stops answering with loads waiting on it, then is aborted
    $display("rc_core: home 0 fails with loads outstanding, then is aborted");
    failed_home = 0;
    load_only = 1'b1;
    abort_window = 1'b1;
    request_limit = sent + 60;
    for (int unsigned tick = 0; tick < 6; tick++) begin
      repeat (100) @(posedge clk);
      timeout_tick <= 1'b1;
      @(posedge clk);
      timeout_tick <= 1'b0;
    end
    request_limit = sent;
    if (timeout_records == 0) fail("no miss timeout reported while home 0 was silent");
    home_abort[0] <= 1'b1;
    @(posedge clk);
    home_abort[0] <= 1'b0;
    failed_home = -1;
    repeat (3) @(posedge clk);
    if (pipe_regs_lines_valid[0] != '0) fail("lines of home 0 still valid after the abort");
    while ((answered < sent || pipe_regs_abort_busy[0]) && cycle < MAX_CYCLES) @(posedge clk);
    if (cycle >= MAX_CYCLES)
      fail($sformatf("watchdog after abort: %0d of %0d requests answered", answered, sent));

    // Traffic again after the abort
    $display("rc_core: traffic after the abort");
    abort_window = 1'b0;
    load_only = 1'b0;
    request_limit = sent + NUM_REQUESTS / 2;
    while ((sent < request_limit || answered < sent || recall_out) && cycle < MAX_CYCLES)
    @(posedge clk);
    if (cycle >= MAX_CYCLES)
      fail($sformatf("watchdog: %0d of %0d requests answered", answered, sent));
    $display(
        "rc_core: %0d requests, %0d load checks, %0d error responses, %0d read-owns, %0d recalls in %0d cycles",
        answered, load_checks, error_responses, read_owns, recalls_done, cycle);
    $display("rc_core: %0d timeout records, %0d error answer records", timeout_records,
             answer_records);
    if (timeout_events != timeout_records) fail("timeout events and records differ");
    if (answer_records == 0) fail("no error answer recorded");
    if (errors == 0) $display("TEST cha_rc_core_tb PASSED (%0d load checks)", load_checks);
    else begin
      $display("TEST cha_rc_core_tb FAILED (%0d errors)", errors);
      $error("rc_core: %0d errors", errors);
    end
    $finish;
  end

endmodule
