// Memory read queue and AR issue

module cha_mem_read_queue
  import cha_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 16,
  parameter int unsigned HOLD_DEPTH  = 16
) (
  input logic clk,
  input logic rst_n,

  // Read requests
  input  logic        rd_valid_i,
  input  cha_mem_rd_t rd_i,
  output logic        rd_ready_o,

  // Hazard probes into the writeback buffer
  output cha_line_t new_probe_line_o,
  input  logic      new_probe_hit_i,
  output cha_line_t hold_probe_line_o,
  input  logic      hold_probe_hit_i,

  // Last R beat accepted
  input logic rd_retire_i,

  // AR channel
  output logic        ar_valid_o,
  input  logic        ar_ready_i,
  output cha_axi_ax_t ar_o
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(MEM_READS + 1);

  logic                            rd_fire;
  logic                            stage_valid_q;
  logic                            stage_hazard_q;
  cha_mem_rd_t                     stage_q;
  logic                            queue_push;
  logic                            queue_pop_valid;
  logic                            queue_pop;
  cha_mem_rd_t                     queue_head;
  logic        [QUEUE_COUNT_W-1:0] queue_count;
  logic                            hold_push;
  logic                            hold_pop_valid;
  logic                            hold_pop;
  cha_mem_rd_t                     hold_head;
  logic        [ HOLD_COUNT_W-1:0] hold_count;
  logic                            hold_clear_q;
  logic                            ar_free;
  logic                            ar_room;
  logic                            issue_hold;
  logic                            issue_queue;
  logic                            issue_stage;
  logic                            direct_ok;
  logic                            issue_direct;
  logic                            ar_load;
  cha_mem_rd_t                     ar_source;
  logic                            ar_valid_q;
  cha_axi_ax_t                     ar_q;
  logic        [   INFLIGHT_W-1:0] inflight_q;
  logic                            rd_ready_q;
  logic                            unused_queue_push_ready;
  logic                            unused_hold_push_ready;

  assign rd_fire = rd_valid_i && rd_ready_o;
  assign new_probe_line_o = rd_i.line;
  assign hold_probe_line_o = hold_head.line;

  // Choose the AR source: released hold, queue, staged read, new read
  // Everything but the new read's line compare comes from registers, and that compare only
  // decides the AR valid flop and the stage flags.
  assign ar_free = !ar_valid_q || ar_ready_i;
  assign ar_room = (inflight_q != INFLIGHT_W'(MEM_READS));
  assign issue_hold = ar_free && ar_room && hold_pop_valid && hold_clear_q;
  assign issue_queue = ar_free && ar_room && !issue_hold && queue_pop_valid;
  assign issue_stage = ar_free && ar_room && !issue_hold && !queue_pop_valid && stage_valid_q &&
                       !stage_hazard_q;
  assign direct_ok = ar_free && ar_room && !issue_hold && !queue_pop_valid &&
                     !(stage_valid_q && !stage_hazard_q);
  assign issue_direct = direct_ok && rd_fire && !new_probe_hit_i;
  assign ar_load = issue_hold || issue_queue || issue_stage || issue_direct;

  always_comb begin
    if (issue_hold) ar_source = hold_head;
    else if (issue_queue) ar_source = queue_head;
    else if (issue_stage) ar_source = stage_q;
    else ar_source = rd_i;
  end

  // Stage every new read that does not go straight to AR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q  <= 1'b0;
      stage_hazard_q <= 1'b0;
    end else begin
      stage_valid_q <= rd_fire && !issue_direct;
      if (rd_fire) stage_hazard_q <= new_probe_hit_i;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) stage_q <= rd_i;
  end

  // Queue the staged read if it did not issue
  assign queue_push = stage_valid_q && !stage_hazard_q && !issue_stage;
  assign queue_pop  = issue_queue;
  assign hold_push  = stage_valid_q && stage_hazard_q;
  assign hold_pop   = issue_hold;

  cha_fifo #(
    .T    (cha_mem_rd_t),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_i     (1'b0),
    .push_valid_i(queue_push),
    .push_ready_o(unused_queue_push_ready),
    .push_data_i (stage_q),
    .pop_valid_o (queue_pop_valid),
    .pop_ready_i (queue_pop),
    .pop_data_o  (queue_head),
    .count_o     (queue_count)
  );

  cha_fifo #(
    .T    (cha_mem_rd_t),
    .DEPTH(HOLD_DEPTH)
  ) u_hold (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_i     (1'b0),
    .push_valid_i(hold_push),
    .push_ready_o(unused_hold_push_ready),
    .push_data_i (stage_q),
    .pop_valid_o (hold_pop_valid),
    .pop_ready_i (hold_pop),
    .pop_data_o  (hold_head),
    .count_o     (hold_count)
  );

  // Check the hold head against pending writes
  // The probe result is registered to keep the 48-entry compare off the AR path. A new head
  // is always checked afresh, so the flag is dropped in the cycle the head leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_clear_q <= 1'b0;
    end else begin
      hold_clear_q <= hold_pop_valid && !hold_pop && !hold_probe_hit_i;
    end
  end

  // Register AR
  // The address is loaded whenever AR is free, so its enable does not wait for the compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_free) begin
      ar_q.id <= AXI_ID_W'(ar_source.trk);
      ar_q.addr <= line_addr(ar_source.line);
      ar_q.len <= AXI_LINE_LEN;
      ar_q.size <= AXI_BEAT_SIZE;
      ar_q.burst <= AXI_BURST_INCR;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // Count reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (ar_load != rd_retire_i) begin
      inflight_q <= ar_load ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  // Accept while both queues can still take the staged read and one more
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ready_q <= 1'b0;
    end else begin
      rd_ready_q <= (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH - 2)) &&
                    (hold_count < HOLD_COUNT_W'(HOLD_DEPTH - 2));
    end
  end

  assign rd_ready_o = rd_ready_q;

endmodule
