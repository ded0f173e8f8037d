// Region cache home port unit testbench

module cha_rc_home_port_tb;
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_unit_pkg::*;

  localparam int unsigned HOME = (RC_HOMES > 1) ? 2 : 0;
  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned PIPE_LATENCY = 4;
  localparam int unsigned ANSWER_LIMIT = 12;
  localparam real STREAM_TARGET = 0.45;
  localparam int unsigned STREAM_LINES = 48;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Port signals
  logic                                 req_valid;
  cha_req_t                             req;
  logic                                 credit;
  cha_epoch_t                           epoch;
  logic                                 snp_valid;
  logic                                 snp_ready;
  cha_snp_t                             snp;
  logic                                 rsp_in_valid;
  logic                                 rsp_in_ready;
  cha_rsp_t                             rsp_in;
  logic                                 rsp_out_valid;
  logic                                 rsp_out_ready;
  cha_rsp_t                             rsp_out;
  logic                                 dat_in_valid;
  logic                                 dat_in_ready;
  cha_dat_t                             dat_in;
  logic                                 dat_out_valid;
  logic                                 dat_out_ready;
  cha_dat_t                             dat_out;
  logic                                 recall_valid;
  cha_rc_recall_t                       recall;
  logic                                 recall_take;
  logic                                 answer_valid;
  cha_rc_recall_answer_t                answer;
  logic                                 miss_req_valid;
  logic                                 miss_req_ready;
  cha_rc_miss_req_t                     miss_req;
  logic                                 tbl_rsp_valid;
  cha_rsp_t                             tbl_rsp;
  logic                                 miss_dat_valid;
  logic                                 miss_dat_ready;
  cha_dat_t                             miss_dat;
  logic                                 miss_ack_valid;
  logic                                 miss_ack_ready;
  logic                  [TXN_ID_W-1:0] miss_ack_trk;
  logic                                 wb_req_valid;
  logic                                 wb_req_ready;
  cha_rc_wb_req_t                       wb_req;
  logic                                 wb_data_valid;
  logic                                 wb_data_ready;
  cha_rc_wb_data_t                      wb_data;
  logic                                 regs_abort;
  logic                                 tbl_busy;
  logic                                 abort;
  logic                  [CREDIT_W-1:0] credit_count;
  logic                                 err_valid;
  cha_rc_err_rec_t                      err_rec;
  logic                                 err_lost;

  cha_rc_home_port #(
      .HOME(HOME)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .credit_i        (credit),
      .epoch_i         (epoch),
      .snp_valid_i     (snp_valid),
      .snp_ready_o     (snp_ready),
      .snp_i           (snp),
      .rsp_in_valid_i  (rsp_in_valid),
      .rsp_in_ready_o  (rsp_in_ready),
      .rsp_in_i        (rsp_in),
      .rsp_out_valid_o (rsp_out_valid),
      .rsp_out_ready_i (rsp_out_ready),
      .rsp_out_o       (rsp_out),
      .dat_in_valid_i  (dat_in_valid),
      .dat_in_ready_o  (dat_in_ready),
      .dat_in_i        (dat_in),
      .dat_out_valid_o (dat_out_valid),
      .dat_out_ready_i (dat_out_ready),
      .dat_out_o       (dat_out),
      .recall_valid_o  (recall_valid),
      .recall_o        (recall),
      .recall_take_i   (recall_take),
      .answer_valid_i  (answer_valid),
      .answer_i        (answer),
      .miss_req_valid_i(miss_req_valid),
      .miss_req_ready_o(miss_req_ready),
      .miss_req_i      (miss_req),
      .tbl_rsp_valid_o (tbl_rsp_valid),
      .tbl_rsp_o       (tbl_rsp),
      .miss_dat_valid_o(miss_dat_valid),
      .miss_dat_ready_i(miss_dat_ready),
      .miss_dat_o      (miss_dat),
      .miss_ack_valid_i(miss_ack_valid),
      .miss_ack_ready_o(miss_ack_ready),
      .miss_ack_trk_i  (miss_ack_trk),
      .wb_req_valid_i  (wb_req_valid),
      .wb_req_ready_o  (wb_req_ready),
      .wb_req_i        (wb_req),
      .wb_data_valid_i (wb_data_valid),
      .wb_data_ready_o (wb_data_ready),
      .wb_data_i       (wb_data),
      .tbl_busy_i      (tbl_busy),
      .regs_abort_i    (regs_abort),
      .abort_o         (abort),
      .credit_count_o  (credit_count),
      .err_valid_o     (err_valid),
      .err_rec_o       (err_rec),
      .err_lost_o      (err_lost)
  );

  // Line data made from a tracker and a salt, so that every line differs
  function automatic cha_rc_line_data_t make_line(logic [TXN_ID_W-1:0] trk, int salt);
    cha_rc_line_data_t line_data;
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        line_data.data[beat][32*word+:32] = {trk, 8'(salt), 8'(beat), 8'(word)};
      end
      line_data.poison[beat] = POISON_W'(salt + beat);
    end
    return line_data;
  endfunction

  function automatic cha_line_t home_line(int index);
    cha_line_t line;
    line = cha_line_t'(index) << RC_HOME_W;
    if (RC_HOMES > 1) line[RC_HOME_W-1:0] = RC_HOME_W'(HOME);
    return line;
  endfunction

  typedef struct {
    logic [TXN_ID_W-1:0] trk;
    logic with_data;
    cha_rc_line_data_t line_data;
    int due;
  } answer_t;

  typedef struct {
    logic [TXN_ID_W-1:0] trk;
    cha_rc_line_data_t   line_data;
  } line_t;

  // Testbench state
  int cycle = 0;
  int pipe_ready_percent = 100;
  int rsp_ready_percent = 100;
  int dat_ready_percent = 100;
  int miss_dat_ready_percent = 100;
  int salt = 0;
  cha_snp_t recalls_sent[$];
  answer_t answers_pending[$];
  answer_t answers_rsp_expected[$];
  line_t answer_lines_expected[$];
  line_t wb_data_offered[$];
  cha_rc_miss_req_t miss_offered[$];
  cha_rc_miss_req_t miss_expected[$];
  cha_rc_wb_req_t wb_offered[$];
  cha_rc_wb_req_t wb_expected[$];
  logic [TXN_ID_W-1:0] acks_offered[$];
  logic [TXN_ID_W-1:0] acks_expected[$];
  cha_dat_t dat_in_expected[$];
  int taken_cycle[int];
  int answer_latency_max = 0;
  int requests_seen = 0;
  int last_source = -1;
  int alternation_breaks = 0;
  int both_waiting_sends = 0;
  int records[cha_rc_err_e];
  int answers_seen = 0;
  int data_lines_seen = 0;
  int first_data_cycle = -1;
  int last_data_cycle = -1;
  int model_credits = 0;
  cha_epoch_t model_epoch_q = '0;
  logic beat0_seen = 1'b0;
  cha_dat_t beat0_q;

  logic pipe_ready;

  assign recall_take = recall_valid && pipe_ready;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  // Pipeline model: take recalls and answer them after a fixed latency, in order
  always @(posedge clk) begin
    if (rst_n && recall_valid && recall_take) begin
      answer_t pending;
      check(recalls_sent.size() > 0, "recall offered that was never sent");
      if (recalls_sent.size() > 0) begin
        cha_snp_t sent;
        sent = recalls_sent.pop_front();
        check(recall.trk_id == sent.trk_id, $sformatf(
              "recall order: trk %0d, expected %0d", recall.trk_id, sent.trk_id));
        check(recall.line == rc_addr_line(sent.addr), "recall line");
        check(recall.home == cha_rc_home_t'(HOME), "recall home");
      end
      pending.trk = recall.trk_id;
      pending.with_data = recall.trk_id[0];
      pending.line_data = make_line(recall.trk_id, salt);
      pending.due = cycle + PIPE_LATENCY;
      salt++;
      answers_pending.push_back(pending);
      answers_rsp_expected.push_back(pending);
      if (pending.with_data)
        answer_lines_expected.push_back(line_t'{pending.trk, pending.line_data});
    end
  end

  always @(posedge clk) begin
    #1;
    answer_valid = 1'b0;
    if (answers_pending.size() > 0 && answers_pending[0].due <= cycle) begin
      answer_t pending;
      pending = answers_pending.pop_front();
      answer_valid = 1'b1;
      answer.home = cha_rc_home_t'(HOME);
      answer.trk_id = pending.trk;
      answer.with_data = pending.with_data;
      answer.line_data = pending.line_data;
    end
    pipe_ready = ($urandom_range(99) < pipe_ready_percent);
    rsp_out_ready = ($urandom_range(99) < rsp_ready_percent);
    dat_out_ready = ($urandom_range(99) < dat_ready_percent);
    miss_dat_ready = ($urandom_range(99) < miss_dat_ready_percent);
  end

  // Table sources: hold each offer until it is taken
  always @(posedge clk) begin
    if (rst_n) begin
      if (miss_req_valid && miss_req_ready) miss_expected.push_back(miss_offered.pop_front());
      if (wb_req_valid && wb_req_ready) wb_expected.push_back(wb_offered.pop_front());
      if (miss_ack_valid && miss_ack_ready) acks_expected.push_back(acks_offered.pop_front());
      if (miss_req_valid && wb_req_valid && (miss_req_ready || wb_req_ready)) both_waiting_sends++;
    end
    #1;
    miss_req_valid = (miss_offered.size() > 0);
    if (miss_req_valid) miss_req = miss_offered[0];
    wb_req_valid = (wb_offered.size() > 0);
    if (wb_req_valid) wb_req = wb_offered[0];
    miss_ack_valid = (acks_offered.size() > 0);
    if (miss_ack_valid) miss_ack_trk = acks_offered[0];
    wb_data_valid = (wb_data_offered.size() > 0);
    if (wb_data_valid) begin
      wb_data.trk_id = wb_data_offered[0].trk;
      wb_data.line_data = wb_data_offered[0].line_data;
    end
  end

  // Requests on the port: credits by the region rules, order and content
  always @(posedge clk) begin
    if (rst_n) begin
      int credits_now;
      credits_now = (epoch != model_epoch_q) ? 0 : model_credits;
      if (req_valid) begin
        check(credits_now > 0, "request sent without a credit");
        check(req.epoch == epoch, "request epoch");
        requests_seen++;
        if (req.opcode == OP_READ_OWN) begin
          check(miss_expected.size() > 0, "read-own that was not offered");
          if (miss_expected.size() > 0) begin
            cha_rc_miss_req_t expected;
            expected = miss_expected.pop_front();
            check(req.txn_id == rc_miss_txn(expected.entry), "read-own txn_id");
            check(req.addr == {expected.line, OFFSET_W'(0)}, "read-own address");
          end
          if (last_source == 0 && wb_offered.size() + wb_expected.size() > 0) alternation_breaks++;
          last_source = 0;
        end else begin
          check((req.opcode == OP_WRITEBACK) || (req.opcode == OP_EVICT), "request opcode");
          check(wb_expected.size() > 0, "writeback or evict that was not offered");
          if (wb_expected.size() > 0) begin
            cha_rc_wb_req_t expected;
            expected = wb_expected.pop_front();
            check(req.txn_id == rc_wb_txn(expected.entry), "writeback txn_id");
            check(req.addr == {expected.line, OFFSET_W'(0)}, "writeback address");
            check((req.opcode == OP_WRITEBACK) == expected.writeback, "writeback or evict");
          end
          if (last_source == 1 && miss_offered.size() + miss_expected.size() > 0) begin
            alternation_breaks++;
          end
          last_source = 1;
        end
      end
      model_credits <= credits_now + int'(credit) - int'(req_valid);
      model_epoch_q <= epoch;
    end
  end

  // Responses and data toward the home
  always @(posedge clk) begin
    if (rst_n && rsp_out_valid && rsp_out_ready) begin
      check(rsp_out.epoch == epoch, "response epoch");
      if (rsp_out.opcode == RSP_ACK) begin
        check(acks_expected.size() > 0, "acknowledge that was not offered");
        if (acks_expected.size() > 0) check(rsp_out.trk_id == acks_expected.pop_front(), "ack trk");
      end else begin
        check(answers_rsp_expected.size() > 0, "recall answer without a recall");
        if (answers_rsp_expected.size() > 0) begin
          answer_t expected;
          expected = answers_rsp_expected.pop_front();
          check(rsp_out.trk_id == expected.trk, $sformatf(
                "answer trk %0d, expected %0d", rsp_out.trk_id, expected.trk));
          check(rsp_out.opcode == (expected.with_data ? RSP_SNP_ACK_DATA : RSP_SNP_ACK),
                "answer opcode");
          if (taken_cycle.exists(int'(expected.trk))) begin
            int latency;
            latency = cycle - taken_cycle[int'(expected.trk)];
            if (latency > answer_latency_max) answer_latency_max = latency;
            taken_cycle.delete(int'(expected.trk));
          end
        end
        answers_seen++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wb_data_valid && wb_data_ready) begin
      check(dat_out_valid && dat_out_ready && dat_out.beat,
            "writeback line taken as its beat 1 leaves");
    end
    if (rst_n && dat_out_valid && dat_out_ready) begin
      check(dat_out.byte_en == '1, "data byte enables");
      check(dat_out.beat == beat0_seen, "beat order");
      if (!dat_out.beat) begin
        beat0_q = dat_out;
        beat0_seen = 1'b1;
      end else begin
        line_t seen;
        logic  matched;
        beat0_seen = 1'b0;
        seen.trk = dat_out.trk_id;
        seen.line_data.data = {dat_out.data, beat0_q.data};
        seen.line_data.poison = {dat_out.poison, beat0_q.poison};
        check(beat0_q.trk_id == dat_out.trk_id, "beats of one line");
        // A writeback line is taken from the table in the cycle its beat 1 leaves
        matched = 1'b0;
        if (wb_data_valid && wb_data_ready) begin
          matched = (wb_data_offered.size() > 0) && (wb_data_offered[0].trk == seen.trk)
              && (wb_data_offered[0].line_data == seen.line_data);
          if (wb_data_offered.size() > 0) void'(wb_data_offered.pop_front());
        end else if (answer_lines_expected.size() > 0 && answer_lines_expected[0].trk == seen.trk
                     && answer_lines_expected[0].line_data == seen.line_data) begin
          void'(answer_lines_expected.pop_front());
          matched = 1'b1;
        end
        check(matched, $sformatf("data line of trk %0d matches no expected line", seen.trk));
        data_lines_seen++;
        if (first_data_cycle < 0) first_data_cycle = cycle;
        last_data_cycle = cycle;
      end
    end
  end

  // Inbound data reaches the miss table in order
  always @(posedge clk) begin
    if (rst_n && miss_dat_valid && miss_dat_ready) begin
      check(dat_in_expected.size() > 0, "data beat toward the miss table that was not sent");
      if (dat_in_expected.size() > 0) check(miss_dat == dat_in_expected.pop_front(), "data beat");
    end
  end

  // Error records
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      check(err_rec.home == cha_rc_home_t'(HOME), "error record home");
      if (records.exists(err_rec.code)) records[err_rec.code]++;
      else records[err_rec.code] = 1;
    end
    if (rst_n) check(!err_lost, "error record lost");
  end

  function automatic int record_count(cha_rc_err_e code);
    return records.exists(code) ? records[code] : 0;
  endfunction

  // Drivers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic give_credits(int count);
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      #2 credit = 1'b1;
      @(posedge clk);
      #2 credit = 1'b0;
    end
  endtask

  task automatic send_recall(logic [TXN_ID_W-1:0] trk, cha_line_t line);
    cha_snp_t message;
    message.opcode = SNP_RECALL;
    message.trk_id = trk;
    message.addr = {line, OFFSET_W'(0)};
    snp = message;
    snp_valid = 1'b1;
    do @(posedge clk); while (!snp_ready);
    recalls_sent.push_back(message);
    taken_cycle[int'(trk)] = cycle;
    #2 snp_valid = 1'b0;
  endtask

  task automatic wait_quiet(int limit);
    int waited;
    waited = 0;
    while ((answers_rsp_expected.size() + answer_lines_expected.size()
            + wb_data_offered.size() + acks_offered.size() + acks_expected.size()
            + miss_offered.size() + wb_offered.size() + recalls_sent.size()) != 0
           && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    #2;
    check(waited < limit, "traffic did not drain");
  endtask

  task automatic send_rsp(cha_rsp_op_e opcode, logic [TXN_ID_W-1:0] txn, logic [TXN_ID_W-1:0] trk);
    rsp_in = '0;
    rsp_in.opcode = opcode;
    rsp_in.txn_id = txn;
    rsp_in.trk_id = trk;
    rsp_in_valid = 1'b1;
    @(posedge clk);
    check(rsp_in_ready, "inbound response ready");
    #2 rsp_in_valid = 1'b0;
    @(posedge clk);
    check(tbl_rsp_valid == ((opcode == RSP_COMP) || (opcode == RSP_COMP_DATAREQ)),
          "response passed to the tables");
    if (tbl_rsp_valid) check(tbl_rsp.txn_id == txn && tbl_rsp.trk_id == trk, "table response");
    #2;
  endtask

  task automatic send_dat(logic [TXN_ID_W-1:0] txn, logic beat, int value);
    cha_dat_t message;
    message = '0;
    message.txn_id = txn;
    message.trk_id = TXN_ID_W'(value);
    message.beat = beat;
    message.grant = GRANT_OWNED;
    message.byte_en = '1;
    message.data = DATA_W'(value);
    dat_in = message;
    dat_in_valid = 1'b1;
    do @(posedge clk); while (!dat_in_ready);
    if (!txn[RC_TXN_TABLE_BIT]) dat_in_expected.push_back(message);
    #2 dat_in_valid = 1'b0;
  endtask

  // Test sequence
  initial begin
    int  count_before;
    real rate;
    rst_n = 1'b0;
    credit = 1'b0;
    epoch = '0;
    snp_valid = 1'b0;
    snp = '0;
    rsp_in_valid = 1'b0;
    rsp_in = '0;
    dat_in_valid = 1'b0;
    dat_in = '0;
    regs_abort = 1'b0;
    tbl_busy = 1'b0;
    answer_valid = 1'b0;
    answer = '0;
    pipe_ready = 1'b1;
    miss_req = '0;
    wb_req = '0;
    wb_data = '0;
    miss_ack_trk = '0;
    miss_req_valid = 1'b0;
    wb_req_valid = 1'b0;
    miss_ack_valid = 1'b0;
    wb_data_valid = 1'b0;
    rsp_out_ready = 1'b1;
    dat_out_ready = 1'b1;
    miss_dat_ready = 1'b1;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    $display("phase 1: no request without a credit");
    for (int i = 0; i < 4; i++)
    miss_offered.push_back('{entry: cha_rc_miss_idx_t'(i), line: home_line(i)});
    wait_cycles(20);
    check(requests_seen == 0, "request sent with no credit");
    give_credits(3);
    wait_cycles(6);
    check(requests_seen == 3, $sformatf("three credits gave %0d requests", requests_seen));
    check(credit_count == '0, "count after the credits are used");

    $display("phase 2: an epoch change zeroes the count and aborts");
    give_credits(1);
    wait_cycles(4);
    check(requests_seen == 4, "fourth request after its credit");
    give_credits(2);
    wait_cycles(2);
    check(int'(credit_count) == 2, "two credits held with nothing to send");
    count_before = record_count(RC_ERR_ABORT);
    miss_offered.push_back('{entry: cha_rc_miss_idx_t'(0), line: home_line(9)});
    tbl_busy = 1'b1;
    epoch = epoch + 1'b1;
    #1 check(abort, "abort in the cycle the epoch changes");
    wait_cycles(1);
    check(credit_count == '0, "count zero after the epoch change");
    wait_cycles(10);
    check(requests_seen == 4, "no request on the old epoch's credits");
    check(record_count(RC_ERR_ABORT) == count_before + 1, "abort with entries logged");
    tbl_busy = 1'b0;
    epoch = epoch + 1'b1;
    wait_cycles(10);
    check(record_count(RC_ERR_ABORT) == count_before + 1, "abort without entries not logged");
    give_credits(1);
    wait_cycles(4);
    check(requests_seen == 5, "request on the new epoch's credit");

    $display("phase 3: the tables alternate when both wait");
    last_source = -1;
    for (int i = 0; i < 6; i++) begin
      miss_offered.push_back('{entry: cha_rc_miss_idx_t'(i), line: home_line(16 + i)});
      wb_offered.push_back('{writeback: i[0], entry: cha_rc_wb_idx_t'(i), line: home_line(32 + i)
                           });
    end
    give_credits(REGION_CREDITS);
    wait_cycles(20);
    check(miss_offered.size() + wb_offered.size() == 12 - REGION_CREDITS, "one request a credit");
    give_credits(12 - REGION_CREDITS);
    wait_quiet(200);
    check(alternation_breaks == 0, $sformatf("%0d sends broke the alternation", alternation_breaks
          ));

    $display("phase 4: recalls answered in order, each once, ahead of acknowledges");
    for (int i = 0; i < 3 * RC_RECALL_DEPTH; i++) begin
      acks_offered.push_back(TXN_ID_W'(100 + i));
    end
    for (int i = 0; i < 3 * RC_RECALL_DEPTH; i++) send_recall(TXN_ID_W'(i), home_line(64 + i));
    wait_quiet(400);

    $display("phase 5: one recall answered within %0d cycles", ANSWER_LIMIT);
    answer_latency_max = 0;
    send_recall(TXN_ID_W'(1), home_line(80));
    wait_quiet(100);
    send_recall(TXN_ID_W'(2), home_line(81));
    wait_quiet(100);
    $display("  recall taken to answer on the port: %0d cycles", answer_latency_max);
    check(answer_latency_max <= ANSWER_LIMIT, "recall answer latency");

    $display("phase 6: dirty recalls back to back");
    first_data_cycle = -1;
    count_before = data_lines_seen;
    for (int i = 0; i < STREAM_LINES; i++) send_recall(TXN_ID_W'(2 * i + 1), home_line(128 + i));
    wait_quiet(2000);
    rate = real'(data_lines_seen - count_before - 1) / real'(last_data_cycle - first_data_cycle);
    $display("  %0d dirty answers, %0.3f lines per cycle (target %0.2f)", STREAM_LINES, rate,
             STREAM_TARGET);
    check(data_lines_seen - count_before == STREAM_LINES, "every dirty answer sent its line");
`ifndef CHA_FORMAL_SIZE
    check(rate >= STREAM_TARGET, "dirty recall answer rate");
`else
    $display("  rate not checked: the target holds at the product's answer buffer depth");
`endif

    $display("phase 7: inbound responses and data");
    count_before = record_count(RC_ERR_UNEXP_RSP);
    send_rsp(RSP_COMP, rc_wb_txn(cha_rc_wb_idx_t'(1)), TXN_ID_W'(5));
    send_rsp(RSP_COMP_DATAREQ, rc_wb_txn(cha_rc_wb_idx_t'(0)), TXN_ID_W'(6));
    send_rsp(RSP_ACK, '0, TXN_ID_W'(7));
    wait_cycles(4);
    check(record_count(RC_ERR_UNEXP_RSP) == count_before + 1, "unexpected response logged");
    count_before = record_count(RC_ERR_UNEXP_DATA);
    miss_dat_ready_percent = 40;
    for (int i = 0; i < 8; i++)
    send_dat(rc_miss_txn(cha_rc_miss_idx_t'(i % RC_MISS)), i[0], 200 + i);
    send_dat(rc_wb_txn(cha_rc_wb_idx_t'(0)), 1'b0, 300);
    wait_cycles(30);
    miss_dat_ready_percent = 100;
    check(dat_in_expected.size() == 0, "every beat reached the miss table");
    check(record_count(RC_ERR_UNEXP_DATA) == count_before + 1, "beat for a writeback logged");

    $display("phase 8: a second recall of a queued line is logged and still answered");
    count_before = record_count(RC_ERR_UNEXP_RECALL);
    pipe_ready_percent = 0;
    send_recall(TXN_ID_W'(40), home_line(200));
    send_recall(TXN_ID_W'(41), home_line(200));
    wait_cycles(4);
    pipe_ready_percent = 100;
    wait_quiet(200);
    check(record_count(RC_ERR_UNEXP_RECALL) == count_before + 1, "duplicate recall logged");

    $display("phase 9: mixed traffic under backpressure");
    rsp_ready_percent  = 60;
    dat_ready_percent  = 50;
    pipe_ready_percent = 70;
    fork
      for (int i = 0; i < 60; i++) begin
        send_recall(TXN_ID_W'($urandom_range(255)), home_line(300 + i));
        wait_cycles($urandom_range(3));
      end
      for (int i = 0; i < 40; i++) begin
        acks_offered.push_back(TXN_ID_W'($urandom_range(63)));
        wb_data_offered.push_back(line_t'{TXN_ID_W'(i), make_line(TXN_ID_W'(i), 1000 + i)});
        wait_cycles($urandom_range(5));
      end
    join
    wait_quiet(2000);
    rsp_ready_percent = 100;
    dat_ready_percent = 100;

    $display("phase 10: software abort empties the recall queue");
    count_before = record_count(RC_ERR_ABORT);
    give_credits(2);
    pipe_ready_percent = 0;
    send_recall(TXN_ID_W'(50), home_line(400));
    send_recall(TXN_ID_W'(51), home_line(401));
    wait_cycles(2);
    @(posedge clk);
    #2 regs_abort = 1'b1;
    tbl_busy = 1'b1;
    @(posedge clk);
    #2 regs_abort = 1'b0;
    tbl_busy = 1'b0;
    recalls_sent.delete();
    answers_rsp_expected.delete();
    answer_lines_expected.delete();
    pipe_ready_percent = 100;
    wait_cycles(10);
    check(!recall_valid, "no recall offered after the abort");
    check(credit_count == '0, "count zero after a software abort");
    check(record_count(RC_ERR_ABORT) == count_before + 1, "software abort logged");
    send_recall(TXN_ID_W'(52), home_line(402));
    wait_quiet(100);

    wait_cycles(10);
    check(answers_pending.size() == 0, "answers left in the pipeline model");
    report_verdict("cha_rc_home_port_tb");
    $finish;
  end

endmodule
