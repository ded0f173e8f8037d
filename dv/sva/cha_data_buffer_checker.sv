// Data buffer checker

module cha_data_buffer_checker
  import cha_pkg::*;
(
  input logic                                                 clk,
  input logic                                                 rst_n,
  input logic                                                 ing_dbuf_wr_valid_q_i,
  input cha_dbuf_wr_t                                         ing_dbuf_wr_q_i,
  input logic                                                 dbuf_ing_wr_ready_q_o,
  input logic                                                 mem_dbuf_wr_valid_i,
  input cha_dbuf_wr_t                                         mem_dbuf_wr_i,
  input logic                                                 dbuf_mem_wr_ready_o,
  input logic                                                 dbuf_in_beat_valid_q_o,
  input cha_trk_t                                             dbuf_in_beat_slot_q_o,
  input logic         [      BEAT_W-1:0]                      dbuf_in_beat_num_q_o,
  input logic                                                 rsp_dbuf_rd_valid_i,
  input cha_trk_t                                             rsp_dbuf_rd_slot_i,
  input logic         [      BEAT_W-1:0]                      rsp_dbuf_rd_beat_i,
  input logic                                                 dbuf_rsp_rd_ready_o,
  input logic                                                 dbuf_rsp_rd_data_valid_o,
  input logic                                                 mem_dbuf_rd_valid_i,
  input cha_trk_t                                             mem_dbuf_rd_slot_i,
  input logic         [      BEAT_W-1:0]                      mem_dbuf_rd_beat_i,
  input logic                                                 dbuf_mem_rd_ready_o,
  input logic                                                 dbuf_mem_rd_data_valid_o,
  input logic                                                 ing_valid,
  input cha_dbuf_wr_t                                         ing_head,
  input logic                                                 ing_pop,
  input logic         [       BEATS-1:0]                      rd_en,
  input cha_trk_t     [       BEATS-1:0]                      rd_slot,
  input logic         [       BEATS-1:0]                      wr_en,
  input cha_trk_t     [       BEATS-1:0]                      wr_slot,
  input logic         [       BEATS-1:0]                      mem_wr_gnt,
  input logic         [       BEATS-1:0][ BE_W-1:0]           wr_bytes,
  input logic         [NUM_TRACKERS-1:0][BEATS-1:0][BE_W-1:0] byte_valid_q
);

  localparam int unsigned STALL_LIMIT = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic mem_wr_fire;
  logic rsp_rd_fire;
  logic mem_rd_fire;

  assign mem_wr_fire = mem_dbuf_wr_valid_i && dbuf_mem_wr_ready_o;
  assign rsp_rd_fire = rsp_dbuf_rd_valid_i && dbuf_rsp_rd_ready_o;
  assign mem_rd_fire = mem_dbuf_rd_valid_i && dbuf_mem_rd_ready_o;

  // Count cycles each writer and reader waits
  int unsigned ing_stall_q;
  int unsigned mem_wr_stall_q;
  int unsigned rsp_rd_stall_q;
  int unsigned mem_rd_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_stall_q <= 0;
      mem_wr_stall_q <= 0;
      rsp_rd_stall_q <= 0;
      mem_rd_stall_q <= 0;
    end else begin
      ing_stall_q <= (ing_valid && !ing_pop) ? ing_stall_q + 1 : 0;
      mem_wr_stall_q <= (mem_dbuf_wr_valid_i && !dbuf_mem_wr_ready_o) ? mem_wr_stall_q + 1 : 0;
      rsp_rd_stall_q <= (rsp_dbuf_rd_valid_i && !dbuf_rsp_rd_ready_o) ? rsp_rd_stall_q + 1 : 0;
      mem_rd_stall_q <= (mem_dbuf_rd_valid_i && !dbuf_mem_rd_ready_o) ? mem_rd_stall_q + 1 : 0;
    end
  end

  // Requesters hold their requests until taken
  mem_wr_stable :
  assert property (mem_dbuf_wr_valid_i && !dbuf_mem_wr_ready_o |=> mem_dbuf_wr_valid_i && $stable(
    mem_dbuf_wr_i
  ));
  ing_wr_stable :
  assert property (ing_dbuf_wr_valid_q_i && !dbuf_ing_wr_ready_q_o |=>
                                  ing_dbuf_wr_valid_q_i && $stable(
    ing_dbuf_wr_q_i
  ));
  rsp_rd_stable :
  assert property (rsp_dbuf_rd_valid_i && !dbuf_rsp_rd_ready_o |=> rsp_dbuf_rd_valid_i && $stable(
    rsp_dbuf_rd_slot_i
  ) && $stable(
    rsp_dbuf_rd_beat_i
  ));
  mem_rd_stable :
  assert property (mem_dbuf_rd_valid_i && !dbuf_mem_rd_ready_o |=> mem_dbuf_rd_valid_i && $stable(
    mem_dbuf_rd_slot_i
  ) && $stable(
    mem_dbuf_rd_beat_i
  ));

  // Read data follows each read by one cycle
  rsp_rd_latency :
  assert property (dbuf_rsp_rd_data_valid_o == $past(rsp_rd_fire));
  mem_rd_latency :
  assert property (dbuf_mem_rd_data_valid_o == $past(mem_rd_fire));

  // Every ingress write is reported once, after it is written
  in_beat_report :
  assert property (dbuf_in_beat_valid_q_o == $past(ing_pop));
  in_beat_slot :
  assert property (ing_pop |=> (dbuf_in_beat_slot_q_o == $past(
    ing_head.slot
  )) && (dbuf_in_beat_num_q_o == $past(
    ing_head.beat
  )));

  // No read and write of one RAM word in the same cycle
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    no_read_during_write :
    assert property (!(rd_en[bank] && wr_en[bank] && (rd_slot[bank] == wr_slot[bank])));
    mem_fills_only_empty_bytes :
    assert property (mem_wr_gnt[bank] |->
                     ((wr_bytes[bank] & byte_valid_q[wr_slot[bank]][bank]) == '0));
  end

  // Bounded waits for every writer and reader
  ing_no_starve :
  assert property (ing_stall_q < STALL_LIMIT);
  mem_wr_no_starve :
  assert property (mem_wr_stall_q < STALL_LIMIT);
  rsp_rd_no_starve :
  assert property (rsp_rd_stall_q < STALL_LIMIT);
  mem_rd_no_starve :
  assert property (mem_rd_stall_q < STALL_LIMIT);
  one_write_per_bank :
  assert property (mem_wr_fire |-> !(ing_pop && (ing_head.beat == mem_dbuf_wr_i.beat)));

  // Known control outputs
  outputs_known :
  assert property (!$isunknown(
    {
      dbuf_ing_wr_ready_q_o,
      dbuf_mem_wr_ready_o,
      dbuf_in_beat_valid_q_o,
      dbuf_rsp_rd_ready_o,
      dbuf_rsp_rd_data_valid_o,
      dbuf_mem_rd_ready_o,
      dbuf_mem_rd_data_valid_o
    }
  ));

endmodule

bind cha_data_buffer cha_data_buffer_checker u_cha_data_buffer_checker (.*);
