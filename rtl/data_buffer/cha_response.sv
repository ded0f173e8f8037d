// Response and data queues per port

module cha_response
  import cha_pkg::*;
#(
  parameter int unsigned CMD_DEPTH  = 4,
  parameter int unsigned DATA_DEPTH = 5
) (
  input logic clk,
  input logic rst_n,

  // Commands from the tracker
  input  logic                         trk_rsp_cmd_valid_i,
  input  cha_rsp_cmd_t                 trk_rsp_cmd_i,
  output logic         [NUM_PORTS-1:0] rsp_trk_port_ready_o,

  // Data buffer reads
  output logic                      rsp_dbuf_rd_valid_o,
  output cha_trk_t                  rsp_dbuf_rd_slot_o,
  output logic         [BEAT_W-1:0] rsp_dbuf_rd_beat_o,
  input  logic                      dbuf_rsp_rd_ready_i,
  input  logic                      dbuf_rsp_rd_data_valid_i,
  // Byte-valid goes unused because a line sent to a requester is always whole
  // verilator lint_off UNUSEDSIGNAL
  input  cha_dbuf_rd_t              dbuf_rsp_rd_data_i,
  // verilator lint_on UNUSEDSIGNAL

  // Outbound channels
  output logic     [NUM_PORTS-1:0] port_rsp_valid_o,
  input  logic     [NUM_PORTS-1:0] port_rsp_ready_i,
  output cha_rsp_t [NUM_PORTS-1:0] port_rsp_o,
  output logic     [NUM_PORTS-1:0] port_dat_valid_o,
  input  logic     [NUM_PORTS-1:0] port_dat_ready_i,
  output cha_dat_t [NUM_PORTS-1:0] port_dat_o,

  // Data beats and data requests that a region port accepted, by slot
  output logic [NUM_TRACKERS-1:0] rsp_trk_dat_sent_q_o,
  output logic [NUM_TRACKERS-1:0] rsp_trk_datareq_sent_q_o,

  // Region state
  input  cha_region_state_e [NUM_REGIONS-1:0] rcm_rsp_state_i,
  output logic              [NUM_REGIONS-1:0] rsp_rcm_idle_o
);

  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);

  typedef struct packed {
    logic [TXN_ID_W-1:0] txn_id;
    cha_grant_e          grant;
    logic                error;
    logic                poison;
    cha_trk_t            slot;
  } beat_cmd_t;

  // Queue beats without their constant fields, which are added at the port
  typedef struct packed {
    logic [TXN_ID_W-1:0] txn_id;
    cha_trk_t            slot;
    logic [BEAT_W-1:0]   beat;
    cha_grant_e          grant;
    logic                error;
    logic [POISON_W-1:0] poison;
    logic [DATA_W-1:0]   data;
  } out_beat_t;

  // Gate closed and failed regions
  logic [NUM_PORTS-1:0] port_present;
  logic [NUM_PORTS-1:0] port_flush;

  always_comb begin
    port_present = '1;
    port_flush   = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      port_present[region] = (rcm_rsp_state_i[region] == REGION_ACTIVE) ||
                             (rcm_rsp_state_i[region] == REGION_QUIESCING);
      port_flush[region] = (rcm_rsp_state_i[region] == REGION_FAILED);
    end
  end

  // Beat engine state, shared by every port
  logic                         engine_valid_q;
  cha_port_t                    engine_port_q;
  beat_cmd_t                    engine_cmd_q;
  // The port and kind of a data line are known from its queue and its engine
  // verilator lint_off UNUSEDSIGNAL
  cha_rsp_cmd_t                 engine_head;
  // verilator lint_on UNUSEDSIGNAL
  logic         [   BEAT_W-1:0] engine_beat_q;
  logic                         engine_step;
  logic                         engine_last;
  logic                         engine_load;
  logic         [NUM_PORTS-1:0] engine_request;
  logic         [NUM_PORTS-1:0] engine_grant;
  cha_port_t                    engine_grant_port;
  logic                         return_valid_q;
  cha_port_t                    return_port_q;
  beat_cmd_t                    return_cmd_q;
  logic         [   BEAT_W-1:0] return_beat_q;

  // Per-port queues
  logic         [NUM_PORTS-1:0] cmd_valid;
  cha_rsp_cmd_t [NUM_PORTS-1:0] cmd_head;
  logic         [NUM_PORTS-1:0] cmd_pop;
  logic         [NUM_PORTS-1:0] cmd_ready_q;
  logic         [NUM_PORTS-1:0] rsp_valid_q;
  cha_rsp_t     [NUM_PORTS-1:0] rsp_q;
  logic         [NUM_PORTS-1:0] rsp_load;
  logic         [NUM_PORTS-1:0] data_valid;
  logic         [NUM_PORTS-1:0] data_push;
  logic         [NUM_PORTS-1:0] beats_pending;
  logic         [NUM_PORTS-1:0] data_sent;
  cha_trk_t     [NUM_PORTS-1:0] data_sent_slot;
  logic         [NUM_PORTS-1:0] datareq_sent;
  out_beat_t                    return_beat;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1);

    logic                         cmd_push;
    logic      [ CMD_COUNT_W-1:0] cmd_count;
    logic      [ CMD_COUNT_W-1:0] cmd_count_next;
    logic      [DATA_COUNT_W-1:0] data_count;
    logic                         rsp_fire;
    logic                         data_fire;
    logic                         return_here;
    logic                         engine_here;
    out_beat_t                    data_head;
    logic                         unused_cmd_push_ready;
    logic                         unused_data_push_ready;

    assign cmd_push = trk_rsp_cmd_valid_i && (trk_rsp_cmd_i.port == cha_port_t'(port));

    cha_fifo #(
      .T    (cha_rsp_cmd_t),
      .DEPTH(CMD_DEPTH)
    ) u_cmd (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (port_flush[port]),
      .push_valid_i(cmd_push),
      .push_ready_o(unused_cmd_push_ready),
      .push_data_i (trk_rsp_cmd_i),
      .pop_valid_o (cmd_valid[port]),
      .pop_ready_i (cmd_pop[port]),
      .pop_data_o  (cmd_head[port]),
      .count_o     (cmd_count)
    );

    // Offer a slot for next cycle's command
    assign cmd_count_next = cmd_count + CMD_COUNT_W'(cmd_push) - CMD_COUNT_W'(cmd_pop[port]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_ready_q[port] <= 1'b0;
      end else begin
        cmd_ready_q[port] <= port_flush[port] || (cmd_count_next < CMD_COUNT_W'(CMD_DEPTH));
      end
    end

    // Keep command order across the two channels
    // A completion waits until every beat taken before it has left, and a data line waits
    // until the last completion has left.
    assign return_here = return_valid_q && (return_port_q == cha_port_t'(port));
    assign beats_pending[port] = data_valid[port] || return_here || engine_here;
    assign rsp_fire = rsp_valid_q[port] && port_rsp_ready_i[port] && port_present[port];
    assign rsp_load[port] = cmd_valid[port] && (cmd_head[port].kind != RSPK_DATA) &&
                            !beats_pending[port] && (!rsp_valid_q[port] || rsp_fire);

    // Start the next line of this port as the engine reads the last beat of the previous one,
    // if both lines fit in the data queue
    assign engine_here = engine_valid_q && (engine_port_q == cha_port_t'(port));
    assign engine_request[port] = cmd_valid[port] && (cmd_head[port].kind == RSPK_DATA) &&
                                  !rsp_valid_q[port] && !port_flush[port] &&
                                  !(engine_here && !(engine_step && engine_last)) &&
                                  (data_count + DATA_COUNT_W'(return_here) +
                                   DATA_COUNT_W'(engine_here) <=
                                   DATA_COUNT_W'(DATA_DEPTH - BEATS));
    assign cmd_pop[port] = rsp_load[port] || engine_grant[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid_q[port] <= 1'b0;
      end else if (port_flush[port]) begin
        rsp_valid_q[port] <= 1'b0;
      end else if (rsp_load[port] || rsp_fire) begin
        rsp_valid_q[port] <= rsp_load[port];
      end
    end

    always_ff @(posedge clk) begin
      if (rsp_load[port]) begin
        rsp_q[port].opcode <= (cmd_head[port].kind == RSPK_DATAREQ) ? RSP_COMP_DATAREQ : RSP_COMP;
        rsp_q[port].txn_id <= cmd_head[port].txn_id;
        rsp_q[port].trk_id <= TXN_ID_W'(cmd_head[port].slot);
        rsp_q[port].grant  <= cmd_head[port].error ? GRANT_NONE : cmd_head[port].grant;
        rsp_q[port].error  <= cmd_head[port].error;
        rsp_q[port].epoch  <= '0;
      end
    end

    assign port_rsp_valid_o[port] = rsp_valid_q[port] && port_present[port];
    assign port_rsp_o[port] = rsp_q[port];
    assign datareq_sent[port] = rsp_fire && (rsp_q[port].opcode == RSP_COMP_DATAREQ);

    // Queue outbound data beats
    assign data_push[port] = return_here && (return_cmd_q.error || dbuf_rsp_rd_data_valid_i);
    assign data_fire = port_dat_valid_o[port] && port_dat_ready_i[port];
    assign data_sent[port] = data_fire && !data_head.error;
    assign data_sent_slot[port] = data_head.slot;

    cha_fifo #(
      .T    (out_beat_t),
      .DEPTH(DATA_DEPTH)
    ) u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (port_flush[port]),
      .push_valid_i(data_push[port]),
      .push_ready_o(unused_data_push_ready),
      .push_data_i (return_beat),
      .pop_valid_o (data_valid[port]),
      .pop_ready_i (data_fire),
      .pop_data_o  (data_head),
      .count_o     (data_count)
    );

    assign port_dat_valid_o[port] = data_valid[port] && port_present[port];
    assign port_dat_o[port].txn_id = data_head.txn_id;
    assign port_dat_o[port].trk_id = TXN_ID_W'(data_head.slot);
    assign port_dat_o[port].beat = data_head.beat;
    assign port_dat_o[port].grant = data_head.grant;
    assign port_dat_o[port].error = data_head.error;
    assign port_dat_o[port].epoch = '0;
    assign port_dat_o[port].byte_en = '1;
    assign port_dat_o[port].poison = data_head.poison;
    assign port_dat_o[port].data = data_head.data;
  end

  assign rsp_trk_port_ready_o = cmd_ready_q;

  // Pick the next data line
  logic [NUM_PORTS-1:0] engine_pick;
  logic                 unused_engine_pick_valid;

  cha_rr_arb #(
    .N(NUM_PORTS)
  ) u_engine_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (engine_request),
    .advance_i  (engine_load),
    .gnt_o      (engine_pick),
    .gnt_idx_o  (engine_grant_port),
    .gnt_valid_o(unused_engine_pick_valid)
  );

  assign engine_last = (engine_beat_q == BEAT_W'(BEATS - 1));
  assign engine_step = engine_valid_q && (engine_cmd_q.error || dbuf_rsp_rd_ready_i);
  assign engine_load = (engine_request != '0) && (!engine_valid_q || (engine_step && engine_last));

  // Select the picked head with the one-hot grant, which never points past the last port
  always_comb begin
    engine_head = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (engine_pick[port]) engine_head = cmd_head[port];
    end
  end

  assign engine_grant = engine_load ? engine_pick : '0;

  // Read both beats of the line in turn
  // An error line reads nothing and makes its beats here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_valid_q <= 1'b0;
      engine_beat_q  <= '0;
    end else if (engine_load || engine_step) begin
      engine_valid_q <= engine_load || !engine_last;
      engine_beat_q  <= engine_load ? '0 : engine_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_load) begin
      engine_port_q <= engine_grant_port;
      engine_cmd_q.txn_id <= engine_head.txn_id;
      engine_cmd_q.grant <= engine_head.grant;
      engine_cmd_q.error <= engine_head.error;
      engine_cmd_q.poison <= engine_head.poison;
      engine_cmd_q.slot <= engine_head.slot;
    end
  end

  assign rsp_dbuf_rd_valid_o = engine_valid_q && !engine_cmd_q.error;
  assign rsp_dbuf_rd_slot_o  = engine_cmd_q.slot;
  assign rsp_dbuf_rd_beat_o  = engine_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= 1'b0;
    end else begin
      return_valid_q <= engine_step;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_step) begin
      return_port_q <= engine_port_q;
      return_cmd_q  <= engine_cmd_q;
      return_beat_q <= engine_beat_q;
    end
  end

  // Build the outbound beat
  always_comb begin
    return_beat.txn_id = return_cmd_q.txn_id;
    return_beat.slot   = return_cmd_q.slot;
    return_beat.beat   = return_beat_q;
    if (return_cmd_q.error) begin
      return_beat.grant  = GRANT_NONE;
      return_beat.error  = 1'b1;
      return_beat.poison = '1;
      return_beat.data   = '0;
    end else begin
      return_beat.grant  = return_cmd_q.grant;
      return_beat.error  = 1'b0;
      return_beat.poison = dbuf_rsp_rd_data_i.poison | {POISON_W{return_cmd_q.poison}};
      return_beat.data   = dbuf_rsp_rd_data_i.data;
    end
  end

  // Report the slots whose data a region took, so that a failure can tell a line the region
  // received from one still queued here. Error data is left out, because its slot names a
  // tracker that ended when the error was queued and may already serve a read-own.
  logic [NUM_TRACKERS-1:0] dat_sent;
  logic [NUM_TRACKERS-1:0] dat_sent_q;

  always_comb begin
    dat_sent = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      if (data_sent[region]) dat_sent[data_sent_slot[region]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_sent_q <= '0;
    end else begin
      dat_sent_q <= dat_sent;
    end
  end

  assign rsp_trk_dat_sent_q_o = dat_sent_q;

  // Report the slots whose data request a region took, so that a failure can tell a write
  // the region was asked for from one whose data request was still queued here
  logic [NUM_TRACKERS-1:0] datareq_sent_vec;
  logic [NUM_TRACKERS-1:0] datareq_sent_q;

  always_comb begin
    datareq_sent_vec = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      if (datareq_sent[region]) datareq_sent_vec[cha_trk_t'(rsp_q[region].trk_id)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      datareq_sent_q <= '0;
    end else begin
      datareq_sent_q <= datareq_sent_vec;
    end
  end

  assign rsp_trk_datareq_sent_q_o = datareq_sent_q;

  // Report idle regions
  always_comb begin
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      rsp_rcm_idle_o[region] = !cmd_valid[region] && !rsp_valid_q[region] && !beats_pending[region];
    end
  end

endmodule
