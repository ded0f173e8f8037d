// Response bound checker for cha_top

module cha_proof_checker
  import cha_pkg::*;
#(
    // Cycles of the home's own work a line with open requests waits for its next answer
    parameter int unsigned RESPONSE_BOUND = 64
) (
    input logic clk,
    input logic rst_n,

    // Host port
    input logic     host_req_valid_i,
    input logic     host_req_ready_o,
    input cha_req_t host_req_i,
    input logic     host_snp_valid_o,
    input logic     host_snp_ready_i,
    input logic     host_rsp_in_valid_i,
    input logic     host_rsp_in_ready_o,
    input cha_rsp_t host_rsp_in_i,
    input logic     host_rsp_out_valid_o,
    input logic     host_rsp_out_ready_i,
    input cha_rsp_t host_rsp_out_o,
    input logic     host_dat_in_valid_i,
    input logic     host_dat_in_ready_o,
    input logic     host_dat_out_valid_o,
    input logic     host_dat_out_ready_i,
    input cha_dat_t host_dat_out_o,

    // Region ports
    input logic     [NUM_REGIONS-1:0]              region_req_valid_i,
    input cha_req_t [NUM_REGIONS-1:0]              region_req_i,
    input logic     [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch_o,
    input logic     [NUM_REGIONS-1:0]              region_snp_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_snp_ready_i,
    input logic     [NUM_REGIONS-1:0]              region_rsp_in_valid_i,
    input logic     [NUM_REGIONS-1:0]              region_rsp_in_ready_o,
    input cha_rsp_t [NUM_REGIONS-1:0]              region_rsp_in_i,
    input logic     [NUM_REGIONS-1:0]              region_rsp_out_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_rsp_out_ready_i,
    input cha_rsp_t [NUM_REGIONS-1:0]              region_rsp_out_o,
    input logic     [NUM_REGIONS-1:0]              region_dat_in_valid_i,
    input logic     [NUM_REGIONS-1:0]              region_dat_in_ready_o,
    input logic     [NUM_REGIONS-1:0]              region_dat_out_valid_o,
    input logic     [NUM_REGIONS-1:0]              region_dat_out_ready_i,
    input cha_dat_t [NUM_REGIONS-1:0]              region_dat_out_o,

    // AXI5 memory manager
    input logic axi_ar_valid_o,
    input logic axi_ar_ready_i,
    input logic axi_r_valid_i,
    input logic axi_r_ready_o,
    input logic axi_r_last_i,
    input logic axi_aw_valid_o,
    input logic axi_aw_ready_i,
    input logic axi_w_valid_o,
    input logic axi_w_ready_i,
    input logic axi_b_valid_i,
    input logic axi_b_ready_o,

    // Region state from region control
    input cha_region_state_e [NUM_REGIONS-1:0] region_state_i
);

  localparam int unsigned NUM_TXN = 2 ** TXN_ID_W;
  localparam int unsigned OWED_W = 16;

  // Ports seen as one array, regions first and the host last
  logic [NUM_PORTS-1:0] req_taken;
  cha_req_t [NUM_PORTS-1:0] req;
  logic [NUM_PORTS-1:0] snp_fire;
  logic [NUM_PORTS-1:0] snp_stall;
  logic [NUM_PORTS-1:0] rsp_in_fire;
  cha_rsp_t [NUM_PORTS-1:0] rsp_in;
  logic [NUM_PORTS-1:0] dat_in_fire;
  logic [NUM_PORTS-1:0] rsp_out_fire;
  logic [NUM_PORTS-1:0] rsp_out_stall;
  cha_rsp_t [NUM_PORTS-1:0] rsp_out;
  logic [NUM_PORTS-1:0] dat_out_fire;
  logic [NUM_PORTS-1:0] dat_out_stall;
  cha_dat_t [NUM_PORTS-1:0] dat_out;
  logic [NUM_PORTS-1:0] port_dead;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      req_taken[r] = region_req_valid_i[r] && region_req_i[r].epoch == region_epoch_o[r]
                     && region_state_i[r] inside {REGION_ACTIVE, REGION_QUIESCING};
      req[r] = region_req_i[r];
      snp_fire[r] = region_snp_valid_o[r] && region_snp_ready_i[r];
      snp_stall[r] = region_snp_valid_o[r] && !region_snp_ready_i[r];
      rsp_in_fire[r] = region_rsp_in_valid_i[r] && region_rsp_in_ready_o[r];
      rsp_in[r] = region_rsp_in_i[r];
      dat_in_fire[r] = region_dat_in_valid_i[r] && region_dat_in_ready_o[r];
      rsp_out_fire[r] = region_rsp_out_valid_o[r] && region_rsp_out_ready_i[r];
      rsp_out_stall[r] = region_rsp_out_valid_o[r] && !region_rsp_out_ready_i[r];
      rsp_out[r] = region_rsp_out_o[r];
      dat_out_fire[r] = region_dat_out_valid_o[r] && region_dat_out_ready_i[r];
      dat_out_stall[r] = region_dat_out_valid_o[r] && !region_dat_out_ready_i[r];
      dat_out[r] = region_dat_out_o[r];
      port_dead[r] = !(region_state_i[r] inside {REGION_ACTIVE, REGION_QUIESCING});
    end
    req_taken[HOST_PORT] = host_req_valid_i && host_req_ready_o;
    req[HOST_PORT] = host_req_i;
    snp_fire[HOST_PORT] = host_snp_valid_o && host_snp_ready_i;
    snp_stall[HOST_PORT] = host_snp_valid_o && !host_snp_ready_i;
    rsp_in_fire[HOST_PORT] = host_rsp_in_valid_i && host_rsp_in_ready_o;
    rsp_in[HOST_PORT] = host_rsp_in_i;
    dat_in_fire[HOST_PORT] = host_dat_in_valid_i && host_dat_in_ready_o;
    rsp_out_fire[HOST_PORT] = host_rsp_out_valid_o && host_rsp_out_ready_i;
    rsp_out_stall[HOST_PORT] = host_rsp_out_valid_o && !host_rsp_out_ready_i;
    rsp_out[HOST_PORT] = host_rsp_out_o;
    dat_out_fire[HOST_PORT] = host_dat_out_valid_o && host_dat_out_ready_i;
    dat_out_stall[HOST_PORT] = host_dat_out_valid_o && !host_dat_out_ready_i;
    dat_out[HOST_PORT] = host_dat_out_o;
    port_dead[HOST_PORT] = 1'b0;
  end

  // Messages each requester owes the home: snoop answers, their data, write data and
  // acknowledges. The counts of a region are dropped when it stops being live, because the
  // home then expects nothing more from it.
  logic [OWED_W-1:0] owed_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] answer;
  logic [NUM_PORTS-1:0][TXN_ID_W-1:0] answer_id;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      answer[p] = 1'b0;
      answer_id[p] = '0;
      if (rsp_out_fire[p] && rsp_out[p].opcode inside {RSP_COMP, RSP_COMP_DATAREQ}) begin
        answer[p] = 1'b1;
        answer_id[p] = rsp_out[p].txn_id;
      end
      if (dat_out_fire[p] && dat_out[p].beat == '0) begin
        answer[p] = 1'b1;
        answer_id[p] = dat_out[p].txn_id;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) owed_q[p] <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [OWED_W-1:0] owed;
        owed = owed_q[p];
        if (snp_fire[p]) owed = owed + 1'b1;
        if (rsp_out_fire[p] && rsp_out[p].opcode == RSP_COMP_DATAREQ && !rsp_out[p].error)
          owed = owed + OWED_W'(BEATS);
        if (rsp_out_fire[p] && rsp_out[p].opcode == RSP_COMP && rsp_out[p].grant == GRANT_UNIQUE
            && !rsp_out[p].error)
          owed = owed + 1'b1;
        if (dat_out_fire[p] && dat_out[p].beat == '0 && !dat_out[p].error) owed = owed + 1'b1;
        if (rsp_in_fire[p] && rsp_in[p].opcode == RSP_SNP_ACK_DATA) owed = owed + OWED_W'(BEATS);
        if (rsp_in_fire[p] && owed != '0) owed = owed - 1'b1;
        if (dat_in_fire[p] && owed != '0) owed = owed - 1'b1;
        owed_q[p] <= port_dead[p] ? '0 : owed;
      end
    end
  end

  // Reads and writes memory owes
  logic [OWED_W-1:0] reads_q;
  logic [OWED_W-1:0] writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q <= reads_q + OWED_W'(axi_ar_valid_o && axi_ar_ready_i)
                 - OWED_W'(axi_r_valid_i && axi_r_ready_o && axi_r_last_i);
      writes_q <= writes_q + OWED_W'(axi_aw_valid_o && axi_aw_ready_i)
                  - OWED_W'(axi_b_valid_i && axi_b_ready_o);
    end
  end

  // The home works alone in a cycle in which no neighbour owes it a message and none stalls
  // a transfer the home offers. A line waits only in such cycles in which no request of any
  // line is answered, because answers to a queue of other requests are progress too.
  logic home_alone;

  always_comb begin
    home_alone = reads_q == '0 && writes_q == '0
                 && !(axi_ar_valid_o && !axi_ar_ready_i)
                 && !(axi_aw_valid_o && !axi_aw_ready_i)
                 && !(axi_w_valid_o && !axi_w_ready_i);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (owed_q[p] != '0 || snp_stall[p] || rsp_out_stall[p] || dat_out_stall[p])
        home_alone = 1'b0;
    end
  end

  // Open requests by port and transaction ID, and per line the open count and the cycles of
  // the home working alone since the line's last answer. Only this block writes the line
  // tables, with blocking assignments.
  logic [NUM_TXN-1:0] open_q[NUM_PORTS];
  cha_line_t open_line_q[NUM_PORTS][NUM_TXN];
  int unsigned line_open[cha_line_t];
  int unsigned line_age[cha_line_t];
  int unsigned oldest_age;
  int unsigned longest;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) open_q[p] = '0;
      line_open.delete();
      line_age.delete();
      oldest_age = 0;
      longest = 0;
    end else begin
      foreach (line_age[line]) if (home_alone && answer == '0) line_age[line] = line_age[line] + 1;

      for (int p = 0; p < NUM_PORTS; p++) begin
        cha_line_t line;
        if (answer[p] && open_q[p][answer_id[p]]) begin
          line = open_line_q[p][answer_id[p]];
          open_q[p][answer_id[p]] = 1'b0;
          line_open[line] = line_open[line] - 1;
          line_age[line] = 0;
          if (line_open[line] == 0) begin
            line_open.delete(line);
            line_age.delete(line);
          end
        end
        if (port_dead[p]) begin
          for (int i = 0; i < NUM_TXN; i++) begin
            if (open_q[p][i]) begin
              line = open_line_q[p][i];
              line_open[line] = line_open[line] - 1;
              if (line_open[line] == 0) begin
                line_open.delete(line);
                line_age.delete(line);
              end
            end
          end
          open_q[p] = '0;
        end
        if (req_taken[p] && !port_dead[p]) begin
          line = req[p].addr[ADDR_W-1:OFFSET_W];
          open_q[p][req[p].txn_id] = 1'b1;
          open_line_q[p][req[p].txn_id] = line;
          if (!line_open.exists(line)) begin
            line_open[line] = 0;
            line_age[line]  = 0;
          end
          line_open[line] = line_open[line] + 1;
        end
      end

      oldest_age = 0;
      foreach (line_age[line]) if (line_age[line] > oldest_age) oldest_age = line_age[line];
      if (oldest_age > longest) longest = oldest_age;
    end
  end
  /* verilator lint_on BLKSEQ */

  final
    $display(
        "proof checker: longest wait of a line for its next answer %0d cycles of the home's own work, bound %0d",
        longest,
        RESPONSE_BOUND
    );

  // A line with open requests gets its next answer within the bound of the home's own cycles
  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_age <= RESPONSE_BOUND)
  else
    $error(
        "a line waited more than %0d cycles of the home's own work for an answer", RESPONSE_BOUND
    );

endmodule

bind cha_top cha_proof_checker u_cha_proof_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .host_req_valid_i      (host_req_valid_i),
    .host_req_ready_o      (host_req_ready_o),
    .host_req_i            (host_req_i),
    .host_snp_valid_o      (host_snp_valid_o),
    .host_snp_ready_i      (host_snp_ready_i),
    .host_rsp_in_valid_i   (host_rsp_in_valid_i),
    .host_rsp_in_ready_o   (host_rsp_in_ready_o),
    .host_rsp_in_i         (host_rsp_in_i),
    .host_rsp_out_valid_o  (host_rsp_out_valid_o),
    .host_rsp_out_ready_i  (host_rsp_out_ready_i),
    .host_rsp_out_o        (host_rsp_out_o),
    .host_dat_in_valid_i   (host_dat_in_valid_i),
    .host_dat_in_ready_o   (host_dat_in_ready_o),
    .host_dat_out_valid_o  (host_dat_out_valid_o),
    .host_dat_out_ready_i  (host_dat_out_ready_i),
    .host_dat_out_o        (host_dat_out_o),
    .region_req_valid_i    (region_req_valid_i),
    .region_req_i          (region_req_i),
    .region_epoch_o        (region_epoch_o),
    .region_snp_valid_o    (region_snp_valid_o),
    .region_snp_ready_i    (region_snp_ready_i),
    .region_rsp_in_valid_i (region_rsp_in_valid_i),
    .region_rsp_in_ready_o (region_rsp_in_ready_o),
    .region_rsp_in_i       (region_rsp_in_i),
    .region_rsp_out_valid_o(region_rsp_out_valid_o),
    .region_rsp_out_ready_i(region_rsp_out_ready_i),
    .region_rsp_out_o      (region_rsp_out_o),
    .region_dat_in_valid_i (region_dat_in_valid_i),
    .region_dat_in_ready_o (region_dat_in_ready_o),
    .region_dat_out_valid_o(region_dat_out_valid_o),
    .region_dat_out_ready_i(region_dat_out_ready_i),
    .region_dat_out_o      (region_dat_out_o),
    .axi_ar_valid_o        (axi_ar_valid_o),
    .axi_ar_ready_i        (axi_ar_ready_i),
    .axi_r_valid_i         (axi_r_valid_i),
    .axi_r_ready_o         (axi_r_ready_o),
    .axi_r_last_i          (axi_r_i.last),
    .axi_aw_valid_o        (axi_aw_valid_o),
    .axi_aw_ready_i        (axi_aw_ready_i),
    .axi_w_valid_o         (axi_w_valid_o),
    .axi_w_ready_i         (axi_w_ready_i),
    .axi_b_valid_i         (axi_b_valid_i),
    .axi_b_ready_o         (axi_b_ready_o),
    .region_state_i        (rcm_state)
);
