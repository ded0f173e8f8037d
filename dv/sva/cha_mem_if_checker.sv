// Memory interface checker

module cha_mem_if_checker
  import cha_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 trk_mem_rd_valid_i,
    input cha_mem_rd_t                          trk_mem_rd_i,
    input logic                                 mem_trk_rd_ready_o,
    input logic                                 mem_trk_rd_done_valid_o,
    input cha_mem_rd_done_t                     mem_trk_rd_done_o,
    input logic                                 trk_mem_wr_valid_i,
    input cha_mem_wr_t                          trk_mem_wr_i,
    input logic                                 mem_trk_wr_ready_o,
    input logic                                 mem_trk_wr_done_valid_o,
    input cha_trk_t                             mem_trk_wr_done_slot_o,
    input logic                                 mem_dbuf_wr_valid_o,
    input cha_dbuf_wr_t                         mem_dbuf_wr_o,
    input logic                                 dbuf_mem_wr_ready_i,
    input logic                                 mem_dbuf_rd_valid_o,
    input cha_trk_t                             mem_dbuf_rd_slot_o,
    input logic             [       BEAT_W-1:0] mem_dbuf_rd_beat_o,
    input logic                                 dbuf_mem_rd_ready_i,
    input logic                                 dbuf_mem_rd_data_valid_i,
    input logic                                 axi_ar_valid_o,
    input logic                                 axi_ar_ready_i,
    input cha_axi_ax_t                          axi_ar_o,
    input logic                                 axi_r_valid_i,
    input logic                                 axi_r_ready_o,
    input cha_axi_r_t                           axi_r_i,
    input logic                                 axi_aw_valid_o,
    input logic                                 axi_aw_ready_i,
    input cha_axi_ax_t                          axi_aw_o,
    input logic                                 axi_w_valid_o,
    input logic                                 axi_w_ready_i,
    input cha_axi_w_t                           axi_w_o,
    input logic                                 axi_b_valid_i,
    input logic                                 axi_b_ready_o,
    input cha_axi_b_t                           axi_b_i,
    input logic             [ NUM_TRACKERS-1:0] r_error_q,
    input logic                                 mem_reg_error_o,
    input logic             [MEM_ERR_LANES-1:0] mem_err_valid_o,
    input cha_err_rec_t     [MEM_ERR_LANES-1:0] mem_err_o
);

  localparam int unsigned TABLE_DEPTH = 2 * WB_ISSUED;
  localparam int unsigned TABLE_W = $clog2(TABLE_DEPTH);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic rd_fire;
  logic wr_fire;

  assign ar_fire = axi_ar_valid_o && axi_ar_ready_i;
  assign r_fire  = axi_r_valid_i && axi_r_ready_o;
  assign aw_fire = axi_aw_valid_o && axi_aw_ready_i;
  assign w_fire  = axi_w_valid_o && axi_w_ready_i;
  assign b_fire  = axi_b_valid_i && axi_b_ready_o;
  assign rd_fire = trk_mem_rd_valid_i && mem_trk_rd_ready_o;
  assign wr_fire = trk_mem_wr_valid_i && mem_trk_wr_ready_o;

  // Track reads by tracker and by ARID
  logic        [NUM_TRACKERS-1:0]             requested_q;
  logic        [NUM_TRACKERS-1:0]             outstanding_q;
  logic        [NUM_TRACKERS-1:0][BEAT_W-1:0] r_beat_q;
  int unsigned                                inflight_q;
  cha_trk_t                                   ar_trk;
  cha_trk_t                                   r_trk;
  logic                                       r_last;

  assign ar_trk = cha_trk_t'(axi_ar_o.id);
  assign r_trk  = cha_trk_t'(axi_r_i.id);
  assign r_last = (r_beat_q[r_trk] == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= '0;
      outstanding_q <= '0;
      r_beat_q <= '0;
      inflight_q <= 0;
    end else begin
      if (rd_fire) requested_q[trk_mem_rd_i.trk] <= 1'b1;
      if (mem_trk_rd_done_valid_o) requested_q[mem_trk_rd_done_o.trk] <= 1'b0;
      if (ar_fire) outstanding_q[ar_trk] <= 1'b1;
      if (r_fire && r_last) outstanding_q[r_trk] <= 1'b0;
      if (r_fire) r_beat_q[r_trk] <= r_last ? '0 : r_beat_q[r_trk] + 1'b1;
      inflight_q <= inflight_q + (ar_fire ? 1 : 0) - ((r_fire && r_last) ? 1 : 0);
    end
  end

  // Track copies by slot
  logic [NUM_TRACKERS-1:0] copying_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copying_q <= '0;
    end else begin
      if (wr_fire) copying_q[trk_mem_wr_i.slot] <= 1'b1;
      if (mem_trk_wr_done_valid_o) copying_q[mem_trk_wr_done_slot_o] <= 1'b0;
    end
  end

  copy_slot_unique :
  assert property (wr_fire |-> !copying_q[trk_mem_wr_i.slot]);
  copy_done_slot :
  assert property (mem_trk_wr_done_valid_o |-> copying_q[mem_trk_wr_done_slot_o]);

  // Count write copies and AXI writes
  int unsigned copies_q;
  int unsigned aw_pending_q;
  int unsigned w_lines_q;
  logic [BEAT_W-1:0] w_beat_q;
  cha_line_t [TABLE_DEPTH-1:0] aw_line_q;
  logic [TABLE_W-1:0] aw_head_q;
  logic [TABLE_W-1:0] aw_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copies_q <= 0;
      aw_pending_q <= 0;
      w_lines_q <= 0;
      w_beat_q <= '0;
      aw_head_q <= '0;
      aw_tail_q <= '0;
    end else begin
      copies_q <= copies_q + (wr_fire ? 1 : 0) - (mem_trk_wr_done_valid_o ? 1 : 0);
      aw_pending_q <= aw_pending_q + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
      if (w_fire) w_beat_q <= axi_w_o.last ? '0 : w_beat_q + 1'b1;
      w_lines_q <= w_lines_q + ((w_fire && axi_w_o.last) ? 1 : 0) - (b_fire ? 1 : 0);
      if (aw_fire) begin
        aw_line_q[aw_tail_q] <= axi_aw_o.addr[ADDR_W-1:OFFSET_W];
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (b_fire) aw_head_q <= aw_head_q + 1'b1;
    end
  end

  function automatic logic line_awaits_b(cha_line_t line);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < TABLE_DEPTH; index++) begin
      if ((TABLE_W'(index - aw_head_q) < TABLE_W'(aw_tail_q - aw_head_q)) &&
          (aw_line_q[index] == line)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Valid and payload hold until taken
  ar_stable :
  assert property (axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(axi_ar_o));
  aw_stable :
  assert property (axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(axi_aw_o));
  w_stable :
  assert property (axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(axi_w_o));
  dbuf_wr_stable :
  assert property (mem_dbuf_wr_valid_o && !dbuf_mem_wr_ready_i |=> mem_dbuf_wr_valid_o && $stable(
      mem_dbuf_wr_o
  ));
  dbuf_rd_stable :
  assert property (mem_dbuf_rd_valid_o && !dbuf_mem_rd_ready_i |=> mem_dbuf_rd_valid_o && $stable(
      mem_dbuf_rd_slot_o
  ) && $stable(
      mem_dbuf_rd_beat_o
  ));

  // Burst shape
  ar_shape :
  assert property (axi_ar_valid_o |-> (axi_ar_o.len == AXI_LINE_LEN) &&
                             (axi_ar_o.size == AXI_BEAT_SIZE) &&
                             (axi_ar_o.burst == AXI_BURST_INCR) &&
                             (axi_ar_o.addr[OFFSET_W-1:0] == '0));
  aw_shape :
  assert property (axi_aw_valid_o |-> (axi_aw_o.id == AXI_WRITE_ID) &&
                             (axi_aw_o.len == AXI_LINE_LEN) && (axi_aw_o.size == AXI_BEAT_SIZE) &&
                             (axi_aw_o.burst == AXI_BURST_INCR) &&
                             (axi_aw_o.addr[OFFSET_W-1:0] == '0));
  w_last :
  assert property (axi_w_valid_o |-> (axi_w_o.last == (w_beat_q == BEAT_W'(BEATS - 1))));

  // Read IDs and the in-flight limit
  arid_unique :
  assert property (ar_fire |-> !outstanding_q[ar_trk]);
  arid_requested :
  assert property (ar_fire |-> requested_q[ar_trk]);
  inflight_limit :
  assert property (inflight_q <= MEM_READS);
  read_request_unique :
  assert property (rd_fire |-> !requested_q[trk_mem_rd_i.trk]);
  read_done_known :
  assert property (mem_trk_rd_done_valid_o |-> requested_q[mem_trk_rd_done_o.trk]);
  r_known_id :
  assert property (axi_r_valid_i |-> outstanding_q[r_trk]);
  r_last_flag :
  assert property (axi_r_valid_i |-> (axi_r_i.last == r_last));

  // Enable every byte of memory data, or none for the mark after the last beat of a failed read
  dbuf_wr_bytes :
  assert property (mem_dbuf_wr_valid_o |-> (mem_dbuf_wr_o.byte_en == '1) ||
                   (mem_dbuf_wr_o.byte_en == '0));
  mark_after_last :
  assert property (mem_dbuf_wr_valid_o && dbuf_mem_wr_ready_i && (mem_dbuf_wr_o.byte_en == '0) |->
                   (mem_dbuf_wr_o.beat == BEAT_W'(BEATS - 1)));

  // Writes
  copy_done_known :
  assert property (mem_trk_wr_done_valid_o |-> (copies_q != 0));
  b_known :
  assert property (axi_b_valid_i |-> (aw_pending_q != 0) && (w_lines_q != 0));
  issued_limit :
  assert property (aw_pending_q <= WB_ISSUED);
  dbuf_read_returns :
  assert property (mem_dbuf_rd_valid_o && dbuf_mem_rd_ready_i |=> dbuf_mem_rd_data_valid_i);

  // A read that found its line issued and waiting for B is sent only after that B
  logic [NUM_TRACKERS-1:0] read_behind_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_behind_write_q <= '0;
    end else if (rd_fire) begin
      read_behind_write_q[trk_mem_rd_i.trk] <= line_awaits_b(trk_mem_rd_i.line);
    end
  end

  read_after_write :
  assert property (ar_fire && read_behind_write_q[ar_trk] |-> !line_awaits_b(
      axi_ar_o.addr[ADDR_W-1:OFFSET_W]
  ));

  // Errors are logged with a memory code on their own lane
  err_read_code :
  assert property (mem_err_valid_o[MEM_LANE_READ] |->
                   (mem_err_o[MEM_LANE_READ].code == ERR_MEM_RRESP) ||
                   (mem_err_o[MEM_LANE_READ].code == ERR_MEM_POISON));
  err_write_code :
  assert property (mem_err_valid_o[MEM_LANE_WRITE] |->
                   (mem_err_o[MEM_LANE_WRITE].code == ERR_MEM_BRESP));
  reg_error_logged :
  assert property (mem_reg_error_o |-> mem_err_valid_o[MEM_LANE_WRITE] ||
                   (mem_err_valid_o[MEM_LANE_READ] &&
                    (mem_err_o[MEM_LANE_READ].code == ERR_MEM_RRESP)));

  // Every R beat with an error or poison and every B error has its record a cycle later
  err_read_logged :
  assert property (axi_r_valid_i && axi_r_ready_o &&
                   (((axi_r_i.resp != AXI_RESP_OKAY) && !r_error_q[cha_trk_t'(axi_r_i.id)]) ||
                    (axi_r_i.poison != '0)) |=> mem_err_valid_o[MEM_LANE_READ]);
  err_write_logged :
  assert property (axi_b_valid_i && axi_b_ready_o && (axi_b_i.resp != AXI_RESP_OKAY) &&
                   (u_wb_buffer.issued_count_q != '0) |=> mem_err_valid_o[MEM_LANE_WRITE]);

  // Queues inside the unit never overflow
  read_queue_room :
  assert property (u_read_queue.queue_push |-> u_read_queue.unused_queue_push_ready);
  hold_queue_room :
  assert property (u_read_queue.hold_push |-> u_read_queue.unused_hold_push_ready);
  read_inflight_count :
  assert property (int'(u_read_queue.inflight_q) <= MEM_READS);
  order_room :
  assert property (u_wb_buffer.copy_alloc |-> u_wb_buffer.unused_order_push_ready);
  issued_count :
  assert property (int'(u_wb_buffer.issued_count_q) <= WB_ISSUED);

  // A copy goes into one unissued entry, and never into the one being sent
  merge_unique :
  assert property ($onehot0(u_wb_buffer.merge_match));
  copy_target_unissued :
  assert property (u_wb_buffer.copy_load |->
                   !(u_wb_buffer.entry_valid_q[u_wb_buffer.copy_target] &&
                     u_wb_buffer.entry_issued_q[u_wb_buffer.copy_target]));
  issue_not_busy :
  assert property (u_wb_buffer.issue_select |-> !u_wb_buffer.entry_busy[u_wb_buffer.order_head]);
  wb_no_read_during_write :
  assert property (!(u_wb_buffer.w_read && u_wb_buffer.fill_valid &&
                     ({u_wb_buffer.wpend_head, u_wb_buffer.w_beat_q} == u_wb_buffer.fill_addr)));

  // Known control outputs
  outputs_known :
  assert property (!$isunknown(
      {
        axi_ar_valid_o,
        axi_aw_valid_o,
        axi_w_valid_o,
        axi_r_ready_o,
        axi_b_ready_o,
        mem_trk_rd_ready_o,
        mem_trk_wr_ready_o,
        mem_trk_rd_done_valid_o,
        mem_trk_wr_done_valid_o,
        mem_dbuf_wr_valid_o,
        mem_dbuf_rd_valid_o,
        mem_err_valid_o,
        mem_reg_error_o
      }
  ));

endmodule

bind cha_mem_if cha_mem_if_checker u_cha_mem_if_checker (.*);
