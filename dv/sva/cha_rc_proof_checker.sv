// Proof properties of cha_rc_top

module cha_rc_proof_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    // Cycles from taking a recall to presenting its answer, for a recall taken alone and not
    // counting the cycles in which its home holds a presented response
    parameter int unsigned RECALL_BOUND = 12
) (
    input logic clk,
    input logic rst_n,
    input logic fab_clk,
    input logic fab_rst_n,

    // Accelerator port
    input logic            acc_req_valid_i,
    input logic            acc_req_ready_o,
    input cha_rc_acc_req_t acc_req_i,
    input logic            acc_rsp_valid_o,
    input logic            acc_rsp_ready_i,
    input cha_rc_acc_rsp_t acc_rsp_o,

    // Home ports
    input logic     [RC_HOMES-1:0]              home_req_valid_o,
    input cha_req_t [RC_HOMES-1:0]              home_req_o,
    input logic     [RC_HOMES-1:0]              home_credit_i,
    input logic     [RC_HOMES-1:0][EPOCH_W-1:0] home_epoch_i,
    input logic     [RC_HOMES-1:0]              home_snp_valid_i,
    input logic     [RC_HOMES-1:0]              home_snp_ready_o,
    input cha_snp_t [RC_HOMES-1:0]              home_snp_i,
    input logic     [RC_HOMES-1:0]              home_rsp_in_valid_i,
    input logic     [RC_HOMES-1:0]              home_rsp_in_ready_o,
    input cha_rsp_t [RC_HOMES-1:0]              home_rsp_in_i,
    input logic     [RC_HOMES-1:0]              home_rsp_out_valid_o,
    input logic     [RC_HOMES-1:0]              home_rsp_out_ready_i,
    input cha_rsp_t [RC_HOMES-1:0]              home_rsp_out_o,
    input logic     [RC_HOMES-1:0]              home_dat_in_valid_i,
    input logic     [RC_HOMES-1:0]              home_dat_in_ready_o,
    input cha_dat_t [RC_HOMES-1:0]              home_dat_in_i,
    input logic     [RC_HOMES-1:0]              home_dat_out_valid_o,
    input logic     [RC_HOMES-1:0]              home_dat_out_ready_i,
    input cha_dat_t [RC_HOMES-1:0]              home_dat_out_o,

    // APB4, for the abort command
    input logic                    apb_psel_i,
    input logic                    apb_penable_i,
    input logic                    apb_pwrite_i,
    input logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input logic [APB_DATA_W/8-1:0] apb_pstrb_i,

    // The pipeline's recall answer, which ends the cache's hold on the line
    input logic                  pipe_home_answer_valid,
    input cha_rc_recall_answer_t pipe_home_answer
);

  localparam int unsigned CREDIT_COUNT_W = 8;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned RECALL_SLOTS = 2 * RC_RECALL_DEPTH + 2;
  localparam int unsigned HELD_SLOTS = RC_SETS * RC_WAYS / RC_HOMES + RC_WB;
  // Cycles after an abort in which a message already presented may still complete
  localparam int unsigned ABORT_GRACE = 4;

  // Tags in the cache, on the fabric clock
  // A core reset loses every request in flight as a fabric reset does.
  logic fab_side_rst_n;
  logic [RC_TAGS-1:0] tag_open_q;
  logic [RC_TAGS-1:0] tag_store_q;

  assign fab_side_rst_n = rst_n && fab_rst_n;

  always_ff @(posedge fab_clk or negedge fab_side_rst_n) begin
    if (!fab_side_rst_n) begin
      tag_open_q  <= '0;
      tag_store_q <= '0;
    end else begin
      if (acc_rsp_valid_o && acc_rsp_ready_i) tag_open_q[acc_rsp_o.tag] <= 1'b0;
      if (acc_req_valid_i && acc_req_ready_o) begin
        tag_open_q[acc_req_i.tag]  <= 1'b1;
        tag_store_q[acc_req_i.tag] <= acc_req_i.opcode == ACC_STORE;
      end
    end
  end

  // Every accelerator request answered once, with its own opcode
  a_response_once :
  assert property (@(posedge fab_clk) disable iff (!fab_rst_n)
                   acc_rsp_valid_o && acc_rsp_ready_i |-> tag_open_q[acc_rsp_o.tag]
                   && acc_rsp_o.opcode == (tag_store_q[acc_rsp_o.tag] ? ACC_STORE : ACC_LOAD))
  else $error("response for tag %0d, which has no request open or another opcode", acc_rsp_o.tag);

  // Abort command by register, per home
  logic [RC_HOMES-1:0] abort_command;

  always_comb begin
    abort_command = '0;
    if (apb_psel_i && apb_penable_i && apb_pwrite_i && apb_paddr_i == RC_REG_HOME_CMD
        && apb_pstrb_i[0])
      abort_command = apb_pwdata_i[RC_HOMES-1:0];
  end

  // Recalls open and taken, per home
  // The homes share the pipeline, so a recall counts as alone only when no recall of any home
  // is open and no other home takes one in the same cycle.
  logic [RC_HOMES-1:0] recall_open_home;
  logic [RC_HOMES-1:0] recall_take_home;

  for (genvar h = 0; h < RC_HOMES; h++) begin : g_home
    logic [EPOCH_W-1:0] epoch_q;
    logic epoch_changed;
    logic abort_now;
    logic [2:0] abort_age_q;
    logic abort_recent;
    logic [CREDIT_COUNT_W-1:0] credits_q;
    logic [CREDIT_COUNT_W-1:0] credits_now;
    cha_line_t req_line;
    logic req_read_own;

    assign epoch_changed = home_epoch_i[h] != epoch_q;
    assign abort_now = epoch_changed || abort_command[h];
    assign abort_recent = abort_now || abort_age_q != '0;
    assign credits_now = epoch_changed ? '0 : credits_q;
    assign req_line = rc_addr_line(home_req_o[h].addr);
    assign req_read_own = home_req_valid_o[h] && home_req_o[h].opcode == OP_READ_OWN;

    // Credit count by the home's region rules
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q <= '0;
        credits_q <= '0;
        abort_age_q <= '0;
      end else begin
        epoch_q <= home_epoch_i[h];
        credits_q <= credits_now + CREDIT_COUNT_W'(home_credit_i[h])
            - CREDIT_COUNT_W'(home_req_valid_o[h] && credits_now != 0);
        if (abort_now) abort_age_q <= 3'(ABORT_GRACE);
        else if (abort_age_q != '0) abort_age_q <= abort_age_q - 1'b1;
      end
    end

    // No request without a credit
    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n) home_req_valid_o[h] |-> credits_now != 0)
    else $error("home %0d: request without a credit", h);

    // Read-owns by miss entry, writebacks and evicts by writeback entry
    logic [RC_MISS-1:0] read_open_q;
    cha_line_t read_line_q[RC_MISS];
    logic [BEATS-1:0] read_beats_q[RC_MISS];
    logic [RC_WB-1:0] leave_open_q;
    logic [RC_WB-1:0] leave_data_q;
    cha_line_t leave_line_q[RC_WB];
    logic [TXN_ID_W-1:0] leave_trk_q[RC_WB];
    logic [BEATS-1:0] leave_beats_q[RC_WB];
    // Lines granted and not since recalled or sent away
    logic [HELD_SLOTS-1:0] held_valid_q;
    cha_line_t held_line_q[HELD_SLOTS];
    // Recalls taken: answer presented and taken, data beats, cycles since taken
    logic [RECALL_SLOTS-1:0] recall_open_q;
    logic [RECALL_SLOTS-1:0] recall_alone_q;
    logic [RECALL_SLOTS-1:0] recall_presented_q;
    logic [RECALL_SLOTS-1:0] recall_answered_q;
    logic [RECALL_SLOTS-1:0] recall_data_q;
    logic [RECALL_SLOTS-1:0] recall_served_q;
    logic [BEATS-1:0] recall_beats_q[RECALL_SLOTS];
    logic [TXN_ID_W-1:0] recall_trk_q[RECALL_SLOTS];
    cha_line_t recall_line_q[RECALL_SLOTS];
    logic [AGE_W-1:0] recall_age_q[RECALL_SLOTS];

    // Port events of this cycle
    logic snp_take;
    logic rsp_in_take;
    logic dat_in_take;
    logic rsp_out_take;
    logic dat_out_take;
    logic answer_shown;
    logic answer_take;
    logic rsp_out_held;
    cha_rsp_t rsp_out;
    cha_dat_t dat_out;
    cha_rsp_t rsp_in;
    cha_dat_t dat_in;

    assign snp_take = home_snp_valid_i[h] && home_snp_ready_o[h];
    assign rsp_in_take = home_rsp_in_valid_i[h] && home_rsp_in_ready_o[h];
    assign dat_in_take = home_dat_in_valid_i[h] && home_dat_in_ready_o[h];
    assign rsp_out_take = home_rsp_out_valid_o[h] && home_rsp_out_ready_i[h];
    assign dat_out_take = home_dat_out_valid_o[h] && home_dat_out_ready_i[h];
    assign rsp_out = home_rsp_out_o[h];
    assign dat_out = home_dat_out_o[h];
    assign rsp_in = home_rsp_in_i[h];
    assign dat_in = home_dat_in_i[h];
    assign answer_shown = home_rsp_out_valid_o[h]
        && (rsp_out.opcode == RSP_SNP_ACK || rsp_out.opcode == RSP_SNP_ACK_DATA);
    assign answer_take = answer_shown && home_rsp_out_ready_i[h];
    assign rsp_out_held = home_rsp_out_valid_o[h] && !home_rsp_out_ready_i[h];

    // Lookups
    logic answer_match;
    int unsigned answer_slot;
    logic beat_match;
    int unsigned beat_slot;
    logic leave_beat_match;
    int unsigned leave_beat_slot;
    logic pipe_match;
    int unsigned pipe_slot;
    logic recall_free;
    int unsigned recall_free_slot;
    logic recall_alone_now;
    logic held_hit;
    logic held_free;
    int unsigned held_free_slot;
    logic read_hit;
    logic leave_hit;
    logic recall_late;
    logic beat_ok;

    always_comb begin
      answer_match = 1'b0;
      answer_slot = 0;
      beat_match = 1'b0;
      beat_slot = 0;
      pipe_match = 1'b0;
      pipe_slot = 0;
      recall_free = 1'b0;
      recall_free_slot = 0;
      recall_late = 1'b0;
      for (int r = 0; r < RECALL_SLOTS; r++) begin
        if (recall_open_q[r] && !recall_answered_q[r] && recall_trk_q[r] == rsp_out.trk_id) begin
          answer_match = 1'b1;
          answer_slot  = r;
        end
        if (recall_open_q[r] && recall_trk_q[r] == dat_out.trk_id && !recall_beats_q[r][dat_out.beat]
            && !(recall_answered_q[r] && !recall_data_q[r])) begin
          beat_match = 1'b1;
          beat_slot  = r;
        end
        if (recall_open_q[r] && !recall_served_q[r] && recall_trk_q[r] == pipe_home_answer.trk_id) begin
          pipe_match = 1'b1;
          pipe_slot  = r;
        end
        if (!recall_open_q[r]) begin
          recall_free = 1'b1;
          recall_free_slot = r;
        end
        if (recall_open_q[r] && recall_alone_q[r] && !recall_presented_q[r]
            && recall_age_q[r] >= AGE_W'(RECALL_BOUND)
            && !(answer_shown && rsp_out.trk_id == recall_trk_q[r]))
          recall_late = 1'b1;
      end

      leave_beat_match = 1'b0;
      leave_beat_slot = 0;
      leave_hit = 1'b0;
      for (int w = 0; w < RC_WB; w++) begin
        if (leave_open_q[w] && leave_data_q[w] && leave_trk_q[w] == dat_out.trk_id
            && !leave_beats_q[w][dat_out.beat]) begin
          leave_beat_match = 1'b1;
          leave_beat_slot  = w;
        end
        if (leave_open_q[w] && leave_line_q[w] == req_line) leave_hit = 1'b1;
      end
      read_hit = 1'b0;
      for (int m = 0; m < RC_MISS; m++) begin
        if (read_open_q[m] && read_line_q[m] == req_line) read_hit = 1'b1;
      end
      held_hit = 1'b0;
      held_free = 1'b0;
      held_free_slot = 0;
      for (int s = 0; s < HELD_SLOTS; s++) begin
        if (held_valid_q[s] && held_line_q[s] == req_line) held_hit = 1'b1;
        if (!held_valid_q[s] && !held_free) begin
          held_free = 1'b1;
          held_free_slot = s;
        end
      end

      beat_ok = !dat_out_take || beat_match || leave_beat_match;
    end

    assign recall_open_home[h] = recall_open_q != '0;
    assign recall_take_home[h] = snp_take;
    assign recall_alone_now = recall_open_home == '0
        && (recall_take_home & ~(RC_HOMES'(1) << h)) == '0;

    // Bookkeeping, cleared by an abort
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_open_q <= '0;
        leave_open_q <= '0;
        leave_data_q <= '0;
        held_valid_q <= '0;
        recall_open_q <= '0;
        recall_alone_q <= '0;
        recall_presented_q <= '0;
        recall_answered_q <= '0;
        recall_data_q <= '0;
        recall_served_q <= '0;
      end else if (abort_now) begin
        read_open_q   <= '0;
        leave_open_q  <= '0;
        leave_data_q  <= '0;
        held_valid_q  <= '0;
        recall_open_q <= '0;
      end else begin
        // Requests of the cache
        if (home_req_valid_o[h]) begin
          if (home_req_o[h].opcode == OP_READ_OWN) begin
            read_open_q[home_req_o[h].txn_id[RC_MISS_W-1:0]]  <= 1'b1;
            read_line_q[home_req_o[h].txn_id[RC_MISS_W-1:0]]  <= req_line;
            read_beats_q[home_req_o[h].txn_id[RC_MISS_W-1:0]] <= '0;
          end else begin
            leave_open_q[home_req_o[h].txn_id[RC_WB_W-1:0]]  <= 1'b1;
            leave_data_q[home_req_o[h].txn_id[RC_WB_W-1:0]]  <= 1'b0;
            leave_line_q[home_req_o[h].txn_id[RC_WB_W-1:0]]  <= req_line;
            leave_beats_q[home_req_o[h].txn_id[RC_WB_W-1:0]] <= '0;
            for (int s = 0; s < HELD_SLOTS; s++) begin
              if (held_valid_q[s] && held_line_q[s] == req_line) held_valid_q[s] <= 1'b0;
            end
          end
        end

        // Grants: the line is held once both beats are in without an error
        if (dat_in_take && !dat_in.txn_id[RC_TXN_TABLE_BIT]
            && read_open_q[dat_in.txn_id[RC_MISS_W-1:0]]) begin
          read_beats_q[dat_in.txn_id[RC_MISS_W-1:0]][dat_in.beat] <= 1'b1;
          if (read_beats_q[dat_in.txn_id[RC_MISS_W-1:0]] != '0) begin
            read_open_q[dat_in.txn_id[RC_MISS_W-1:0]] <= 1'b0;
            if (!dat_in.error && held_free) begin
              held_valid_q[held_free_slot] <= 1'b1;
              held_line_q[held_free_slot]  <= read_line_q[dat_in.txn_id[RC_MISS_W-1:0]];
            end
          end
        end

        // Completions of writebacks and evicts
        if (rsp_in_take && rsp_in.txn_id[RC_TXN_TABLE_BIT]
            && leave_open_q[rsp_in.txn_id[RC_WB_W-1:0]]) begin
          if (rsp_in.opcode == RSP_COMP_DATAREQ && !rsp_in.error) begin
            leave_data_q[rsp_in.txn_id[RC_WB_W-1:0]] <= 1'b1;
            leave_trk_q[rsp_in.txn_id[RC_WB_W-1:0]]  <= rsp_in.trk_id;
          end else begin
            leave_open_q[rsp_in.txn_id[RC_WB_W-1:0]] <= 1'b0;
          end
        end

        // Recalls taken; the age stops while the home holds a response that the answer must follow
        for (int r = 0; r < RECALL_SLOTS; r++) begin
          if (recall_open_q[r] && recall_age_q[r] != '1 && !rsp_out_held)
            recall_age_q[r] <= recall_age_q[r] + 1'b1;
        end
        if (snp_take && recall_free) begin
          recall_open_q[recall_free_slot] <= 1'b1;
          recall_alone_q[recall_free_slot] <= recall_alone_now;
          recall_presented_q[recall_free_slot] <= 1'b0;
          recall_served_q[recall_free_slot] <= 1'b0;
          recall_trk_q[recall_free_slot] <= home_snp_i[h].trk_id;
          recall_line_q[recall_free_slot] <= rc_addr_line(home_snp_i[h].addr);
          recall_age_q[recall_free_slot] <= AGE_W'(!rsp_out_held);
        end

        // The pipeline's answer ends the hold
        if (pipe_home_answer_valid && pipe_home_answer.home == RC_HOME_W'(h) && pipe_match) begin
          recall_served_q[pipe_slot] <= 1'b1;
          for (int s = 0; s < HELD_SLOTS; s++) begin
            if (held_valid_q[s] && held_line_q[s] == recall_line_q[pipe_slot])
              held_valid_q[s] <= 1'b0;
          end
        end

        // Answers and data beats at the port; a recall ends with its answer and any data
        if (answer_shown && answer_match) recall_presented_q[answer_slot] <= 1'b1;
        for (int r = 0; r < RECALL_SLOTS; r++) begin
          automatic logic answered = recall_answered_q[r];
          automatic logic with_data = recall_data_q[r];
          automatic logic [BEATS-1:0] beats = recall_beats_q[r];
          if (!recall_open_q[r]) {answered, with_data, beats} = '0;
          if (answer_take && answer_match && answer_slot == r) begin
            answered  = 1'b1;
            with_data = rsp_out.opcode == RSP_SNP_ACK_DATA;
          end
          if (dat_out_take && beat_match && beat_slot == r) beats[dat_out.beat] = 1'b1;
          recall_answered_q[r] <= answered;
          recall_data_q[r] <= with_data;
          recall_beats_q[r] <= beats;
          if (recall_open_q[r] && answered && (!with_data || beats == '1)) recall_open_q[r] <= 1'b0;
        end

        // Data beats of writebacks
        if (dat_out_take && !beat_match && leave_beat_match) begin
          leave_beats_q[leave_beat_slot][dat_out.beat] <= 1'b1;
          if (leave_beats_q[leave_beat_slot] != '0) leave_open_q[leave_beat_slot] <= 1'b0;
        end
      end
    end

    // Every recall answered once, with its data, within the bound when it was taken alone
    a_recall_once :
    assert property (@(posedge clk) disable iff (!rst_n || abort_recent)
                     answer_take |-> answer_match
                     && !(rsp_out.opcode == RSP_SNP_ACK && recall_beats_q[answer_slot] != '0))
    else
      $error(
          "home %0d: recall answer for tracker %0d, which has no recall waiting", h, rsp_out.trk_id
      );

    a_recall_data_once :
    assert property (@(posedge clk) disable iff (!rst_n || abort_recent) beat_ok)
    else
      $error(
          "home %0d: data beat %0d for tracker %0d, which asked for none",
          h,
          dat_out.beat,
          dat_out.trk_id
      );

    a_recall_bound :
    assert property (@(posedge clk) disable iff (!rst_n || abort_recent) !recall_late)
    else $error("home %0d: recall not answered within %0d cycles", h, RECALL_BOUND);

    // No read-own for a line held, being read or with a writeback or evict open
    a_read_own :
    assert property (@(posedge clk) disable iff (!rst_n || abort_recent)
                     req_read_own |-> !held_hit && !read_hit && !leave_hit)
    else
      $error(
          "home %0d: read-own of line 0x%0h (held %0b, read %0b, leaving %0b)",
          h,
          req_line,
          held_hit,
          read_hit,
          leave_hit
      );

    a_held_room :
    assert property (@(posedge clk) disable iff (!rst_n || abort_recent) dat_in_take |-> held_free)
    else $error("home %0d: more lines held than the cache and its writeback table hold", h);
  end

endmodule

bind cha_rc_top cha_rc_proof_checker u_cha_rc_proof_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fab_clk               (fab_clk),
    .fab_rst_n             (fab_rst_n),
    .acc_req_valid_i       (acc_req_valid_i),
    .acc_req_ready_o       (acc_req_ready_o),
    .acc_req_i             (acc_req_i),
    .acc_rsp_valid_o       (acc_rsp_valid_o),
    .acc_rsp_ready_i       (acc_rsp_ready_i),
    .acc_rsp_o             (acc_rsp_o),
    .home_req_valid_o      (home_req_valid_o),
    .home_req_o            (home_req_o),
    .home_credit_i         (home_credit_i),
    .home_epoch_i          (home_epoch_i),
    .home_snp_valid_i      (home_snp_valid_i),
    .home_snp_ready_o      (home_snp_ready_o),
    .home_snp_i            (home_snp_i),
    .home_rsp_in_valid_i   (home_rsp_in_valid_i),
    .home_rsp_in_ready_o   (home_rsp_in_ready_o),
    .home_rsp_in_i         (home_rsp_in_i),
    .home_rsp_out_valid_o  (home_rsp_out_valid_o),
    .home_rsp_out_ready_i  (home_rsp_out_ready_i),
    .home_rsp_out_o        (home_rsp_out_o),
    .home_dat_in_valid_i   (home_dat_in_valid_i),
    .home_dat_in_ready_o   (home_dat_in_ready_o),
    .home_dat_in_i         (home_dat_in_i),
    .home_dat_out_valid_o  (home_dat_out_valid_o),
    .home_dat_out_ready_i  (home_dat_out_ready_i),
    .home_dat_out_o        (home_dat_out_o),
    .apb_psel_i            (apb_psel_i),
    .apb_penable_i         (apb_penable_i),
    .apb_pwrite_i          (apb_pwrite_i),
    .apb_paddr_i           (apb_paddr_i),
    .apb_pwdata_i          (apb_pwdata_i),
    .apb_pstrb_i           (apb_pstrb_i),
    .pipe_home_answer_valid(pipe_home_answer_valid),
    .pipe_home_answer      (pipe_home_answer)
);
