// Response unit checker

module cha_response_checker
  import cha_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 trk_rsp_cmd_valid_i,
  input cha_rsp_cmd_t                         trk_rsp_cmd_i,
  input logic              [   NUM_PORTS-1:0] rsp_trk_port_ready_o,
  input logic                                 rsp_dbuf_rd_valid_o,
  input cha_trk_t                             rsp_dbuf_rd_slot_o,
  input logic              [      BEAT_W-1:0] rsp_dbuf_rd_beat_o,
  input logic                                 dbuf_rsp_rd_ready_i,
  input logic                                 dbuf_rsp_rd_data_valid_i,
  input logic              [   NUM_PORTS-1:0] data_push,
  input logic              [   NUM_PORTS-1:0] port_rsp_valid_o,
  input logic              [   NUM_PORTS-1:0] port_rsp_ready_i,
  input cha_rsp_t          [   NUM_PORTS-1:0] port_rsp_o,
  input logic              [   NUM_PORTS-1:0] port_dat_valid_o,
  input logic              [   NUM_PORTS-1:0] port_dat_ready_i,
  input cha_dat_t          [   NUM_PORTS-1:0] port_dat_o,
  input logic              [NUM_TRACKERS-1:0] rsp_trk_dat_sent_q_o,
  input logic              [NUM_TRACKERS-1:0] rsp_trk_datareq_sent_q_o,
  input cha_region_state_e [ NUM_REGIONS-1:0] rcm_rsp_state_i,
  input logic              [ NUM_REGIONS-1:0] rsp_rcm_idle_o
);

  localparam int unsigned ORDER_DEPTH = 32;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [NUM_PORTS-1:0] present;
  logic [NUM_PORTS-1:0] failed;

  always_comb begin
    present = '1;
    failed  = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      present[region] = (rcm_rsp_state_i[region] == REGION_ACTIVE) ||
                        (rcm_rsp_state_i[region] == REGION_QUIESCING);
      failed[region] = (rcm_rsp_state_i[region] == REGION_FAILED);
    end
  end

  // Good data taken by a region port reported by slot one cycle later
  logic [NUM_TRACKERS-1:0] sent_expected;

  always_comb begin
    sent_expected = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      if (port_dat_valid_o[region] && port_dat_ready_i[region] && !port_dat_o[region].error) begin
        sent_expected[cha_trk_t'(port_dat_o[region].trk_id)] = 1'b1;
      end
    end
  end

  data_sent_reported :
  assert property (rsp_trk_dat_sent_q_o == $past(sent_expected));

  // Data requests taken by a region port reported by slot one cycle later
  logic [NUM_TRACKERS-1:0] datareq_expected;

  always_comb begin
    datareq_expected = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      if (port_rsp_valid_o[region] && port_rsp_ready_i[region] &&
          (port_rsp_o[region].opcode == RSP_COMP_DATAREQ)) begin
        datareq_expected[cha_trk_t'(port_rsp_o[region].trk_id)] = 1'b1;
      end
    end
  end

  datareq_sent_reported :
  assert property (rsp_trk_datareq_sent_q_o == $past(datareq_expected));

  // Commands only for ports that offered room
  cmd_port_ready :
  assert property (trk_rsp_cmd_valid_i |-> rsp_trk_port_ready_o[trk_rsp_cmd_i.port]);
  cmd_port_range :
  assert property (trk_rsp_cmd_valid_i |-> (int'(trk_rsp_cmd_i.port) < NUM_PORTS));

  // Data buffer request held until taken
  dbuf_rd_stable :
  assert property (rsp_dbuf_rd_valid_o && !dbuf_rsp_rd_ready_i |=> rsp_dbuf_rd_valid_o && $stable(
    rsp_dbuf_rd_slot_o
  ) && $stable(
    rsp_dbuf_rd_beat_o
  ));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check_port
    logic                           cmd_take;
    logic                           rsp_fire;
    logic                           dat_fire;
    cha_rsp_cmd_t [ORDER_DEPTH-1:0] order_q;
    logic         [    ORDER_W-1:0] head_q;
    logic         [    ORDER_W-1:0] tail_q;
    logic         [      ORDER_W:0] count_q;
    cha_rsp_cmd_t                   head;
    logic         [     BEAT_W-1:0] next_beat_q;

    assign cmd_take = trk_rsp_cmd_valid_i && (trk_rsp_cmd_i.port == cha_port_t'(port));
    assign rsp_fire = port_rsp_valid_o[port] && port_rsp_ready_i[port];
    assign dat_fire = port_dat_valid_o[port] && port_dat_ready_i[port];
    assign head = order_q[head_q];

    // Keep the commands of this port in order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q <= '0;
        tail_q <= '0;
        count_q <= '0;
        next_beat_q <= '0;
      end else if (failed[port]) begin
        head_q <= '0;
        tail_q <= '0;
        count_q <= '0;
        next_beat_q <= '0;
      end else begin
        if (cmd_take) begin
          order_q[tail_q] <= trk_rsp_cmd_i;
          tail_q <= tail_q + 1'b1;
        end
        if (dat_fire) next_beat_q <= next_beat_q + 1'b1;
        if (rsp_fire || (dat_fire && (next_beat_q == BEAT_W'(BEATS - 1)))) begin
          head_q <= head_q + 1'b1;
        end
        count_q <= count_q + (ORDER_W + 1)'(cmd_take) -
                   (ORDER_W + 1)'(rsp_fire || (dat_fire && (next_beat_q == BEAT_W'(BEATS - 1))));
      end
    end

    // Outputs hold until taken while the port is open
    rsp_stable :
    assert property (port_rsp_valid_o[port] && !port_rsp_ready_i[port] && present[port]
                                 |=> !present[port] ||
                                 (port_rsp_valid_o[port] && $stable(
      port_rsp_o[port]
    )));
    dat_stable :
    assert property (port_dat_valid_o[port] && !port_dat_ready_i[port] && present[port]
                                 |=> !present[port] ||
                                 (port_dat_valid_o[port] && $stable(
      port_dat_o[port]
    )));

    // Nothing leaves a closed port
    closed_quiet :
    assert property (!present[port] |-> !port_rsp_valid_o[port] && !port_dat_valid_o[port]);

    // Messages leave in command order
    rsp_in_order :
    assert property (rsp_fire |-> (count_q != 0) && (head.kind != RSPK_DATA) &&
                                   (port_rsp_o[port].txn_id == head.txn_id) &&
                                   (port_rsp_o[port].trk_id == TXN_ID_W'(head.slot)) &&
                                   (port_rsp_o[port].opcode ==
                                    ((head.kind == RSPK_DATAREQ) ? RSP_COMP_DATAREQ : RSP_COMP)) &&
                                   (port_rsp_o[port].error == head.error));
    dat_in_order :
    assert property (dat_fire |-> (count_q != 0) && (head.kind == RSPK_DATA) &&
                                   (port_dat_o[port].txn_id == head.txn_id) &&
                                   (port_dat_o[port].trk_id == TXN_ID_W'(head.slot)) &&
                                   (port_dat_o[port].beat == next_beat_q) &&
                                   (port_dat_o[port].error == head.error));
    dat_error_form :
    assert property (dat_fire && port_dat_o[port].error |->
                                     (port_dat_o[port].data == '0) &&
                                     (port_dat_o[port].poison == '1) &&
                                     (port_dat_o[port].grant == GRANT_NONE));
    dat_poison_form :
    assert property (dat_fire && head.poison |-> (port_dat_o[port].poison == '1));
    rsp_error_grant :
    assert property (rsp_fire && port_rsp_o[port].error |-> (port_rsp_o[port].grant == GRANT_NONE));
    order_bound :
    assert property (int'(count_q) <= ORDER_DEPTH);

    // Queues of the port never overflow
    cmd_room :
    assert property (cmd_take && !failed[port] |-> g_port[port].unused_cmd_push_ready);
    data_room :
    assert property (data_push[port] && !failed[port] |-> g_port[port].unused_data_push_ready);
  end

  // An idle region has nothing to send
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_check_region
    idle_quiet :
    assert property (rsp_rcm_idle_o[region] |-> !port_rsp_valid_o[region] &&
                                 !port_dat_valid_o[region]);
    idle_failed :
    assert property (failed[region] [* 4] |-> rsp_rcm_idle_o[region]);
  end

  // Read data follows each data buffer read
  dbuf_rd_returns :
  assert property (rsp_dbuf_rd_valid_o && dbuf_rsp_rd_ready_i |=> dbuf_rsp_rd_data_valid_i);

  // Known control outputs
  outputs_known :
  assert property (!$isunknown(
    {rsp_trk_port_ready_o, rsp_dbuf_rd_valid_o, port_rsp_valid_o, port_dat_valid_o, rsp_rcm_idle_o}
  ));

endmodule

bind cha_response cha_response_checker u_cha_response_checker (.*);
