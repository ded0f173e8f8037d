// Memory interface

module cha_mem_if
  import cha_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Tracker reads
  input  logic             trk_mem_rd_valid_i,
  input  cha_mem_rd_t      trk_mem_rd_i,
  output logic             mem_trk_rd_ready_o,
  output logic             mem_trk_rd_done_valid_o,
  output cha_mem_rd_done_t mem_trk_rd_done_o,

  // Tracker writes
  input  logic        trk_mem_wr_valid_i,
  input  cha_mem_wr_t trk_mem_wr_i,
  output logic        mem_trk_wr_ready_o,
  output logic        mem_trk_wr_done_valid_o,
  output cha_trk_t    mem_trk_wr_done_slot_o,

  // Data buffer
  output logic                      mem_dbuf_wr_valid_o,
  output cha_dbuf_wr_t              mem_dbuf_wr_o,
  input  logic                      dbuf_mem_wr_ready_i,
  output logic                      mem_dbuf_rd_valid_o,
  output cha_trk_t                  mem_dbuf_rd_slot_o,
  output logic         [BEAT_W-1:0] mem_dbuf_rd_beat_o,
  input  logic                      dbuf_mem_rd_ready_i,
  input  logic                      dbuf_mem_rd_data_valid_i,
  input  cha_dbuf_rd_t              dbuf_mem_rd_data_i,

  // AXI5 manager
  output logic        axi_ar_valid_o,
  input  logic        axi_ar_ready_i,
  output cha_axi_ax_t axi_ar_o,
  input  logic        axi_r_valid_i,
  output logic        axi_r_ready_o,
  // RLAST goes unused because the beat count of each ID marks the last beat
  // verilator lint_off UNUSEDSIGNAL
  input  cha_axi_r_t  axi_r_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic        axi_aw_valid_o,
  input  logic        axi_aw_ready_i,
  output cha_axi_ax_t axi_aw_o,
  output logic        axi_w_valid_o,
  input  logic        axi_w_ready_i,
  output cha_axi_w_t  axi_w_o,
  input  logic        axi_b_valid_i,
  output logic        axi_b_ready_o,
  input  cha_axi_b_t  axi_b_i,

  // Requester of each tracker, for the error log
  input cha_port_t [NUM_TRACKERS-1:0]               trk_mem_port_i,
  input logic      [NUM_TRACKERS-1:0][TXN_ID_W-1:0] ing_mem_txn_id_i,

  // Errors
  output logic                              mem_reg_error_o,
  output logic         [MEM_ERR_LANES-1:0] mem_err_valid_o,
  output cha_err_rec_t [MEM_ERR_LANES-1:0] mem_err_o
);

  localparam int unsigned R_DEPTH = 2;
  localparam int unsigned R_COUNT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned PROBES = 2;
  localparam int unsigned PROBE_NEW = 0;
  localparam int unsigned PROBE_HOLD = 1;
  localparam int unsigned CLEAR_W = $clog2(SF_SETS + 1);

  typedef struct packed {
    cha_trk_t            trk;
    logic [BEAT_W-1:0]   beat;
    logic                last;
    logic                error;
    logic                mark;
    logic [POISON_W-1:0] poison;
    logic [DATA_W-1:0]   data;
  } r_beat_t;

  // Stay closed through the filter clear after reset
  // The count matches the snoop filter's clear of one set a cycle, which is not on this port list.
  logic [CLEAR_W-1:0] clear_count_q;
  logic               port_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_count_q <= '0;
      port_open_q   <= 1'b0;
    end else if (!port_open_q) begin
      clear_count_q <= clear_count_q + 1'b1;
      port_open_q   <= (clear_count_q == CLEAR_W'(SF_SETS - 1));
    end
  end

  // Queue reads and drive AR
  cha_line_t new_probe_line;
  cha_line_t hold_probe_line;
  logic [PROBES-1:0] probe_hit;
  logic r_retire;

  cha_mem_read_queue u_read_queue (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_valid_i       (trk_mem_rd_valid_i),
    .rd_i             (trk_mem_rd_i),
    .rd_ready_o       (mem_trk_rd_ready_o),
    .new_probe_line_o (new_probe_line),
    .new_probe_hit_i  (probe_hit[PROBE_NEW]),
    .hold_probe_line_o(hold_probe_line),
    .hold_probe_hit_i (probe_hit[PROBE_HOLD]),
    .rd_retire_i      (r_retire),
    .ar_valid_o       (axi_ar_valid_o),
    .ar_ready_i       (axi_ar_ready_i),
    .ar_o             (axi_ar_o)
  );

  // Keep each read's line for the error log
  cha_line_t [NUM_TRACKERS-1:0] read_line_q;

  always_ff @(posedge clk) begin
    for (int unsigned trk = 0; trk < NUM_TRACKERS; trk++) begin
      if (trk_mem_rd_valid_i && mem_trk_rd_ready_o && (trk_mem_rd_i.trk == cha_trk_t'(trk))) begin
        read_line_q[trk] <= trk_mem_rd_i.line;
      end
    end
  end

  // Count R beats per ID
  logic     [NUM_TRACKERS-1:0][BEAT_W-1:0] r_count_q;
  logic     [NUM_TRACKERS-1:0]             r_error_q;
  logic                                    r_line_error;
  cha_trk_t                                r_trk;
  logic                                    r_fire;
  logic                                    r_beat_error;
  logic                                    r_beat_poison;
  logic                                    r_first_error;
  logic                                    r_last;
  r_beat_t                                 r_push;

  assign r_trk = cha_trk_t'(axi_r_i.id);
  assign r_fire = axi_r_valid_i && axi_r_ready_o;
  assign r_beat_error = (axi_r_i.resp != AXI_RESP_OKAY);
  assign r_beat_poison = (axi_r_i.poison != '0);
  assign r_first_error = r_beat_error && !r_error_q[r_trk];
  assign r_last = (r_count_q[r_trk] == BEAT_W'(BEATS - 1));
  assign r_retire = r_fire && r_last;
  assign r_line_error = r_error_q[r_trk] || r_beat_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_count_q <= '0;
      r_error_q <= '0;
    end else if (r_fire) begin
      r_count_q[r_trk] <= r_last ? '0 : r_count_q[r_trk] + 1'b1;
      r_error_q[r_trk] <= !r_last && r_line_error;
    end
  end

  assign r_push.trk = r_trk;
  assign r_push.beat = r_count_q[r_trk];
  assign r_push.last = r_last;
  assign r_push.error = r_line_error;
  assign r_push.mark = r_last && r_line_error;
  assign r_push.poison = r_beat_error ? '1 : axi_r_i.poison;
  assign r_push.data = axi_r_i.data;

  // Buffer R beats ahead of the data buffer
  // RREADY comes from registers alone, so it never waits on the data buffer arbitration.
  logic                    r_pop_valid;
  r_beat_t                 r_head;
  logic                    r_room;
  logic                    r_log;
  logic                    r_pop;
  logic                    r_write_fire;
  logic                    mark_q;

  logic    [R_COUNT_W-1:0] unused_r_count;

  cha_fifo #(
    .T    (r_beat_t),
    .DEPTH(R_DEPTH)
  ) u_r_beats (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_i     (1'b0),
    .push_valid_i(axi_r_valid_i && port_open_q),
    .push_ready_o(r_room),
    .push_data_i (r_push),
    .pop_valid_o (r_pop_valid),
    .pop_ready_i (r_pop),
    .pop_data_o  (r_head),
    .count_o     (unused_r_count)
  );

  assign axi_r_ready_o = r_room && port_open_q;

  // Mark the slot after the last beat of a read with an RRESP error
  // The mark is a write that enables no byte. The data buffer then sends the line to the
  // requester fully poisoned, while a copy to memory keeps the line's own poison bits.
  assign r_write_fire = r_pop_valid && dbuf_mem_wr_ready_i;
  assign r_pop = r_write_fire && (mark_q || !r_head.mark);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else if (r_write_fire) begin
      mark_q <= !mark_q && r_head.mark;
    end
  end

  assign mem_dbuf_wr_valid_o = r_pop_valid;
  assign mem_dbuf_wr_o.slot = r_head.trk;
  assign mem_dbuf_wr_o.beat = r_head.beat;
  assign mem_dbuf_wr_o.byte_en = mark_q ? '0 : '1;
  assign mem_dbuf_wr_o.poison = r_head.poison;
  assign mem_dbuf_wr_o.data = r_head.data;

  // Report the read once its last beat is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_trk_rd_done_valid_o <= 1'b0;
    end else begin
      mem_trk_rd_done_valid_o <= r_pop && r_head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (r_pop && r_head.last) begin
      mem_trk_rd_done_o.trk   <= r_head.trk;
      mem_trk_rd_done_o.error <= r_head.error;
    end
  end

  // Buffer and issue writes
  logic                   b_error_valid;
  cha_line_t              b_error_line;
  cha_port_t              b_error_port;
  logic    [TXN_ID_W-1:0] b_error_txn_id;

  cha_line_t [PROBES-1:0] probe_line;

  assign probe_line[PROBE_NEW]  = new_probe_line;
  assign probe_line[PROBE_HOLD] = hold_probe_line;

  cha_mem_wb_buffer #(
    .PROBES(PROBES)
  ) u_wb_buffer (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wr_valid_i          (trk_mem_wr_valid_i),
    .wr_i                (trk_mem_wr_i),
    .wr_port_i           (trk_mem_port_i[trk_mem_wr_i.slot]),
    .wr_txn_id_i         (ing_mem_txn_id_i[trk_mem_wr_i.slot]),
    .wr_ready_o          (mem_trk_wr_ready_o),
    .wr_done_valid_o     (mem_trk_wr_done_valid_o),
    .wr_done_slot_o      (mem_trk_wr_done_slot_o),
    .dbuf_rd_valid_o     (mem_dbuf_rd_valid_o),
    .dbuf_rd_slot_o      (mem_dbuf_rd_slot_o),
    .dbuf_rd_beat_o      (mem_dbuf_rd_beat_o),
    .dbuf_rd_ready_i     (dbuf_mem_rd_ready_i),
    .dbuf_rd_data_valid_i(dbuf_mem_rd_data_valid_i),
    .dbuf_rd_data_i      (dbuf_mem_rd_data_i),
    .aw_valid_o          (axi_aw_valid_o),
    .aw_ready_i          (axi_aw_ready_i),
    .aw_o                (axi_aw_o),
    .w_valid_o           (axi_w_valid_o),
    .w_ready_i           (axi_w_ready_i),
    .w_o                 (axi_w_o),
    .b_valid_i           (axi_b_valid_i),
    .b_ready_o           (axi_b_ready_o),
    .b_i                 (axi_b_i),
    .b_allow_i           (port_open_q),
    .b_error_valid_o     (b_error_valid),
    .b_error_line_o      (b_error_line),
    .b_error_port_o      (b_error_port),
    .b_error_txn_id_o    (b_error_txn_id),
    .probe_line_i        (probe_line),
    .probe_hit_o         (probe_hit)
  );

  // Send the R and B error records on their own lanes
  // The requester's port and ID are read from the tables at the beat, since a tracker keeps its
  // request until its read has returned.
  assign r_log = r_fire && (r_first_error || r_beat_poison);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_err_valid_o <= '0;
      mem_reg_error_o <= 1'b0;
    end else begin
      mem_err_valid_o[MEM_LANE_READ] <= r_log;
      mem_err_valid_o[MEM_LANE_WRITE] <= b_error_valid;
      mem_reg_error_o <= b_error_valid || (r_fire && r_first_error);
    end
  end

  always_ff @(posedge clk) begin
    if (r_log) begin
      mem_err_o[MEM_LANE_READ].code   <= r_first_error ? ERR_MEM_RRESP : ERR_MEM_POISON;
      mem_err_o[MEM_LANE_READ].port   <= trk_mem_port_i[r_trk];
      mem_err_o[MEM_LANE_READ].addr   <= line_addr(read_line_q[r_trk]);
      mem_err_o[MEM_LANE_READ].txn_id <= ing_mem_txn_id_i[r_trk];
    end
    if (b_error_valid) begin
      mem_err_o[MEM_LANE_WRITE].code   <= ERR_MEM_BRESP;
      mem_err_o[MEM_LANE_WRITE].port   <= b_error_port;
      mem_err_o[MEM_LANE_WRITE].addr   <= line_addr(b_error_line);
      mem_err_o[MEM_LANE_WRITE].txn_id <= b_error_txn_id;
    end
  end

endmodule
