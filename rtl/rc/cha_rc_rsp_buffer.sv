// Accelerator response buffer

module cha_rc_rsp_buffer
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    localparam int unsigned FREE_W = $clog2(RC_CDC_DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush_i,
    input  logic                         rsp_valid_i,
    input  cha_rc_acc_rsp_t              rsp_i,
    output logic                         out_valid_o,
    output cha_rc_acc_rsp_t              out_o,
    input  logic            [FREE_W-1:0] out_free_i,
    output logic                         empty_o
);

  localparam int unsigned RSP_W = $bits(cha_rc_acc_rsp_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(RC_TAGS + 1);

  logic                            write;
  logic                            queue_valid;
  cha_rc_tag_t                     queue_head;
  // The queue's room and count are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                            queue_ready;
  logic        [QUEUE_COUNT_W-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                            read_issue;
  logic                            read_pending_q;
  logic        [        RSP_W-1:0] read_data;

  // Store each response at its tag
  assign write = rsp_valid_i && !flush_i;

  cha_ram_1r1w #(
      .DEPTH(RC_TAGS),
      .WIDTH(RSP_W)
  ) u_ram (
      .clk      (clk),
      .rd_en_i  (read_issue),
      .rd_addr_i(queue_head),
      .rd_data_o(read_data),
      .wr_en_i  (write),
      .wr_addr_i(rsp_i.tag),
      .wr_data_i(rsp_i),
      .wr_mask_i('1)
  );

  // Keep the tags in order of arrival
  cha_fifo #(
      .T    (cha_rc_tag_t),
      .DEPTH(RC_TAGS)
  ) u_tag_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (flush_i),
      .push_valid_i(write),
      .push_ready_o(queue_ready),
      .push_data_i (rsp_i.tag),
      .pop_valid_o (queue_valid),
      .pop_ready_i (read_issue),
      .pop_data_o  (queue_head),
      .count_o     (queue_count)
  );

  // Read the oldest response when the crossing has room for it and the read before it
  assign read_issue = queue_valid && !flush_i && (out_free_i > FREE_W'(read_pending_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
    end
  end

  assign out_valid_o = read_pending_q && !flush_i;
  assign out_o = cha_rc_acc_rsp_t'(read_data);
  assign empty_o = !queue_valid && !read_pending_q;

endmodule
