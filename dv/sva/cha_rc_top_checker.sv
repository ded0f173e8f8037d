// Port checker for cha_rc_top

module cha_rc_top_checker
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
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
    input logic [APB_DATA_W/8-1:0] apb_pstrb_i
);

  localparam int unsigned NUM_TXN = 2 ** TXN_ID_W;

  // Failures so far, for the testbench's verdict
  int unsigned failures = 0;

  function automatic void report(string msg);
    failures++;
    $error("%s", msg);
  endfunction
  localparam int unsigned CREDIT_COUNT_W = 8;
  // Cycles after an abort in which a message already presented may still complete
  localparam int unsigned ABORT_GRACE = 4;

  // Payloads without the epoch field, which follows the home's epoch while a message waits
  function automatic logic [$bits(cha_rsp_t)-EPOCH_W-1:0] rsp_body(cha_rsp_t rsp);
    return rsp[$bits(cha_rsp_t)-1:EPOCH_W];
  endfunction

  function automatic logic [$bits(cha_dat_t)-EPOCH_W-1:0] dat_body(cha_dat_t dat);
    return {dat.txn_id, dat.trk_id, dat.beat, dat.grant, dat.error, dat.byte_en, dat.poison, dat.data};
  endfunction

  // Core reset as the fabric side sees it
  // rst_n can fall and rise between two fabric edges, so its level sets these flops. They clear
  // on the second fabric edge after rst_n rises, because the accelerator, reset with the core,
  // may drop its request only at its next fabric edge.
  logic [1:0] core_reset_fab_q;
  logic core_reset_recent;

  always_ff @(posedge fab_clk or negedge rst_n) begin
    if (!rst_n) begin
      core_reset_fab_q <= 2'b11;
    end else begin
      core_reset_fab_q <= {core_reset_fab_q[0], 1'b0};
    end
  end

  assign core_reset_recent = core_reset_fab_q[1];

  // Accelerator port: no transfer in reset, stable requests and responses
  property p_stable_fab(valid, ready, payload);
    @(posedge fab_clk) disable iff (!fab_rst_n)
      valid && !ready |=> core_reset_recent || (valid && $stable(payload));
  endproperty

  a_acc_req_stable :
  assert property (p_stable_fab(acc_req_valid_i, acc_req_ready_o, acc_req_i))
  else report("accelerator request dropped or changed before it was taken");

  a_acc_rsp_stable :
  assert property (p_stable_fab(acc_rsp_valid_o, acc_rsp_ready_i, acc_rsp_o))
  else report("accelerator response dropped or changed before it was taken");

  a_acc_closed_in_reset :
  assert property (@(posedge fab_clk) !fab_rst_n || core_reset_recent
                   |-> !acc_req_ready_o && !acc_rsp_valid_o)
  else report("accelerator port open while the fabric side is in reset");

  a_acc_rsp_known :
  assert property (@(posedge fab_clk) disable iff (!fab_rst_n)
                   acc_rsp_valid_o |-> !$isunknown(acc_rsp_o.tag) && !$isunknown(acc_rsp_o.error))
  else report("accelerator response with an unknown tag or error bit");

  // Abort command by register, per home
  logic [RC_HOMES-1:0] abort_command;

  always_comb begin
    abort_command = '0;
    if (apb_psel_i && apb_penable_i && apb_pwrite_i && apb_paddr_i == RC_REG_HOME_CMD
        && apb_pstrb_i[0])
      abort_command = apb_pwdata_i[RC_HOMES-1:0];
  end

  for (genvar h = 0; h < RC_HOMES; h++) begin : g_home
    logic [EPOCH_W-1:0] epoch_q;
    logic epoch_changed;
    logic abort_now;
    logic [CREDIT_COUNT_W-1:0] credits_q;
    logic [CREDIT_COUNT_W-1:0] credits_now;
    logic [2:0] abort_age_q;
    logic abort_recent;

    assign epoch_changed = home_epoch_i[h] != epoch_q;
    assign abort_now = epoch_changed || abort_command[h];
    assign credits_now = epoch_changed ? '0 : credits_q;
    assign abort_recent = abort_now || abort_age_q != '0;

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

    // Ports closed in reset
    a_closed_in_reset :
    assert property (@(posedge clk) !rst_n |-> !home_req_valid_o[h] && !home_snp_ready_o[h]
                     && !home_rsp_in_ready_o[h] && !home_dat_in_ready_o[h]
                     && !home_rsp_out_valid_o[h] && !home_dat_out_valid_o[h])
    else report($sformatf("home %0d: port open in reset (request valid %0b, ready of recall %0b, completion %0b, data %0b, valid of response %0b, data %0b)",
                h, home_req_valid_o[h], home_snp_ready_o[h], home_rsp_in_ready_o[h],
                home_dat_in_ready_o[h], home_rsp_out_valid_o[h], home_dat_out_valid_o[h]));

    // Requests: a credit, the current epoch, a legal opcode, a line of this home
    a_req_credit :
    assert property (@(posedge clk) disable iff (!rst_n) home_req_valid_o[h] |-> credits_now != 0)
    else report($sformatf("home %0d: request %s without a credit", h, home_req_o[h].opcode.name()));

    a_req_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
                     home_req_valid_o[h] |-> home_req_o[h].epoch == home_epoch_i[h])
    else report($sformatf("home %0d: request with epoch %0d, current %0d", h, home_req_o[h].epoch,
                home_epoch_i[h]));

    a_req_opcode :
    assert property (@(posedge clk) disable iff (!rst_n) home_req_valid_o[h]
                     |-> home_req_o[h].opcode inside {OP_READ_OWN, OP_WRITEBACK, OP_EVICT})
    else report($sformatf("home %0d: request opcode %s", h, home_req_o[h].opcode.name()));

    a_req_home :
    assert property (@(posedge clk) disable iff (!rst_n) home_req_valid_o[h]
                     |-> rc_line_home(rc_addr_line(home_req_o[h].addr)) == RC_HOME_W'(h))
    else report($sformatf("home %0d: request for a line of another home", h));

    a_req_txn_table :
    assert property (@(posedge clk) disable iff (!rst_n) home_req_valid_o[h]
                     |-> home_req_o[h].txn_id[RC_TXN_TABLE_BIT] == (home_req_o[h].opcode != OP_READ_OWN))
    else report($sformatf("home %0d: request txn_id 0x%02h names the wrong table", h, home_req_o[h].txn_id));

    // Responses and data of the cache: the current epoch, txn_id 0, and stable while waiting
    // A message presented before a new epoch is withdrawn only in the cycle after the change, so
    // the home can still take it with the old epoch in the cycle of the change.
    logic [EPOCH_W-1:0] epoch_sent;

    assign epoch_sent = epoch_changed ? epoch_q : home_epoch_i[h];

    a_rsp_out_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) home_rsp_out_valid_o[h] && home_rsp_out_ready_i[h]
                     |-> home_rsp_out_o[h].epoch == epoch_sent && home_rsp_out_o[h].txn_id == '0)
    else
      report($sformatf(
             "home %0d: response with epoch %0d (expected %0d) or txn_id 0x%02h",
             h,
             home_rsp_out_o[h].epoch,
             epoch_sent,
             home_rsp_out_o[h].txn_id
             ));

    a_dat_out_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) home_dat_out_valid_o[h] && home_dat_out_ready_i[h]
                     |-> home_dat_out_o[h].epoch == epoch_sent && home_dat_out_o[h].txn_id == '0)
    else
      report($sformatf(
             "home %0d: data beat with epoch %0d (expected %0d) or txn_id 0x%02h",
             h,
             home_dat_out_o[h].epoch,
             epoch_sent,
             home_dat_out_o[h].txn_id
             ));

    a_rsp_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     home_rsp_out_valid_o[h] && !home_rsp_out_ready_i[h] && !abort_recent
                     |=> home_rsp_out_valid_o[h] && $stable(rsp_body(home_rsp_out_o[h])))
    else report($sformatf("home %0d: response dropped or changed before it was taken", h));

    a_dat_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     home_dat_out_valid_o[h] && !home_dat_out_ready_i[h] && !abort_recent
                     |=> home_dat_out_valid_o[h] && $stable(dat_body(home_dat_out_o[h])))
    else report($sformatf("home %0d: data beat dropped or changed before it was taken", h));

    // Channels the home drives: a waiting message does not change
    a_snp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     home_snp_valid_i[h] && !home_snp_ready_o[h] |=> !home_snp_valid_i[h]
                     || $stable(home_snp_i[h]))
    else report($sformatf("home %0d: recall changed while waiting", h));

    a_rsp_in_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     home_rsp_in_valid_i[h] && !home_rsp_in_ready_o[h] |=> !home_rsp_in_valid_i[h]
                     || $stable(home_rsp_in_i[h]))
    else report($sformatf("home %0d: completion changed while waiting", h));

    a_dat_in_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     home_dat_in_valid_i[h] && !home_dat_in_ready_o[h] |=> !home_dat_in_valid_i[h]
                     || $stable(home_dat_in_i[h]))
    else report($sformatf("home %0d: grant beat changed while waiting", h));

    // Protocol state of the port as the home sees it
    typedef struct {
      cha_opcode_e opcode;
      cha_line_t line;
      logic [BEATS-1:0] beats;
      logic error;
      logic [TXN_ID_W-1:0] trk;
    } request_t;

    request_t requests[NUM_TXN];
    bit request_open[NUM_TXN];
    bit owned[cha_line_t];
    bit reading[cha_line_t];
    bit leaving[cha_line_t];
    // A read-own may pass the answer of a recall it follows, since the home serves the line in order
    bit recalling[cha_line_t];
    // Grants waiting for the acknowledge, by tracker; the request's txn_id is free again by then
    bit ack_owed[NUM_TXN];
    cha_line_t ack_line[NUM_TXN];
    // Recalls by tracker: taken, answered with data, beats sent
    bit recall_open[NUM_TXN];
    bit recall_answered[NUM_TXN];
    logic [BEATS-1:0] recall_beats[NUM_TXN];
    cha_line_t recall_line[NUM_TXN];
    // Writeback data asked for, by tracker
    bit wb_data_owed[NUM_TXN];
    logic [BEATS-1:0] wb_beats[NUM_TXN];
    cha_line_t wb_line[NUM_TXN];
    // A beat 0 that was sent and its beat 1 not yet
    bit pair_open;
    logic [TXN_ID_W-1:0] pair_trk;

    function automatic void forget_port();
      foreach (request_open[i]) request_open[i] = 0;
      foreach (ack_owed[i]) ack_owed[i] = 0;
      foreach (recall_open[i]) recall_open[i] = 0;
      foreach (recall_answered[i]) recall_answered[i] = 0;
      foreach (recall_beats[i]) recall_beats[i] = '0;
      foreach (wb_data_owed[i]) wb_data_owed[i] = 0;
      foreach (wb_beats[i]) wb_beats[i] = '0;
      owned.delete();
      reading.delete();
      leaving.delete();
      recalling.delete();
    endfunction

    function automatic bit line_in(bit table_in[cha_line_t], cha_line_t line);
      return table_in.exists(line) && table_in[line];
    endfunction

    function automatic void close_request(logic [TXN_ID_W-1:0] txn, bit line_done);
      if (request_open[txn] && line_done) begin
        if (requests[txn].opcode == OP_READ_OWN) reading.delete(requests[txn].line);
        else leaving.delete(requests[txn].line);
      end
      request_open[txn] = 0;
    endfunction

    function automatic void close_recall(logic [TXN_ID_W-1:0] trk);
      if (recall_open[trk]) recalling.delete(recall_line[trk]);
      recall_open[trk] = 0;
      recall_answered[trk] = 0;
      recall_beats[trk] = '0;
    endfunction

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forget_port();
        pair_open = 0;
      end else begin
        automatic cha_req_t req = home_req_o[h];
        automatic cha_rsp_t rsp_in = home_rsp_in_i[h];
        automatic cha_rsp_t rsp_out = home_rsp_out_o[h];
        automatic cha_dat_t dat_in = home_dat_in_i[h];
        automatic cha_dat_t dat_out = home_dat_out_o[h];
        automatic cha_line_t line = rc_addr_line(req.addr);
        automatic bit grace = abort_age_q != '0;

        // Grants and error answers of read-owns
        if (home_dat_in_valid_i[h] && home_dat_in_ready_o[h] && request_open[dat_in.txn_id]
            && requests[dat_in.txn_id].opcode == OP_READ_OWN) begin
          requests[dat_in.txn_id].beats[dat_in.beat] = 1'b1;
          requests[dat_in.txn_id].error = dat_in.error;
          requests[dat_in.txn_id].trk = dat_in.trk_id;
          if (requests[dat_in.txn_id].beats == '1) begin
            if (!dat_in.error) begin
              ack_owed[dat_in.trk_id] = 1;
              ack_line[dat_in.trk_id] = requests[dat_in.txn_id].line;
            end
            close_request(dat_in.txn_id, dat_in.error);
          end
        end

        // Completions of writebacks and evicts
        if (home_rsp_in_valid_i[h] && home_rsp_in_ready_o[h] && request_open[rsp_in.txn_id]
            && requests[rsp_in.txn_id].opcode != OP_READ_OWN) begin
          if (rsp_in.opcode == RSP_COMP_DATAREQ && !rsp_in.error) begin
            wb_data_owed[rsp_in.trk_id] = 1;
            wb_beats[rsp_in.trk_id] = '0;
            wb_line[rsp_in.trk_id] = requests[rsp_in.txn_id].line;
            close_request(rsp_in.txn_id, 0);
          end else begin
            if (requests[rsp_in.txn_id].opcode == OP_EVICT || rsp_in.error)
              owned.delete(requests[rsp_in.txn_id].line);
            close_request(rsp_in.txn_id, 1);
          end
        end

        // Recalls taken
        if (home_snp_valid_i[h] && home_snp_ready_o[h]) begin
          recall_open[home_snp_i[h].trk_id] = 1;
          recall_answered[home_snp_i[h].trk_id] = 0;
          recall_beats[home_snp_i[h].trk_id] = '0;
          recall_line[home_snp_i[h].trk_id] = rc_addr_line(home_snp_i[h].addr);
          recalling[rc_addr_line(home_snp_i[h].addr)] = 1;
        end

        // Acknowledges and recall answers
        if (home_rsp_out_valid_o[h] && home_rsp_out_ready_i[h]) begin
          case (rsp_out.opcode)
            RSP_ACK: begin
              if (!ack_owed[rsp_out.trk_id]) begin
                if (!grace)
                  report($sformatf("home %0d: acknowledge for tracker %0d before both beats of its grant", h,
                         rsp_out.trk_id));
              end else begin
                owned[ack_line[rsp_out.trk_id]] = 1;
                reading.delete(ack_line[rsp_out.trk_id]);
                ack_owed[rsp_out.trk_id] = 0;
              end
            end
            RSP_SNP_ACK, RSP_SNP_ACK_DATA: begin
              if (!recall_open[rsp_out.trk_id] || recall_answered[rsp_out.trk_id]) begin
                if (!grace)
                  report($sformatf("home %0d: answer for tracker %0d, which has no recall waiting", h,
                         rsp_out.trk_id));
              end else begin
                owned.delete(recall_line[rsp_out.trk_id]);
                if (rsp_out.opcode == RSP_SNP_ACK) begin
                  if (recall_beats[rsp_out.trk_id] != '0)
                    report($sformatf("home %0d: recall answered without data after data beats", h));
                  close_recall(rsp_out.trk_id);
                end else begin
                  recall_answered[rsp_out.trk_id] = 1;
                  if (recall_beats[rsp_out.trk_id] == '1) close_recall(rsp_out.trk_id);
                end
              end
            end
            default: report($sformatf("home %0d: response opcode %s from the cache", h, rsp_out.opcode.name()));
          endcase
        end

        // Recall data and writeback data: every byte, beats of a line back to back
        if (home_dat_out_valid_o[h] && home_dat_out_ready_i[h]) begin
          if (pair_open && (dat_out.beat != 1'b1 || dat_out.trk_id != pair_trk) && !grace)
            report($sformatf("home %0d: beat of tracker %0d between the beats of tracker %0d", h,
                   dat_out.trk_id, pair_trk));
          if (!pair_open && dat_out.beat != 1'b0 && !grace)
            report($sformatf("home %0d: beat 1 of tracker %0d sent before its beat 0", h, dat_out.trk_id));
          pair_open = dat_out.beat == 1'b0;
          pair_trk = dat_out.trk_id;
          if (dat_out.byte_en != '1)
            report($sformatf("home %0d: data beat for tracker %0d without every byte enabled", h, dat_out.trk_id));
          if (recall_open[dat_out.trk_id] && !recall_beats[dat_out.trk_id][dat_out.beat]) begin
            recall_beats[dat_out.trk_id][dat_out.beat] = 1'b1;
            if (recall_beats[dat_out.trk_id] == '1 && recall_answered[dat_out.trk_id])
              close_recall(dat_out.trk_id);
          end else if (wb_data_owed[dat_out.trk_id] && !wb_beats[dat_out.trk_id][dat_out.beat]) begin
            wb_beats[dat_out.trk_id][dat_out.beat] = 1'b1;
            if (wb_beats[dat_out.trk_id] == '1) begin
              owned.delete(wb_line[dat_out.trk_id]);
              leaving.delete(wb_line[dat_out.trk_id]);
              wb_data_owed[dat_out.trk_id] = 0;
            end
          end else if (!grace) begin
            report($sformatf("home %0d: data beat %0d for tracker %0d, which asked for none", h, dat_out.beat,
                   dat_out.trk_id));
          end
        end else if (pair_open && (!home_dat_out_valid_o[h] || dat_out.beat != 1'b1
                                   || dat_out.trk_id != pair_trk)) begin
          // An abort withdraws beat 1 even when beat 0 left in the abort's own cycle
          if (!grace)
            report(
                $sformatf(
                "home %0d: beat 1 of tracker %0d not presented right after its beat 0", h, pair_trk
                ));
          pair_open = 0;
        end

        // Requests sent, after the answers of this cycle, which the home takes first
        if (home_req_valid_o[h] && credits_now != 0) begin
          if (request_open[req.txn_id])
            report($sformatf("home %0d: request txn_id 0x%02h reused while its request is open", h, req.txn_id));
          if (req.opcode == OP_READ_OWN) begin
            if (line_in(owned, line) && !line_in(recalling, line))
              report($sformatf("home %0d: read-own of line 0x%0h, which the cache owns", h, line));
            if (line_in(reading, line))
              report($sformatf("home %0d: second read-own of line 0x%0h", h, line));
            if (line_in(leaving, line))
              report($sformatf("home %0d: read-own of line 0x%0h with its writeback or evict open", h, line));
            reading[line] = 1;
          end else begin
            if (!line_in(owned, line))
              report($sformatf("home %0d: %s of line 0x%0h, which the cache does not own", h,
                     req.opcode.name(), line));
            if (line_in(leaving, line))
              report($sformatf("home %0d: second writeback or evict of line 0x%0h", h, line));
            leaving[line] = 1;
          end
          requests[req.txn_id].opcode = req.opcode;
          requests[req.txn_id].line = line;
          requests[req.txn_id].beats = '0;
          requests[req.txn_id].error = 0;
          request_open[req.txn_id] = 1;
        end

        // An abort ends everything of the port
        if (abort_now) begin
          forget_port();
          pair_open = 0;
        end
      end
    end
  end

endmodule

bind cha_rc_top cha_rc_top_checker u_cha_rc_top_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fab_clk             (fab_clk),
    .fab_rst_n           (fab_rst_n),
    .acc_req_valid_i     (acc_req_valid_i),
    .acc_req_ready_o     (acc_req_ready_o),
    .acc_req_i           (acc_req_i),
    .acc_rsp_valid_o     (acc_rsp_valid_o),
    .acc_rsp_ready_i     (acc_rsp_ready_i),
    .acc_rsp_o           (acc_rsp_o),
    .home_req_valid_o    (home_req_valid_o),
    .home_req_o          (home_req_o),
    .home_credit_i       (home_credit_i),
    .home_epoch_i        (home_epoch_i),
    .home_snp_valid_i    (home_snp_valid_i),
    .home_snp_ready_o    (home_snp_ready_o),
    .home_snp_i          (home_snp_i),
    .home_rsp_in_valid_i (home_rsp_in_valid_i),
    .home_rsp_in_ready_o (home_rsp_in_ready_o),
    .home_rsp_in_i       (home_rsp_in_i),
    .home_rsp_out_valid_o(home_rsp_out_valid_o),
    .home_rsp_out_ready_i(home_rsp_out_ready_i),
    .home_rsp_out_o      (home_rsp_out_o),
    .home_dat_in_valid_i (home_dat_in_valid_i),
    .home_dat_in_ready_o (home_dat_in_ready_o),
    .home_dat_in_i       (home_dat_in_i),
    .home_dat_out_valid_o(home_dat_out_valid_o),
    .home_dat_out_ready_i(home_dat_out_ready_i),
    .home_dat_out_o      (home_dat_out_o),
    .apb_psel_i          (apb_psel_i),
    .apb_penable_i       (apb_penable_i),
    .apb_pwrite_i        (apb_pwrite_i),
    .apb_paddr_i         (apb_paddr_i),
    .apb_pwdata_i        (apb_pwdata_i),
    .apb_pstrb_i         (apb_pstrb_i)
);
