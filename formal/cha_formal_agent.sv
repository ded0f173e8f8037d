// Formal requester model

module cha_formal_agent
  import cha_pkg::*;
  import cha_formal_pkg::*;
#(
    parameter bit IS_HOST = 1'b1,
    // Force a stalled channel ready after FAIR_STALL cycles
    parameter bit FAIR = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input cha_agent_choice_t choice_i,
    input logic              requests_enabled_i,
    input logic              stores_enabled_i,
    // The region is failed or isolated, so the home ignores it
    input logic              gone_i,
    input cha_epoch_t        epoch_i,
    input logic              credit_i,

    // Requests
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output cha_req_t req_o,

    // Snoops and recalls
    input  logic     snp_valid_i,
    output logic     snp_ready_o,
    input  cha_snp_t snp_i,

    // Requester to home
    output logic     rsp_in_valid_o,
    input  logic     rsp_in_ready_i,
    output cha_rsp_t rsp_in_o,
    output logic     dat_in_valid_o,
    input  logic     dat_in_ready_i,
    output cha_dat_t dat_in_o,

    // Home to requester
    input  logic     rsp_out_valid_i,
    output logic     rsp_out_ready_o,
    input  cha_rsp_t rsp_out_i,
    input  logic     dat_out_valid_i,
    output logic     dat_out_ready_o,
    input  cha_dat_t dat_out_i,

    // Observed state for the properties
    output cha_line_state_e [NUM_LINES-1:0] line_state_o,
    output logic            [NUM_LINES-1:0] grant_o,
    output logic            [NUM_LINES-1:0] open_o,
    output logic                            wrong_answer_o,
    output logic                            idle_o
);

  localparam logic [BE_W-1:0] PARTIAL_BYTES = BE_W'(32'h00ff_f00f);

  cha_line_state_e [NUM_LINES-1:0] state_q;
  logic [NUM_LINES-1:0] open_q;
  cha_opcode_e open_op_q[NUM_LINES];

  // Pending request (host) and credits (region)
  logic req_pending_q;
  cha_req_t req_q;
  logic [CREDIT_W:0] credit_count_q;
  cha_epoch_t epoch_q;

  // Outbound response and data beats
  logic rsp_pending_q;
  cha_rsp_t rsp_q;
  logic [BEATS-1:0] beats_left_q;
  logic first_beat_q;
  logic [TXN_ID_W-1:0] dat_trk_q;
  logic [BE_W-1:0] dat_byte_en_q;
  logic release_q;
  logic release_line_q;

  // Inbound data in progress
  logic beat0_taken_q;

  // Hang: once the region stops, it finishes only the transfers already offered
  logic hung_q;
  logic frozen;
  logic rsp_hold_q;
  logic dat_hold_q;

  // Fair readiness
  logic [1:0] snp_stall_q;
  logic [1:0] rsp_stall_q;
  logic [1:0] dat_stall_q;

  logic outbox_free;
  logic snp_fire;
  logic rsp_fire;
  logic dat_fire;
  logic req_fire;
  logic issue;
  cha_opcode_e issue_op;
  logic snp_line;
  logic snp_known;
  logic rsp_line;
  logic rsp_known;
  logic dat_line;
  logic dat_known;
  logic current_beat;
  logic store;

  assign outbox_free = !rsp_pending_q && beats_left_q == '0 && !release_q;
  assign frozen = hung_q || choice_i.hang || gone_i;

  // Choose a legal request for the line's state
  always_comb begin
    issue_op = OP_NONE;
    if (IS_HOST) begin
      case (state_q[choice_i.req_line])
        LINE_INVALID: issue_op = choice_i.req_kind ? OP_READ_UNIQUE : OP_READ_SHARED;
        LINE_SHARED: issue_op = choice_i.req_kind ? OP_EVICT : OP_CLEAN_UNIQUE;
        LINE_EXCLUSIVE: issue_op = OP_EVICT;
        default: issue_op = OP_WRITEBACK;
      endcase
    end else if (choice_i.req_kind) begin
      issue_op = OP_WRITE_PARTIAL;
    end else begin
      case (state_q[choice_i.req_line])
        LINE_INVALID: issue_op = OP_READ_OWN;
        LINE_EXCLUSIVE: issue_op = OP_EVICT;
        default: issue_op = OP_WRITEBACK;
      endcase
    end
  end

  assign issue = choice_i.req_go && requests_enabled_i && !frozen && !open_q[choice_i.req_line]
                 && (IS_HOST ? !req_pending_q
                             : credit_count_q != '0 && epoch_i == epoch_q);

  // Stores go only to a line with no request in flight
  assign store = choice_i.store_go && stores_enabled_i && !frozen && state_q[choice_i.store_line] == LINE_EXCLUSIVE
                 && !open_q[choice_i.store_line]
                 && !(req_pending_q && req_q.txn_id[0] == choice_i.store_line)
                 && !(issue && choice_i.req_line == choice_i.store_line)
                 && !(release_q && release_line_q == choice_i.store_line);

  // Request channel
  always_comb begin
    if (IS_HOST) begin
      req_valid_o = req_pending_q;
      req_o = req_q;
    end else begin
      req_valid_o  = issue;
      req_o.opcode = issue_op;
      req_o.txn_id = TXN_ID_W'(choice_i.req_line);
      req_o.addr   = choice_i.req_line ? LINE1_ADDR : LINE0_ADDR;
      req_o.epoch  = epoch_i;
    end
  end

  assign req_fire = IS_HOST ? req_pending_q && req_ready_i : issue;

  // Readiness toward the home: one inbound message a cycle, data first, then responses
  assign dat_out_ready_o = (choice_i.dat_ready || FAIR && dat_stall_q == 2'(FAIR_STALL))
                           && !frozen && !rsp_pending_q && !release_q;
  assign rsp_out_ready_o = (choice_i.rsp_ready || FAIR && rsp_stall_q == 2'(FAIR_STALL))
                           && !frozen && outbox_free && !(dat_out_valid_i && dat_out_ready_o);
  assign snp_ready_o = (choice_i.snp_ready || FAIR && snp_stall_q == 2'(FAIR_STALL))
                       && !frozen && outbox_free
                       && !beat0_taken_q && !(dat_out_valid_i && dat_out_ready_o)
                       && !(rsp_out_valid_i && rsp_out_ready_o);

  assign snp_fire = snp_valid_i && snp_ready_o;
  assign rsp_fire = rsp_out_valid_i && rsp_out_ready_o;
  assign dat_fire = dat_out_valid_i && dat_out_ready_o;

  // Decode which line a message names
  assign snp_known = snp_i.addr == LINE0_ADDR || snp_i.addr == LINE1_ADDR;
  assign snp_line = snp_i.addr == LINE1_ADDR;
  assign rsp_line = rsp_out_i.txn_id[0];
  assign rsp_known = rsp_out_i.txn_id[TXN_ID_W-1:1] == '0 && open_q[rsp_line];
  assign dat_line = dat_out_i.txn_id[0];
  assign dat_known = dat_out_i.txn_id[TXN_ID_W-1:1] == '0 && open_q[dat_line];

  // Outbound messages
  assign current_beat = beats_left_q[first_beat_q] ? first_beat_q : !first_beat_q;

  always_comb begin
    rsp_in_valid_o = rsp_pending_q && (!frozen || rsp_hold_q);
    rsp_in_o = rsp_q;
    rsp_in_o.epoch = IS_HOST ? '0 : epoch_i;
    dat_in_valid_o = beats_left_q != '0 && (!frozen || dat_hold_q);
    dat_in_o = '0;
    dat_in_o.trk_id = dat_trk_q;
    dat_in_o.beat = current_beat;
    dat_in_o.epoch = IS_HOST ? '0 : epoch_i;
    dat_in_o.byte_en = dat_byte_en_q;
  end

  // Hang and offered transfers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hung_q <= 1'b0;
      rsp_hold_q <= 1'b0;
      dat_hold_q <= 1'b0;
    end else begin
      if (choice_i.hang) hung_q <= 1'b1;
      rsp_hold_q <= rsp_in_valid_o && !rsp_in_ready_i;
      dat_hold_q <= dat_in_valid_o && !dat_in_ready_i;
    end
  end

  // Fair stall counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_stall_q <= '0;
      rsp_stall_q <= '0;
      dat_stall_q <= '0;
    end else begin
      snp_stall_q <= (snp_valid_i && !snp_ready_o && snp_stall_q != 2'(FAIR_STALL))
                     ? snp_stall_q + 1'b1 : '0;
      rsp_stall_q <= (rsp_out_valid_i && !rsp_out_ready_o && rsp_stall_q != 2'(FAIR_STALL))
                     ? rsp_stall_q + 1'b1 : '0;
      dat_stall_q <= (dat_out_valid_i && !dat_out_ready_o && dat_stall_q != 2'(FAIR_STALL))
                     ? dat_stall_q + 1'b1 : '0;
    end
  end

  // Requester state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {NUM_LINES{LINE_INVALID}};
      open_q  <= '0;
      for (int l = 0; l < NUM_LINES; l++) open_op_q[l] <= OP_NONE;
      req_pending_q <= 1'b0;
      req_q <= '0;
      credit_count_q <= '0;
      epoch_q <= '0;
      rsp_pending_q <= 1'b0;
      rsp_q <= '0;
      beats_left_q <= '0;
      first_beat_q <= 1'b0;
      dat_trk_q <= '0;
      dat_byte_en_q <= '0;
      release_q <= 1'b0;
      release_line_q <= 1'b0;
      beat0_taken_q <= 1'b0;
    end else begin
      // Load a host request
      if (IS_HOST && issue) begin
        req_pending_q <= 1'b1;
        req_q.opcode <= issue_op;
        req_q.txn_id <= TXN_ID_W'(choice_i.req_line);
        req_q.addr <= choice_i.req_line ? LINE1_ADDR : LINE0_ADDR;
        req_q.epoch <= '0;
      end else if (req_fire) begin
        req_pending_q <= 1'b0;
      end

      // Open the request; an evict drops the line as it leaves
      if (req_fire) begin
        open_q[req_o.txn_id[0]] <= 1'b1;
        open_op_q[req_o.txn_id[0]] <= req_o.opcode;
        if (req_o.opcode == OP_EVICT) state_q[req_o.txn_id[0]] <= LINE_INVALID;
      end

      // Count credits
      epoch_q <= epoch_i;
      if (!IS_HOST) begin
        if (epoch_i != epoch_q) credit_count_q <= '0;
        else
          credit_count_q <= credit_count_q + (CREDIT_W + 1)'(credit_i) - (CREDIT_W + 1)'(req_fire);
      end

      // Store into an exclusive line
      if (store) state_q[choice_i.store_line] <= LINE_DIRTY;

      // Send the response and the data beats
      if (rsp_in_valid_o && rsp_in_ready_i) rsp_pending_q <= 1'b0;
      if (dat_in_valid_o && dat_in_ready_i) beats_left_q[current_beat] <= 1'b0;

      // Give up the line once the answer and its data have left
      if (release_q && !rsp_pending_q && beats_left_q == '0) begin
        release_q <= 1'b0;
        state_q[release_line_q] <= LINE_INVALID;
      end

      // Snoop or recall: answer, with the data if dirty, then invalidate
      if (snp_fire) begin
        rsp_pending_q <= 1'b1;
        rsp_q <= '0;
        rsp_q.opcode <= state_q[snp_line] == LINE_DIRTY ? RSP_SNP_ACK_DATA : RSP_SNP_ACK;
        rsp_q.trk_id <= snp_i.trk_id;
        if (state_q[snp_line] == LINE_DIRTY) begin
          beats_left_q <= '1;
          first_beat_q <= choice_i.beat_swap;
          dat_trk_q <= snp_i.trk_id;
          dat_byte_en_q <= '1;
        end
        release_q <= 1'b1;
        release_line_q <= snp_line;
      end

      // Completion or data request
      if (rsp_fire && rsp_known) begin
        open_q[rsp_line] <= 1'b0;
        if (rsp_out_i.opcode == RSP_COMP && rsp_out_i.grant == GRANT_UNIQUE) begin
          state_q[rsp_line] <= LINE_EXCLUSIVE;
          rsp_pending_q <= 1'b1;
          rsp_q <= '0;
          rsp_q.opcode <= RSP_ACK;
          rsp_q.trk_id <= rsp_out_i.trk_id;
        end
        if (rsp_out_i.opcode == RSP_COMP_DATAREQ) begin
          beats_left_q <= '1;
          first_beat_q <= choice_i.beat_swap;
          dat_trk_q <= rsp_out_i.trk_id;
          if (open_op_q[rsp_line] == OP_WRITEBACK) begin
            dat_byte_en_q <= '1;
            release_q <= 1'b1;
            release_line_q <= rsp_line;
          end else begin
            dat_byte_en_q <= PARTIAL_BYTES;
          end
        end
      end

      // Read data: the line is held from beat 0, acknowledged after beat 1
      if (dat_fire && dat_known) begin
        if (dat_out_i.beat == '0) begin
          beat0_taken_q <= 1'b1;
          case (dat_out_i.grant)
            GRANT_SHARED: state_q[dat_line] <= LINE_SHARED;
            GRANT_UNIQUE, GRANT_OWNED: state_q[dat_line] <= LINE_EXCLUSIVE;
            default: state_q[dat_line] <= state_q[dat_line];
          endcase
        end else begin
          beat0_taken_q <= 1'b0;
          open_q[dat_line] <= 1'b0;
          rsp_pending_q <= 1'b1;
          rsp_q <= '0;
          rsp_q.opcode <= RSP_ACK;
          rsp_q.trk_id <= dat_out_i.trk_id;
        end
      end
    end
  end

  // Answers that do not fit the open request or the line state
  always_comb begin
    wrong_answer_o = 1'b0;
    if (snp_fire) begin
      if (!snp_known || snp_i.opcode != (IS_HOST ? SNP_INVALIDATE : SNP_RECALL))
        wrong_answer_o = 1'b1;
    end
    if (rsp_fire) begin
      if (!rsp_known || rsp_out_i.error) begin
        wrong_answer_o = 1'b1;
      end else begin
        case (open_op_q[rsp_line])
          // A completion without data needs the host's own copy still in place
          OP_CLEAN_UNIQUE:
          wrong_answer_o = !(IS_HOST && rsp_out_i.opcode == RSP_COMP
                             && rsp_out_i.grant == GRANT_UNIQUE
                             && state_q[rsp_line] == LINE_SHARED);
          // A stale writeback must find the line already given up
          OP_WRITEBACK:
          wrong_answer_o = !(rsp_out_i.opcode == RSP_COMP && rsp_out_i.grant == GRANT_NONE
                             && state_q[rsp_line] == LINE_INVALID
                             || rsp_out_i.opcode == RSP_COMP_DATAREQ
                                && state_q[rsp_line] == LINE_DIRTY);
          OP_EVICT:
          wrong_answer_o = !(rsp_out_i.opcode == RSP_COMP && rsp_out_i.grant == GRANT_NONE);
          // The writer's own dirty copy must have been recalled first
          OP_WRITE_PARTIAL:
          wrong_answer_o = rsp_out_i.opcode != RSP_COMP_DATAREQ
                           || state_q[rsp_line] != LINE_INVALID;
          default: wrong_answer_o = 1'b1;
        endcase
      end
    end
    if (dat_fire) begin
      if (!dat_known || dat_out_i.error || dat_out_i.beat != BEAT_W'(beat0_taken_q)) begin
        wrong_answer_o = 1'b1;
      end else begin
        case (open_op_q[dat_line])
          OP_READ_SHARED: wrong_answer_o = dat_out_i.grant != GRANT_SHARED;
          OP_READ_UNIQUE, OP_CLEAN_UNIQUE: wrong_answer_o = dat_out_i.grant != GRANT_UNIQUE;
          OP_READ_OWN: wrong_answer_o = dat_out_i.grant != GRANT_OWNED;
          default: wrong_answer_o = 1'b1;
        endcase
      end
    end
  end

  // Events and state for the properties
  always_comb begin
    grant_o = '0;
    if (rsp_fire && rsp_known
        && (rsp_out_i.grant != GRANT_NONE || open_op_q[rsp_line] == OP_WRITE_PARTIAL))
      grant_o[rsp_line] = 1'b1;
    if (dat_fire && dat_known && dat_out_i.beat == '0 && dat_out_i.grant != GRANT_NONE)
      grant_o[dat_line] = 1'b1;
  end

  assign line_state_o = state_q;
  assign open_o = open_q;
  assign idle_o = outbox_free && !req_pending_q && open_q == '0 && !beat0_taken_q;

endmodule
