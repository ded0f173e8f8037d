// Response checker for cha_top

module cha_proof_checker
  import cha_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host port
    input logic     host_req_valid_i,
    input logic     host_req_ready_o,
    input cha_req_t host_req_i,
    input logic     host_rsp_out_valid_o,
    input logic     host_rsp_out_ready_i,
    input cha_rsp_t host_rsp_out_o,
    input logic     host_dat_out_valid_o,
    input logic     host_dat_out_ready_i,
    input cha_dat_t host_dat_out_o,

    // Region ports
    input logic     [NUM_REGIONS-1:0]              region_req_valid_i,
    input cha_req_t [NUM_REGIONS-1:0]              region_req_i,
    input logic     [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch_o,
    input logic     [NUM_REGIONS-1:0]              region_rsp_out_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_rsp_out_ready_i,
    input cha_rsp_t [NUM_REGIONS-1:0]              region_rsp_out_o,
    input logic     [NUM_REGIONS-1:0]              region_dat_out_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_dat_out_ready_i,
    input cha_dat_t [NUM_REGIONS-1:0]              region_dat_out_o,

    // Region state from region control, and the ingress's pulse for a request dropped for want
    // of a credit, since the home's credit count is not seen at the ports
    input cha_region_state_e [NUM_REGIONS-1:0] region_state_i,
    input logic              [NUM_REGIONS-1:0] region_credit_drop_i
);

  localparam int unsigned NUM_TXN = 2 ** TXN_ID_W;
  localparam int unsigned OPEN_W = 16;

  // Ports seen as one array, regions first and the host last
  logic [NUM_PORTS-1:0] req_taken;
  cha_req_t [NUM_PORTS-1:0] req;
  logic [NUM_PORTS-1:0] port_dead;
  logic [NUM_PORTS-1:0] rsp_answer;
  logic [NUM_PORTS-1:0] dat_answer;
  logic [NUM_PORTS-1:0][TXN_ID_W-1:0] rsp_answer_id;
  logic [NUM_PORTS-1:0][TXN_ID_W-1:0] dat_answer_id;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      req_taken[r] = region_req_valid_i[r] && region_req_i[r].epoch == region_epoch_o[r]
                     && region_state_i[r] inside {REGION_ACTIVE, REGION_QUIESCING}
                     && !region_credit_drop_i[r];
      req[r] = region_req_i[r];
      port_dead[r] = !(region_state_i[r] inside {REGION_ACTIVE, REGION_QUIESCING});
      rsp_answer[r] = region_rsp_out_valid_o[r] && region_rsp_out_ready_i[r]
                      && region_rsp_out_o[r].opcode inside {RSP_COMP, RSP_COMP_DATAREQ};
      rsp_answer_id[r] = region_rsp_out_o[r].txn_id;
      dat_answer[r] = region_dat_out_valid_o[r] && region_dat_out_ready_i[r]
                      && region_dat_out_o[r].beat == '0;
      dat_answer_id[r] = region_dat_out_o[r].txn_id;
    end
    req_taken[HOST_PORT] = host_req_valid_i && host_req_ready_o;
    req[HOST_PORT] = host_req_i;
    port_dead[HOST_PORT] = 1'b0;
    rsp_answer[HOST_PORT] = host_rsp_out_valid_o && host_rsp_out_ready_i
                            && host_rsp_out_o.opcode inside {RSP_COMP, RSP_COMP_DATAREQ};
    rsp_answer_id[HOST_PORT] = host_rsp_out_o.txn_id;
    dat_answer[HOST_PORT] = host_dat_out_valid_o && host_dat_out_ready_i
                            && host_dat_out_o.beat == '0;
    dat_answer_id[HOST_PORT] = host_dat_out_o.txn_id;
  end

  // Open requests per port and transaction ID, counted because a requester may send several
  // with one ID, and the cycles since the ID's last answer or its first open request. A region
  // that leaves the active and quiescing states is owed nothing more.
  logic [OPEN_W-1:0] open_q[NUM_PORTS][NUM_TXN];
  int unsigned wait_q[NUM_PORTS][NUM_TXN];
  cha_line_t last_line_q[NUM_PORTS][NUM_TXN];
  int unsigned longest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_q <= 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < NUM_TXN; i++) begin
          open_q[p][i] <= '0;
          wait_q[p][i] <= 0;
          last_line_q[p][i] <= '0;
        end
      end
    end else begin
      int unsigned longest;
      longest = longest_q;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < NUM_TXN; i++) begin
          logic [OPEN_W-1:0] open;
          logic answered;
          open = open_q[p][i];
          answered = (rsp_answer[p] && rsp_answer_id[p] == TXN_ID_W'(i))
                     || (dat_answer[p] && dat_answer_id[p] == TXN_ID_W'(i));
          if (rsp_answer[p] && rsp_answer_id[p] == TXN_ID_W'(i) && open != '0) open = open - 1'b1;
          if (dat_answer[p] && dat_answer_id[p] == TXN_ID_W'(i) && open != '0) open = open - 1'b1;
          if (req_taken[p] && req[p].txn_id == TXN_ID_W'(i)) begin
            open = open + 1'b1;
            last_line_q[p][i] <= req[p].addr[ADDR_W-1:OFFSET_W];
          end
          if (port_dead[p]) open = '0;
          open_q[p][i] <= open;
          wait_q[p][i] <= (open == '0 || answered || open_q[p][i] == '0) ? 0 : wait_q[p][i] + 1;
          if (open_q[p][i] != '0 && wait_q[p][i] > longest) longest = wait_q[p][i];
        end
      end
      longest_q <= longest;
    end
  end

  // Every request of a live requester is answered before the end of the test. The home states
  // no bound on a request's wait without conditions on its neighbours (a requester that holds
  // an acknowledge holds the line), so the longest wait is reported and not checked.
  final begin
    int unsigned unanswered;
    unanswered = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_TXN; i++) begin
        if (open_q[p][i] != '0 && !port_dead[p]) begin
          if (unanswered == 0)
            $display(
                "proof checker: port %0d txn_id %0d has %0d requests unanswered, the last for line %h",
                p,
                i,
                open_q[p][i],
                last_line_q[p][i]
            );
          unanswered += open_q[p][i];
        end
      end
    end
    $display(
        "proof checker: longest wait of a transaction ID for its next answer %0d cycles, %0d requests unanswered",
        longest_q, unanswered);
    a_response_bound :
    assert (unanswered == 0)
    else $error("%0d requests of live requesters unanswered at the end of the test", unanswered);
  end

endmodule

bind cha_top cha_proof_checker u_cha_proof_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .host_req_valid_i      (host_req_valid_i),
    .host_req_ready_o      (host_req_ready_o),
    .host_req_i            (host_req_i),
    .host_rsp_out_valid_o  (host_rsp_out_valid_o),
    .host_rsp_out_ready_i  (host_rsp_out_ready_i),
    .host_rsp_out_o        (host_rsp_out_o),
    .host_dat_out_valid_o  (host_dat_out_valid_o),
    .host_dat_out_ready_i  (host_dat_out_ready_i),
    .host_dat_out_o        (host_dat_out_o),
    .region_req_valid_i    (region_req_valid_i),
    .region_req_i          (region_req_i),
    .region_epoch_o        (region_epoch_o),
    .region_rsp_out_valid_o(region_rsp_out_valid_o),
    .region_rsp_out_ready_i(region_rsp_out_ready_i),
    .region_rsp_out_o      (region_rsp_out_o),
    .region_dat_out_valid_o(region_dat_out_valid_o),
    .region_dat_out_ready_i(region_dat_out_ready_i),
    .region_dat_out_o      (region_dat_out_o),
    .region_state_i        (rcm_state),
    .region_credit_drop_i  (ing_reg_credit_drop)
);
