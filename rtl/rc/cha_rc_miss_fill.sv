// Region cache fill buffer

module cha_rc_miss_fill
  import cha_pkg::*;
  import cha_rc_pkg::*;
  import cha_rc_core_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Inbound beats, one home a cycle
    input  logic         [RC_HOMES-1:0] home_miss_dat_valid_i,
    output logic         [RC_HOMES-1:0] miss_home_dat_ready_o,
    input  cha_dat_t     [RC_HOMES-1:0] home_miss_dat_i,
    output logic                        fill_miss_beat_valid_o,
    output cha_rc_home_t                fill_miss_beat_home_o,
    output logic         [TXN_ID_W-1:0] fill_miss_beat_txn_o,
    output logic         [TXN_ID_W-1:0] fill_miss_beat_trk_o,
    output logic                        fill_miss_beat_number_o,
    output logic                        fill_miss_beat_error_o,
    input  logic                        miss_fill_write_i,

    // Both beats of one entry, read in S0
    input  logic              miss_fill_rd_en_s0_i,
    input  cha_rc_miss_idx_t  miss_fill_rd_entry_s0_i,
    output cha_rc_line_data_t fill_pipe_line_s1_o
);

  localparam int unsigned SLOT_W = DATA_W + POISON_W;

  // Take one home's beat a cycle, round-robin
  logic [RC_HOMES-1:0] grant;
  logic [RC_HOME_W-1:0] grant_home;
  logic grant_valid;

  if (RC_HOMES > 1) begin : g_arb
    cha_rr_arb #(
        .N(RC_HOMES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (home_miss_dat_valid_i),
        .advance_i  (1'b1),
        .gnt_o      (grant),
        .gnt_idx_o  (grant_home),
        .gnt_valid_o(grant_valid)
    );
  end else begin : g_one_home
    // With one home the beats need no arbiter state, so the reset goes unread
    logic unused_reset;

    assign unused_reset = rst_n;
    assign grant        = home_miss_dat_valid_i;
    assign grant_home   = '0;
    assign grant_valid  = home_miss_dat_valid_i[0];
  end

  assign miss_home_dat_ready_o  = grant;
  assign fill_miss_beat_valid_o = grant_valid;
  assign fill_miss_beat_home_o  = cha_rc_home_t'(grant_home);
  logic [TXN_ID_W-1:0] beat_txn;
  logic beat_number;
  logic [POISON_W-1:0] beat_poison;
  logic [DATA_W-1:0] beat_data;

  assign beat_txn = home_miss_dat_i[home_index(grant_home)].txn_id;
  assign beat_number = home_miss_dat_i[home_index(grant_home)].beat;
  assign beat_poison = home_miss_dat_i[home_index(grant_home)].poison;
  assign beat_data = home_miss_dat_i[home_index(grant_home)].data;
  assign fill_miss_beat_txn_o = beat_txn;
  assign fill_miss_beat_trk_o = home_miss_dat_i[home_index(grant_home)].trk_id;
  assign fill_miss_beat_number_o = beat_number;
  assign fill_miss_beat_error_o = home_miss_dat_i[home_index(grant_home)].error;

  // One buffer per beat
  for (genvar beat_index = 0; beat_index < BEATS; beat_index++) begin : g_beat
    logic write_beat;
    logic [SLOT_W-1:0] slot_data;

    assign write_beat = miss_fill_write_i && (beat_number == BEAT_W'(beat_index));

    cha_ram_1r1w #(
        .DEPTH(RC_MISS),
        .WIDTH(SLOT_W)
    ) u_beat_ram (
        .clk      (clk),
        .rd_en_i  (miss_fill_rd_en_s0_i),
        .rd_addr_i(miss_fill_rd_entry_s0_i),
        .rd_data_o(slot_data),
        .wr_en_i  (write_beat),
        .wr_addr_i(cha_rc_miss_idx_t'(beat_txn)),
        .wr_data_i({beat_poison, beat_data}),
        .wr_mask_i('1)
    );

    assign fill_pipe_line_s1_o.poison[beat_index] = slot_data[DATA_W+:POISON_W];
    assign fill_pipe_line_s1_o.data[beat_index]   = slot_data[DATA_W-1:0];
  end

endmodule
