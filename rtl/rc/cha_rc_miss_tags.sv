// Region cache per-tag request store

module cha_rc_miss_tags
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New request entering the pipeline
    input logic            pipe_miss_new_valid_s0_i,
    input cha_rc_acc_req_t pipe_miss_new_req_s0_i,

    // Payload of a waiting request, read in S0
    input  logic            miss_tags_rd_en_s0_i,
    input  cha_rc_tag_t     miss_tags_rd_tag_s0_i,
    output cha_rc_payload_t tags_pipe_payload_s1_o,

    // Per-tag fields
    output logic        [RC_TAGS-1:0] tags_miss_beat_o,
    output logic        [RC_TAGS-1:0] tags_miss_store_o,
    output cha_rc_tag_t [RC_TAGS-1:0] tags_miss_next_o,

    // Link writes of the waiting lists
    input logic        miss_tags_link_en_i,
    input cha_rc_tag_t miss_tags_link_tag_i,
    input cha_rc_tag_t miss_tags_link_next_i,

    // Keep the parked list
    input  logic        miss_tags_park_i,
    input  logic        miss_tags_unpark_i,
    input  cha_rc_tag_t miss_tags_park_tag_i,
    output logic        tags_miss_parked_o,
    output cha_rc_tag_t tags_miss_park_head_o,
    output cha_line_t   tags_miss_park_line_o,
    input  cha_line_t   pipe_tags_lookup_line_s1_i,
    output logic        tags_pipe_park_hit_s1_o
);

  // Store the payload
  cha_rc_payload_t new_payload;

  assign new_payload.byte_en = pipe_miss_new_req_s0_i.byte_en;
  assign new_payload.data = pipe_miss_new_req_s0_i.data;

  cha_ram_1r1w #(
      .DEPTH(RC_TAGS),
      .WIDTH($bits(cha_rc_payload_t))
  ) u_payload_ram (
      .clk      (clk),
      .rd_en_i  (miss_tags_rd_en_s0_i),
      .rd_addr_i(miss_tags_rd_tag_s0_i),
      .rd_data_o(tags_pipe_payload_s1_o),
      .wr_en_i  (pipe_miss_new_valid_s0_i),
      .wr_addr_i(pipe_miss_new_req_s0_i.tag),
      .wr_data_i(new_payload),
      .wr_mask_i('1)
  );

  // Keep the line, beat and opcode of every tag
  cha_line_t [RC_TAGS-1:0] line_q;
  logic [RC_TAGS-1:0] beat_q;
  logic [RC_TAGS-1:0] store_q;
  cha_rc_tag_t [RC_TAGS-1:0] next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q  <= '0;
      beat_q  <= '0;
      store_q <= '0;
    end else if (pipe_miss_new_valid_s0_i) begin
      line_q[pipe_miss_new_req_s0_i.tag]  <= rc_addr_line(pipe_miss_new_req_s0_i.addr);
      beat_q[pipe_miss_new_req_s0_i.tag]  <= rc_addr_beat(pipe_miss_new_req_s0_i.addr);
      store_q[pipe_miss_new_req_s0_i.tag] <= (pipe_miss_new_req_s0_i.opcode == ACC_STORE);
    end
  end

  // Link a parked request behind the tail, or a waiter behind its entry's tail
  logic [RC_TAGS-1:0] parked_q;
  cha_rc_tag_t park_head_q;
  cha_rc_tag_t park_tail_q;
  logic park_link;

  assign park_link = miss_tags_park_i && (parked_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (park_link) begin
      next_q[park_tail_q] <= miss_tags_park_tag_i;
    end else if (miss_tags_link_en_i) begin
      next_q[miss_tags_link_tag_i] <= miss_tags_link_next_i;
    end
  end

  assign tags_miss_beat_o  = beat_q;
  assign tags_miss_store_o = store_q;
  assign tags_miss_next_o  = next_q;

  // Keep the parked list

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
      park_head_q <= '0;
      park_tail_q <= '0;
    end else if (miss_tags_park_i) begin
      parked_q[miss_tags_park_tag_i] <= 1'b1;
      park_tail_q <= miss_tags_park_tag_i;
      if (parked_q == '0) park_head_q <= miss_tags_park_tag_i;
    end else if (miss_tags_unpark_i) begin
      parked_q[park_head_q] <= 1'b0;
      park_head_q <= next_q[park_head_q];
    end
  end

  assign tags_miss_parked_o = (parked_q != '0);
  assign tags_miss_park_head_o = park_head_q;
  assign tags_miss_park_line_o = line_q[park_head_q];

  // Compare the line in S1 with every parked request
  always_comb begin
    tags_pipe_park_hit_s1_o = 1'b0;
    for (int unsigned tag = 0; tag < RC_TAGS; tag++) begin
      if (parked_q[tag] && (line_q[tag] == pipe_tags_lookup_line_s1_i))
        tags_pipe_park_hit_s1_o = 1'b1;
    end
  end

endmodule
