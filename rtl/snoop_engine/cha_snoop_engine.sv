// Snoop and recall engine

module cha_snoop_engine
  import cha_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 trk_snp_cmd_valid_i,
    input  cha_snp_cmd_t                         trk_snp_cmd_i,
    output logic              [   NUM_PORTS-1:0] snp_trk_port_ready_o,
    output logic              [   NUM_PORTS-1:0] port_snp_valid_o,
    input  logic              [   NUM_PORTS-1:0] port_snp_ready_i,
    output cha_snp_t          [   NUM_PORTS-1:0] port_snp_o,
    input  logic                                 ing_snp_rsp_valid_q_i,
    input  cha_ing_rsp_t                         ing_snp_rsp_q_i,
    input  logic              [       BEATS-1:0] dbuf_snp_beat_valid_q_i,
    input  cha_trk_t          [       BEATS-1:0] dbuf_snp_beat_slot_q_i,
    output logic              [NUM_TRACKERS-1:0] snp_ing_dat_expect_o,
    output cha_port_t         [NUM_TRACKERS-1:0] snp_ing_dat_port_o,
    output logic              [NUM_TRACKERS-1:0] snp_trk_done_o,
    output logic              [NUM_TRACKERS-1:0] snp_trk_dirty_o,
    output logic              [NUM_TRACKERS-1:0] snp_trk_lost_o,
    input  logic              [NUM_TRACKERS-1:0] trk_snp_wait_valid_i,
    input  cha_region_t       [NUM_TRACKERS-1:0] trk_snp_wait_region_i,
    input  logic              [ NUM_REGIONS-1:0] rsp_snp_stall_i,
    input  cha_region_state_e [ NUM_REGIONS-1:0] rcm_snp_state_i,
    input  logic              [   TIMEOUT_W-1:0] reg_snp_timeout_i,
    input  logic              [NUM_TRACKERS-1:0] trk_snp_alloc_i,
    input  logic              [ NUM_REGIONS-1:0] ing_snp_held_i,
    output logic              [ NUM_REGIONS-1:0] snp_rcm_expire_o,
    output logic              [ NUM_REGIONS-1:0] snp_rcm_idle_o,
    output logic                                 snp_err_valid_o,
    output cha_err_rec_t                         snp_err_o
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    cha_trk_t  trk;
    cha_line_t line;
  } snp_entry_t;

  // Port state
  logic [NUM_PORTS-1:0] port_failed;
  logic [NUM_PORTS-1:0] port_open;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (port == HOST_PORT) begin
        port_failed[port] = 1'b0;
        port_open[port]   = 1'b1;
      end else begin
        port_failed[port] = (rcm_snp_state_i[port] == REGION_FAILED);
        port_open[port] = (rcm_snp_state_i[port] == REGION_ACTIVE)
            || (rcm_snp_state_i[port] == REGION_QUIESCING);
      end
    end
  end

  // Index copies padded to every port number, so no read runs past the end
  logic [2**PORT_W-1:0] port_failed_any;
  logic [2**PORT_W-1:0] port_ready_any;

  assign port_failed_any = (2 ** PORT_W)'(port_failed);
  assign port_ready_any  = (2 ** PORT_W)'(snp_trk_port_ready_o);

  // Failure grace
  // A recall of a failed region is declared lost only after FAIL_GRACE cycles in which no answer
  // or beat of the region waits at the ingress past its gate. Messages the port took before the
  // expiry then reach the recall and the data buffer first, and the slot is poisoned after them.
  localparam int unsigned FAIL_GRACE = 8;
  localparam int unsigned FAIL_AGE_W = $clog2(FAIL_GRACE + 1);

  logic [NUM_REGIONS-1:0][FAIL_AGE_W-1:0] fail_age_q;
  logic [NUM_REGIONS-1:0]                 region_grace_over;
  logic [  2**PORT_W-1:0]                 port_lost_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_age_q <= '0;
    end else begin
      for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
        if (!port_failed[region]) begin
          fail_age_q[region] <= '0;
        end else if (!ing_snp_held_i[region] && !region_grace_over[region]) begin
          fail_age_q[region] <= fail_age_q[region] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      region_grace_over[region] = port_failed[region]
          && (fail_age_q[region] == FAIL_AGE_W'(FAIL_GRACE));
    end
  end

  assign port_lost_any = (2 ** PORT_W)'(region_grace_over);

  // Command intake
  logic cmd_port_ok;
  logic cmd_fire;

  assign cmd_port_ok = (trk_snp_cmd_i.port < cha_port_t'(NUM_PORTS));
  assign cmd_fire = trk_snp_cmd_valid_i && cmd_port_ok && port_ready_any[trk_snp_cmd_i.port];

  // Outbound queues, one a port; a failed region's queue is emptied every cycle
  logic       [NUM_PORTS-1:0]                    queue_valid;
  snp_entry_t [NUM_PORTS-1:0]                    queue_head;
  logic       [NUM_PORTS-1:0]                    port_sent;

  // Queue fill is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_PORTS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    snp_entry_t push_entry;

    assign push_entry.trk  = trk_snp_cmd_i.trk;
    assign push_entry.line = trk_snp_cmd_i.line;

    cha_fifo #(
        .T    (snp_entry_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush_i     (port_failed[port]),
        .push_valid_i(cmd_fire && (trk_snp_cmd_i.port == cha_port_t'(port))),
        .push_ready_o(snp_trk_port_ready_o[port]),
        .push_data_i (push_entry),
        .pop_valid_o (queue_valid[port]),
        .pop_ready_i (port_snp_ready_i[port] && port_open[port]),
        .pop_data_o  (queue_head[port]),
        .count_o     (queue_count[port])
    );

    assign port_snp_valid_o[port]  = queue_valid[port] && port_open[port];
    assign port_sent[port]         = port_snp_valid_o[port] && port_snp_ready_i[port];
    assign port_snp_o[port].opcode = (port == HOST_PORT) ? SNP_INVALIDATE : SNP_RECALL;
    assign port_snp_o[port].trk_id = TXN_ID_W'(queue_head[port].trk);
    assign port_snp_o[port].addr   = line_addr(queue_head[port].line);
  end

  // Answers and data beats
  logic rsp_snoop;
  logic rsp_from_failed;

  assign rsp_snoop = ing_snp_rsp_valid_q_i
      && ((ing_snp_rsp_q_i.opcode == RSP_SNP_ACK) || (ing_snp_rsp_q_i.opcode == RSP_SNP_ACK_DATA));
  assign rsp_from_failed = port_failed_any[ing_snp_rsp_q_i.port];

  // Outstanding snoop or recall, one a tracker
  logic      [NUM_TRACKERS-1:0]            out_valid_q;
  logic      [NUM_TRACKERS-1:0]            out_sent_q;
  cha_port_t [NUM_TRACKERS-1:0]            out_port_q;
  logic      [NUM_TRACKERS-1:0]            rsp_seen_q;
  logic      [NUM_TRACKERS-1:0]            rsp_data_q;
  logic      [NUM_TRACKERS-1:0][BEATS-1:0] beat_seen_q;
  logic      [NUM_TRACKERS-1:0]            rsp_match;
  logic      [NUM_TRACKERS-1:0]            complete;
  logic      [NUM_TRACKERS-1:0]            lost;
  logic      [NUM_TRACKERS-1:0]            recall_out;

  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_trk
    logic             start;
    logic [BEATS-1:0] beat_match;
    logic             seen_next;
    logic             data_next;
    logic [BEATS-1:0] beats_next;

    logic             sent_now;

    assign start = cmd_fire && (trk_snp_cmd_i.trk == cha_trk_t'(trk));

    // Note when the snoop leaves its port, because an answer to one still queued is unexpected
    always_comb begin
      sent_now = 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (port_sent[port] && (queue_head[port].trk == cha_trk_t'(trk))) sent_now = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_sent_q[trk] <= 1'b0;
      end else if (start || sent_now) begin
        out_sent_q[trk] <= sent_now;
      end
    end

    assign rsp_match[trk] = rsp_snoop
        && (ing_snp_rsp_q_i.trk == cha_trk_t'(trk))
        && out_valid_q[trk] && out_sent_q[trk]
        && (out_port_q[trk] == ing_snp_rsp_q_i.port) && !rsp_seen_q[trk];
    for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
      assign beat_match[bank] = dbuf_snp_beat_valid_q_i[bank]
          && (dbuf_snp_beat_slot_q_i[bank] == cha_trk_t'(trk)) && out_valid_q[trk];
    end
    assign recall_out[trk] = out_valid_q[trk] && (out_port_q[trk] != cha_port_t'(HOST_PORT));
    assign lost[trk] = recall_out[trk] && port_lost_any[out_port_q[trk]];

    always_comb begin
      seen_next = rsp_seen_q[trk] || rsp_match[trk];
      data_next = rsp_data_q[trk]
          || (rsp_match[trk] && (ing_snp_rsp_q_i.opcode == RSP_SNP_ACK_DATA));
      beats_next = beat_seen_q[trk] | beat_match;
    end

    assign complete[trk] = out_valid_q[trk] && !lost[trk] && seen_next
        && (!data_next || (&beats_next));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[trk] <= 1'b0;
        out_port_q[trk]  <= '0;
        rsp_seen_q[trk]  <= 1'b0;
        rsp_data_q[trk]  <= 1'b0;
        beat_seen_q[trk] <= '0;
      end else if (start) begin
        out_valid_q[trk] <= 1'b1;
        out_port_q[trk]  <= trk_snp_cmd_i.port;
        rsp_seen_q[trk]  <= 1'b0;
        rsp_data_q[trk]  <= 1'b0;
        beat_seen_q[trk] <= '0;
      end else if (complete[trk] || lost[trk]) begin
        out_valid_q[trk] <= 1'b0;
      end else if (out_valid_q[trk]) begin
        rsp_seen_q[trk]  <= seen_next;
        rsp_data_q[trk]  <= data_next;
        beat_seen_q[trk] <= beats_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snp_trk_done_o[trk]  <= 1'b0;
        snp_trk_dirty_o[trk] <= 1'b0;
        snp_trk_lost_o[trk]  <= 1'b0;
      end else begin
        snp_trk_done_o[trk]  <= complete[trk];
        snp_trk_dirty_o[trk] <= complete[trk] && data_next;
        snp_trk_lost_o[trk]  <= lost[trk];
      end
    end

    // Take beats until the answer says none are owed
    assign snp_ing_dat_expect_o[trk] = out_valid_q[trk] && out_sent_q[trk] && !(&beat_seen_q[trk])
        && !(rsp_seen_q[trk] && !rsp_data_q[trk]);
    assign snp_ing_dat_port_o[trk] = out_port_q[trk];
  end

  // Keep the line of the last snoop or recall of each tracker's transaction
  // A tracker's allocation forgets the line, so an answer to a tracker that sent no snoop in its
  // transaction is logged with address 0. The RAM read is bypassed when a snoop of the same
  // tracker is written in the cycle of the read.
  logic         [NUM_TRACKERS-1:0] line_known_q;
  cha_line_t                       line_read;
  logic                            line_bypass_q;
  cha_line_t                       line_bypass_value_q;
  logic                            err_known_q;
  logic                            unexpected;
  cha_err_rec_t                    err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_known_q <= '0;
    end else begin
      for (int unsigned trk = 0; trk < NUM_TRACKERS; trk++) begin
        if (cmd_fire && (trk_snp_cmd_i.trk == cha_trk_t'(trk))) begin
          line_known_q[trk] <= 1'b1;
        end else if (trk_snp_alloc_i[trk]) begin
          line_known_q[trk] <= 1'b0;
        end
      end
    end
  end

  cha_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(LINE_W)
  ) u_line (
      .clk      (clk),
      .rd_en_i  (rsp_snoop),
      .rd_addr_i(ing_snp_rsp_q_i.trk),
      .rd_data_o(line_read),
      .wr_en_i  (cmd_fire),
      .wr_addr_i(trk_snp_cmd_i.trk),
      .wr_data_i(trk_snp_cmd_i.line),
      .wr_mask_i('1)
  );

  // Report answers that nobody waits for
  assign unexpected = rsp_snoop && !rsp_from_failed && !(|rsp_match);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_err_valid_o <= 1'b0;
    end else begin
      snp_err_valid_o <= unexpected;
    end
  end

  always_ff @(posedge clk) begin
    if (unexpected) begin
      err_q.code <= ERR_UNEXP_RSP;
      err_q.port <= ing_snp_rsp_q_i.port;
      err_q.addr <= '0;
      err_q.txn_id <= TXN_ID_W'(ing_snp_rsp_q_i.trk);
      err_known_q <= line_known_q[ing_snp_rsp_q_i.trk]
          || (cmd_fire && (trk_snp_cmd_i.trk == ing_snp_rsp_q_i.trk));
      line_bypass_q <= cmd_fire && (trk_snp_cmd_i.trk == ing_snp_rsp_q_i.trk);
      line_bypass_value_q <= trk_snp_cmd_i.line;
    end
  end

  always_comb begin
    snp_err_o = err_q;
    if (err_known_q) begin
      snp_err_o.addr = line_addr(line_bypass_q ? line_bypass_value_q : line_read);
    end
  end

  // Timer limits. A timer starts the cycle after its wait does and the expiry is registered, so a
  // recall, whose wait starts as it is presented, counts two less than the timeout. A tracker wait
  // starts the cycle the response unit takes the message, one cycle before it is presented, so it
  // counts one less. Both also wait ANSWER_MARGIN more cycles, because an answer or beat taken at
  // the port just before the timeout needs up to five cycles to end the wait here; the expiry
  // then comes 6 cycles after the timeout, inside the 8 the interface allows. A held outbound
  // message ends its stall at the port itself and needs no margin.
  localparam int unsigned ANSWER_MARGIN = 6;
  localparam int unsigned TIMER_W = TIMEOUT_W + 1;

  logic [TIMER_W-1:0] recall_limit;
  logic [TIMER_W-1:0] wait_limit;
  logic [TIMER_W-1:0] stall_limit;

  assign recall_limit = TIMER_W'(reg_snp_timeout_i) + TIMER_W'(ANSWER_MARGIN - 2);
  assign wait_limit = TIMER_W'(reg_snp_timeout_i) + TIMER_W'(ANSWER_MARGIN - 1);
  assign stall_limit = (reg_snp_timeout_i > TIMEOUT_W'(1)) ? TIMER_W'(reg_snp_timeout_i - 1'b1) : '0;

  // Timers, one a tracker, for recalls and for other waits on a region
  logic [NUM_TRACKERS-1:0][NUM_REGIONS-1:0] expire_hit;

  for (genvar trk = 0; trk < NUM_TRACKERS; trk++) begin : g_timer
    logic                      waiting;
    cha_region_t               region;
    logic                      timer_active_q;
    cha_region_t               timer_region_q;
    logic                      timer_recall_q;
    logic        [TIMER_W-1:0] timer_q;
    logic                      timer_fired_q;
    logic                      restart;
    logic                      expire;

    assign waiting = recall_out[trk] || trk_snp_wait_valid_i[trk];
    assign region = recall_out[trk] ? out_port_q[trk][REGION_W-1:0] : trk_snp_wait_region_i[trk];
    assign restart = !timer_active_q || (timer_region_q != region)
        || (timer_recall_q != recall_out[trk]);
    assign expire = waiting && !restart && !timer_fired_q
        && (timer_q >= (timer_recall_q ? recall_limit : wait_limit));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_active_q <= 1'b0;
        timer_region_q <= '0;
        timer_recall_q <= 1'b0;
        timer_q <= '0;
        timer_fired_q <= 1'b0;
      end else if (!waiting) begin
        timer_active_q <= 1'b0;
        timer_q <= '0;
        timer_fired_q <= 1'b0;
      end else if (restart) begin
        timer_active_q <= 1'b1;
        timer_region_q <= region;
        timer_recall_q <= recall_out[trk];
        timer_q <= '0;
        timer_fired_q <= 1'b0;
      end else if (expire) begin
        timer_fired_q <= 1'b1;
      end else if (!timer_fired_q) begin
        timer_q <= timer_q + 1'b1;
      end
    end

    for (genvar reg_index = 0; reg_index < NUM_REGIONS; reg_index++) begin : g_region
      assign expire_hit[trk][reg_index] = expire && (timer_region_q == cha_region_t'(reg_index));
    end
  end

  // Expiry and idle per region
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    logic               expire_any;
    logic               recall_any;
    logic [TIMER_W-1:0] stall_timer_q;
    logic               stall_fired_q;
    logic               stall_expire;

    // Time a response or data beat that the region does not accept, from its first stalled cycle
    assign stall_expire = rsp_snp_stall_i[region] && !stall_fired_q && (stall_timer_q >= stall_limit);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stall_timer_q <= '0;
        stall_fired_q <= 1'b0;
      end else if (!rsp_snp_stall_i[region]) begin
        stall_timer_q <= '0;
        stall_fired_q <= 1'b0;
      end else if (stall_expire) begin
        stall_fired_q <= 1'b1;
      end else if (!stall_fired_q) begin
        stall_timer_q <= stall_timer_q + 1'b1;
      end
    end

    always_comb begin
      expire_any = 1'b0;
      recall_any = 1'b0;
      for (int unsigned trk = 0; trk < NUM_TRACKERS; trk++) begin
        expire_any |= expire_hit[trk][region];
        recall_any |= out_valid_q[trk] && (out_port_q[trk] == cha_port_t'(region));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snp_rcm_expire_o[region] <= 1'b0;
      end else begin
        snp_rcm_expire_o[region] <= (expire_any || stall_expire) && !port_failed[region];
      end
    end

    assign snp_rcm_idle_o[region] = !queue_valid[region] && !recall_any;
  end

endmodule
