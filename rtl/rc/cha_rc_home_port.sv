// Region cache port toward one home

module cha_rc_home_port
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    parameter int unsigned HOME = 0,
    parameter int unsigned ANSWER_DEPTH = RC_RECALL_DEPTH
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Home side
    output logic                                 req_valid_o,
    output cha_req_t                             req_o,
    input  logic                                 credit_i,
    input  cha_epoch_t                           epoch_i,
    input  logic                                 snp_valid_i,
    output logic                                 snp_ready_o,
    input  cha_snp_t                             snp_i,
    input  logic                                 rsp_in_valid_i,
    output logic                                 rsp_in_ready_o,
    input  cha_rsp_t                             rsp_in_i,
    output logic                                 rsp_out_valid_o,
    input  logic                                 rsp_out_ready_i,
    output cha_rsp_t                             rsp_out_o,
    input  logic                                 dat_in_valid_i,
    output logic                                 dat_in_ready_o,
    input  cha_dat_t                             dat_in_i,
    output logic                                 dat_out_valid_o,
    input  logic                                 dat_out_ready_i,
    output cha_dat_t                             dat_out_o,
    // Recalls toward the pipeline and their answers
    output logic                                 recall_valid_o,
    output cha_rc_recall_t                       recall_o,
    input  logic                                 recall_take_i,
    input  logic                                 answer_valid_i,
    input  cha_rc_recall_answer_t                answer_i,
    // Miss table
    input  logic                                 miss_req_valid_i,
    output logic                                 miss_req_ready_o,
    input  cha_rc_miss_req_t                     miss_req_i,
    output logic                                 tbl_rsp_valid_o,
    output cha_rsp_t                             tbl_rsp_o,
    output logic                                 miss_dat_valid_o,
    input  logic                                 miss_dat_ready_i,
    output cha_dat_t                             miss_dat_o,
    input  logic                                 miss_ack_valid_i,
    output logic                                 miss_ack_ready_o,
    input  logic                  [TXN_ID_W-1:0] miss_ack_trk_i,
    // Writeback table
    input  logic                                 wb_req_valid_i,
    output logic                                 wb_req_ready_o,
    input  cha_rc_wb_req_t                       wb_req_i,
    input  logic                                 wb_data_valid_i,
    output logic                                 wb_data_ready_o,
    input  cha_rc_wb_data_t                      wb_data_i,
    // Abort, status and errors
    input  logic                                 tbl_busy_i,
    input  logic                                 regs_abort_i,
    output logic                                 abort_o,
    output logic                  [CREDIT_W-1:0] credit_count_o,
    output logic                                 err_valid_o,
    output cha_rc_err_rec_t                      err_rec_o,
    output logic                                 err_lost_o
);

  localparam int unsigned RING = RC_RECALL_DEPTH + ANSWER_DEPTH;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned PTR_W = RING_W + 1;
  localparam int unsigned DATA_FIFO_DEPTH = 2;
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_FIFO_DEPTH + 1);
  localparam int unsigned ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;
  localparam int unsigned ERR_SOURCES = 4;
  localparam int unsigned ERR_ABORT = 0;
  localparam int unsigned ERR_RECALL = 1;
  localparam int unsigned ERR_RSP = 2;
  localparam int unsigned ERR_DATA = 3;

  typedef struct packed {
    logic [TXN_ID_W-1:0] trk_id;
    logic with_data;
    cha_rc_line_data_t line_data;
  } answer_entry_t;

  typedef struct packed {
    logic [TXN_ID_W-1:0] trk_id;
    cha_line_t line;
  } recall_entry_t;

  // The ring keeps each recall from its arrival until its answer has left, and is a power of
  // two so that the pointer differences need no correction
  if ((1 << RING_W) != RING) begin : g_ring_check
    $error("recall ring of %0d entries is not a power of two", RING);
  end

  // Build one outbound data beat
  function automatic cha_dat_t out_beat(logic [TXN_ID_W-1:0] trk_id, logic beat,
                                        cha_rc_line_data_t line_data, cha_epoch_t epoch);
    cha_dat_t dat;
    dat = '0;
    dat.trk_id = trk_id;
    dat.beat = beat;
    dat.grant = GRANT_NONE;
    dat.epoch = epoch;
    dat.byte_en = '1;
    dat.poison = line_data.poison[beat];
    dat.data = line_data.data[beat];
    return dat;
  endfunction

  // Build one outbound response
  function automatic cha_rsp_t out_rsp(cha_rsp_op_e opcode, logic [TXN_ID_W-1:0] trk_id,
                                       cha_epoch_t epoch);
    cha_rsp_t rsp;
    rsp = '0;
    rsp.opcode = opcode;
    rsp.trk_id = trk_id;
    rsp.grant = GRANT_NONE;
    rsp.epoch = epoch;
    return rsp;
  endfunction

  // Close the inbound channels while the port is in reset
  // The reset is released synchronously, so it gates the readies directly and the port accepts
  // transfers from the first cycle after reset.
  logic port_open;

  assign port_open = rst_n;

  // Epoch and abort
  cha_epoch_t epoch_q;
  logic epoch_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_i;
    end
  end

  assign epoch_changed = (epoch_i != epoch_q);
  assign abort_o = epoch_changed || regs_abort_i;

  // Credit count
  // The count reads zero in the cycle the epoch changes, so no request leaves in it.
  logic [CREDIT_W-1:0] credit_count_q;
  logic credit_ok;
  logic req_send;
  logic req_pick_wb;
  logic last_was_miss_q;

  assign credit_ok = (credit_count_q != '0) && !abort_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
    end else if (abort_o) begin
      credit_count_q <= '0;
    end else if (credit_i != req_send) begin
      if (req_send) begin
        credit_count_q <= credit_count_q - 1'b1;
      end else if (credit_count_q != CREDIT_MAX) begin
        credit_count_q <= credit_count_q + 1'b1;
      end
    end
  end

  assign credit_count_o = credit_count_q;

  // Alternate between the miss and writeback tables
  assign req_pick_wb = wb_req_valid_i && (!miss_req_valid_i || last_was_miss_q);
  assign req_send = (miss_req_valid_i || wb_req_valid_i) && credit_ok;
  assign miss_req_ready_o = req_send && !req_pick_wb;
  assign wb_req_ready_o = req_send && req_pick_wb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_was_miss_q <= 1'b0;
    end else if (req_send) begin
      last_was_miss_q <= !req_pick_wb;
    end
  end

  // Register the request toward the home
  // A request decided just before an abort is withdrawn, because its entry is dropped.
  logic req_valid_q;
  cha_req_t req_q;
  cha_req_t req_next;

  always_comb begin
    req_next.epoch = epoch_i;
    if (req_pick_wb) begin
      req_next.opcode = wb_req_i.writeback ? OP_WRITEBACK : OP_EVICT;
      req_next.txn_id = rc_wb_txn(wb_req_i.entry);
      req_next.addr   = {wb_req_i.line, OFFSET_W'(0)};
    end else begin
      req_next.opcode = OP_READ_OWN;
      req_next.txn_id = rc_miss_txn(miss_req_i.entry);
      req_next.addr   = {miss_req_i.line, OFFSET_W'(0)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_send;
    end
  end

  always_ff @(posedge clk) begin
    if (req_send) req_q <= req_next;
  end

  assign req_valid_o = req_valid_q && !abort_o;
  assign req_o = req_q;

  // Recall ring
  recall_entry_t ring_q[RING];
  logic [PTR_W-1:0] tail_q;
  logic [PTR_W-1:0] issue_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] queued;
  logic [PTR_W-1:0] outstanding;
  logic [PTR_W-1:0] held;
  logic snp_take;
  logic head_pop;
  cha_line_t snp_line;
  logic [RING-1:0] ring_match;
  logic snp_unexpected;

  assign queued = tail_q - issue_q;
  assign outstanding = issue_q - head_q;
  assign held = tail_q - head_q;
  assign snp_ready_o = port_open && (queued < PTR_W'(RC_RECALL_DEPTH));
  assign snp_take = snp_valid_i && snp_ready_o;
  assign snp_line = rc_addr_line(snp_i.addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q  <= '0;
      issue_q <= '0;
      head_q  <= '0;
    end else if (abort_o) begin
      tail_q  <= '0;
      issue_q <= '0;
      head_q  <= '0;
    end else begin
      if (snp_take) tail_q <= tail_q + 1'b1;
      if (recall_take_i) issue_q <= issue_q + 1'b1;
      if (head_pop) head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (snp_take) begin
      ring_q[tail_q[RING_W-1:0]].trk_id <= snp_i.trk_id;
      ring_q[tail_q[RING_W-1:0]].line   <= snp_line;
    end
  end

  // Check a new recall against the lines still held
  // The home sends one recall of a line at a time, the next only after the answer and its data
  // have arrived, and the ring keeps a line until its answer has left.
  for (genvar i = 0; i < RING; i++) begin : g_ring_match
    logic [RING_W-1:0] distance;
    assign distance = RING_W'(i) - head_q[RING_W-1:0];
    assign ring_match[i] = (PTR_W'(distance) < held) && (ring_q[i].line == snp_line);
  end

  assign snp_unexpected = snp_take && ((ring_match != '0) || (snp_i.opcode != SNP_RECALL)
      || (rc_line_home(
      snp_line
  ) != cha_rc_home_t'(HOME)));

  // Offer the oldest queued recall while its answer has room
  assign recall_valid_o = (queued != '0) && (outstanding < PTR_W'(ANSWER_DEPTH)) && !abort_o;
  assign recall_o.home = cha_rc_home_t'(HOME);
  assign recall_o.trk_id = ring_q[issue_q[RING_W-1:0]].trk_id;
  assign recall_o.line = ring_q[issue_q[RING_W-1:0]].line;

  // Answer buffer
  logic answer_mine;
  answer_entry_t answer_push;
  answer_entry_t answer_head;
  logic answer_valid;
  // The bound checker reads the buffer's room and count
  // verilator lint_off UNUSEDSIGNAL
  logic answer_push_ready;
  logic [ANSWER_COUNT_W-1:0] answer_count;
  // verilator lint_on UNUSEDSIGNAL

  assign answer_mine = answer_valid_i && (answer_i.home == cha_rc_home_t'(HOME));
  assign answer_push.trk_id = answer_i.trk_id;
  assign answer_push.with_data = answer_i.with_data;
  assign answer_push.line_data = answer_i.line_data;

  cha_fifo #(
      .T    (answer_entry_t),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (abort_o),
      .push_valid_i(answer_mine),
      .push_ready_o(answer_push_ready),
      .push_data_i (answer_push),
      .pop_valid_o (answer_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (answer_head),
      .count_o     (answer_count)
  );

  // Outbound responses: recall answers, then acknowledges
  logic rsp_out_valid_q;
  cha_rsp_t rsp_out_q;
  logic rsp_load_ok;
  logic answer_rsp_want;
  logic answer_rsp_now;
  logic ack_now;
  logic head_rsp_done_q;
  logic head_data_done_q;

  assign rsp_load_ok = !rsp_out_valid_q || rsp_out_ready_i;
  assign answer_rsp_want = answer_valid && !head_rsp_done_q;
  assign answer_rsp_now = answer_rsp_want && rsp_load_ok && !abort_o;
  assign ack_now = !answer_rsp_want && miss_ack_valid_i && rsp_load_ok && !abort_o;
  assign miss_ack_ready_o = ack_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_out_valid_q <= 1'b0;
    end else if (abort_o) begin
      rsp_out_valid_q <= 1'b0;
    end else if (answer_rsp_now || ack_now) begin
      rsp_out_valid_q <= 1'b1;
    end else if (rsp_out_ready_i) begin
      rsp_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_rsp_now) begin
      rsp_out_q <= out_rsp(answer_head.with_data ? RSP_SNP_ACK_DATA : RSP_SNP_ACK,
                           answer_head.trk_id, epoch_i);
    end else if (ack_now) begin
      rsp_out_q <= out_rsp(RSP_ACK, miss_ack_trk_i, epoch_i);
    end
  end

  assign rsp_out_valid_o = rsp_out_valid_q;
  assign rsp_out_o = rsp_out_q;

  // Outbound data: recall answer data, then writeback data
  // Beat 1 of a line waits in its own register from the cycle beat 0 is loaded, so an answer
  // frees at once. An abort withdraws what is still presented, because every message carries
  // the new epoch from the abort on and the home has discarded the old epoch's transactions.
  logic dat_out_valid_q;
  cha_dat_t dat_out_q;
  logic beat1_valid_q;
  cha_dat_t beat1_q;
  logic dat_load_ok;
  logic answer_dat_want;
  logic answer_dat_now;
  logic wb_dat_now;
  logic [1:0] wb_beats_left_q;
  logic dat_sent;

  assign dat_load_ok = !dat_out_valid_q || dat_out_ready_i;
  assign answer_dat_want = answer_valid && answer_head.with_data && !head_data_done_q;
  assign answer_dat_now = answer_dat_want && dat_load_ok && !beat1_valid_q && !abort_o;
  assign wb_dat_now = !answer_dat_want && wb_data_valid_i && dat_load_ok && !beat1_valid_q
      && (wb_beats_left_q == '0) && !abort_o;

  // Take a writeback line from the table only when its beat 1 leaves on the port
  // The table keeps the entry, and with it the line in its CAM, until the data has left, so no
  // read-own of the line can overtake the beats.
  assign dat_sent = dat_out_valid_q && dat_out_ready_i;
  assign wb_data_ready_o = (wb_beats_left_q == 2'd1) && dat_sent && !abort_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_beats_left_q <= '0;
    end else if (abort_o) begin
      wb_beats_left_q <= '0;
    end else if (wb_dat_now) begin
      wb_beats_left_q <= 2'd2;
    end else if (dat_sent && (wb_beats_left_q != '0)) begin
      wb_beats_left_q <= wb_beats_left_q - 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_out_valid_q <= 1'b0;
      beat1_valid_q   <= 1'b0;
    end else if (abort_o) begin
      dat_out_valid_q <= 1'b0;
      beat1_valid_q   <= 1'b0;
    end else begin
      if (dat_load_ok) dat_out_valid_q <= beat1_valid_q || answer_dat_now || wb_dat_now;
      if (dat_load_ok) beat1_valid_q <= answer_dat_now || wb_dat_now;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_load_ok && beat1_valid_q) begin
      dat_out_q <= beat1_q;
    end else if (answer_dat_now) begin
      dat_out_q <= out_beat(answer_head.trk_id, 1'b0, answer_head.line_data, epoch_i);
      beat1_q   <= out_beat(answer_head.trk_id, 1'b1, answer_head.line_data, epoch_i);
    end else if (wb_dat_now) begin
      dat_out_q <= out_beat(wb_data_i.trk_id, 1'b0, wb_data_i.line_data, epoch_i);
      beat1_q   <= out_beat(wb_data_i.trk_id, 1'b1, wb_data_i.line_data, epoch_i);
    end
  end

  assign dat_out_valid_o = dat_out_valid_q;
  assign dat_out_o = dat_out_q;

  // Retire the answer at the head once its response and data are loaded
  assign head_pop = answer_valid && (head_rsp_done_q || answer_rsp_now)
      && (!answer_head.with_data || head_data_done_q || answer_dat_now) && !abort_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_rsp_done_q  <= 1'b0;
      head_data_done_q <= 1'b0;
    end else if (head_pop || abort_o) begin
      head_rsp_done_q  <= 1'b0;
      head_data_done_q <= 1'b0;
    end else begin
      if (answer_rsp_now) head_rsp_done_q <= 1'b1;
      if (answer_dat_now) head_data_done_q <= 1'b1;
    end
  end

  // Inbound responses, registered toward both tables
  // Only completions and data requests are for the tables; the rest are logged here.
  logic rsp_for_tables;
  logic rsp_unexpected;
  logic tbl_rsp_valid_q;
  cha_rsp_t tbl_rsp_q;

  assign rsp_in_ready_o = port_open;
  assign rsp_for_tables = (rsp_in_i.opcode == RSP_COMP) || (rsp_in_i.opcode == RSP_COMP_DATAREQ);
  assign rsp_unexpected = rsp_in_valid_i && rsp_in_ready_o && !rsp_for_tables;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid_q <= 1'b0;
    end else begin
      tbl_rsp_valid_q <= rsp_in_valid_i && rsp_in_ready_o && rsp_for_tables && !abort_o;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_in_valid_i) tbl_rsp_q <= rsp_in_i;
  end

  assign tbl_rsp_valid_o = tbl_rsp_valid_q;
  assign tbl_rsp_o = tbl_rsp_q;

  // Inbound data toward the miss table
  // Data beats for a writeback transaction are never sent by a home and are dropped. An abort
  // empties the FIFO, because its beats belong to entries the abort ends.
  logic dat_push_ready;
  logic dat_for_wb;
  logic dat_unexpected;
  // verilator lint_off UNUSEDSIGNAL
  logic [DATA_COUNT_W-1:0] dat_count;
  // verilator lint_on UNUSEDSIGNAL

  assign dat_for_wb = dat_in_i.txn_id[RC_TXN_TABLE_BIT];
  assign dat_unexpected = dat_in_valid_i && dat_in_ready_o && dat_for_wb;
  assign dat_in_ready_o = port_open && dat_push_ready;

  cha_fifo #(
      .T    (cha_dat_t),
      .DEPTH(DATA_FIFO_DEPTH)
  ) u_dat_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (abort_o),
      .push_valid_i(dat_in_valid_i && port_open && !dat_for_wb),
      .push_ready_o(dat_push_ready),
      .push_data_i (dat_in_i),
      .pop_valid_o (miss_dat_valid_o),
      .pop_ready_i (miss_dat_ready_i),
      .pop_data_o  (miss_dat_o),
      .count_o     (dat_count)
  );

  // Error records, one held per source and sent one a cycle
  // A second record of a source that still holds one is lost and reported as such.
  logic [ERR_SOURCES-1:0] err_new;
  cha_rc_err_rec_t [ERR_SOURCES-1:0] err_new_rec;
  logic [ERR_SOURCES-1:0] err_hold_q;
  cha_rc_err_rec_t [ERR_SOURCES-1:0] err_hold_rec_q;
  logic [ERR_SOURCES-1:0] err_send;
  logic err_lost_q;

  // Log an abort only when it ends at least one entry of the home
  assign err_new[ERR_ABORT] = abort_o && tbl_busy_i;
  assign err_new_rec[ERR_ABORT] = '{
          code: RC_ERR_ABORT,
          home: cha_rc_home_t'(HOME),
          line: '0,
          id: '0
      };
  assign err_new[ERR_RECALL] = snp_unexpected;
  assign err_new_rec[ERR_RECALL] = '{
          code: RC_ERR_UNEXP_RECALL,
          home: cha_rc_home_t'(HOME),
          line: snp_line,
          id: snp_i.trk_id
      };
  assign err_new[ERR_RSP] = rsp_unexpected;
  assign err_new_rec[ERR_RSP] = '{
          code: RC_ERR_UNEXP_RSP,
          home: cha_rc_home_t'(HOME),
          line: '0,
          id: rsp_in_i.txn_id
      };
  assign err_new[ERR_DATA] = dat_unexpected;
  assign err_new_rec[ERR_DATA] = '{
          code: RC_ERR_UNEXP_DATA,
          home: cha_rc_home_t'(HOME),
          line: '0,
          id: dat_in_i.txn_id
      };

  // Send the lowest held source
  assign err_send = err_hold_q & ~(err_hold_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_hold_q <= '0;
      err_hold_rec_q <= '0;
      err_lost_q <= 1'b0;
    end else begin
      err_lost_q <= (err_new & err_hold_q & ~err_send) != '0;
      for (int unsigned s = 0; s < ERR_SOURCES; s++) begin
        if (err_new[s] && !(err_hold_q[s] && !err_send[s])) begin
          err_hold_q[s] <= 1'b1;
          err_hold_rec_q[s] <= err_new_rec[s];
        end else if (err_send[s]) begin
          err_hold_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    err_rec_o = '0;
    for (int unsigned s = 0; s < ERR_SOURCES; s++) begin
      if (err_send[s]) err_rec_o = err_hold_rec_q[s];
    end
  end

  assign err_valid_o = (err_hold_q != '0);
  assign err_lost_o  = err_lost_q;

endmodule
