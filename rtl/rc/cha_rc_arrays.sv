// Region cache arrays

module cha_rc_arrays
  import cha_pkg::*;
  import cha_rc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tag array, read in S0 and written by a fill in S1
    input  logic                       pipe_arr_tag_rd_en_s0_i,
    input  cha_rc_set_t                pipe_arr_tag_rd_set_s0_i,
    output cha_rc_ctag_t [RC_WAYS-1:0] arr_pipe_tags_s1_o,
    input  logic                       pipe_arr_tag_wr_en_s1_i,
    input  cha_rc_set_t                pipe_arr_tag_wr_set_s1_i,
    input  cha_rc_way_t                pipe_arr_tag_wr_way_s1_i,
    input  cha_rc_ctag_t               pipe_arr_tag_wr_ctag_s1_i,

    // Line state and pseudo-LRU of the set in S1
    input  cha_rc_set_t                 pipe_arr_state_set_s1_i,
    output logic        [  RC_WAYS-1:0] arr_pipe_valid_s1_o,
    output logic        [  RC_WAYS-1:0] arr_pipe_dirty_s1_o,
    output logic        [RC_PLRU_W-1:0] arr_pipe_plru_s1_o,
    input  logic                        pipe_arr_state_wr_s1_i,
    input  logic        [  RC_WAYS-1:0] pipe_arr_valid_s1_i,
    input  logic        [  RC_WAYS-1:0] pipe_arr_dirty_s1_i,
    input  logic        [RC_PLRU_W-1:0] pipe_arr_plru_s1_i,

    // Abort of one home's quarter of the sets
    input logic         pipe_arr_clear_s1_i,
    input cha_rc_home_t pipe_arr_clear_home_s1_i,

    // Data and poison macros, one per way and beat
    input  logic        [RC_WAYS-1:0][   BEATS-1:0]               pipe_arr_data_en_s2_i,
    input  logic                                                  pipe_arr_data_we_s2_i,
    input  cha_rc_set_t                                           pipe_arr_data_set_s2_i,
    input  logic        [  BEATS-1:0][  DATA_W-1:0]               pipe_arr_data_wr_s2_i,
    input  logic        [  BEATS-1:0][POISON_W-1:0]               pipe_arr_poison_wr_s2_i,
    input  logic        [RC_WAYS-1:0][   BEATS-1:0]               pipe_arr_data_we_s3_i,
    input  cha_rc_set_t                                           pipe_arr_data_set_s3_i,
    input  logic        [  BEATS-1:0][  DATA_W-1:0]               pipe_arr_data_wr_s3_i,
    input  logic        [  BEATS-1:0][POISON_W-1:0]               pipe_arr_poison_wr_s3_i,
    output logic        [RC_WAYS-1:0][   BEATS-1:0][  DATA_W-1:0] arr_pipe_data_s3_o,
    output logic        [RC_WAYS-1:0][   BEATS-1:0][POISON_W-1:0] arr_pipe_poison_s3_o,

    // Status
    output logic [RC_HOMES-1:0][RC_LINES_W-1:0] arr_regs_lines_valid_o
);

  localparam int unsigned TAG_ROW_W = RC_WAYS * RC_CTAG_W;

  // Tag array
  logic [TAG_ROW_W-1:0] tag_wr_data;
  logic [TAG_ROW_W-1:0] tag_wr_mask;
  logic [TAG_ROW_W-1:0] tag_rd_data;

  always_comb begin
    tag_wr_data = '0;
    tag_wr_mask = '0;
    tag_wr_data[pipe_arr_tag_wr_way_s1_i*RC_CTAG_W+:RC_CTAG_W] = pipe_arr_tag_wr_ctag_s1_i;
    tag_wr_mask[pipe_arr_tag_wr_way_s1_i*RC_CTAG_W+:RC_CTAG_W] = '1;
  end

  cha_ram_1r1w #(
      .DEPTH(RC_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .clk      (clk),
      .rd_en_i  (pipe_arr_tag_rd_en_s0_i),
      .rd_addr_i(pipe_arr_tag_rd_set_s0_i),
      .rd_data_o(tag_rd_data),
      .wr_en_i  (pipe_arr_tag_wr_en_s1_i),
      .wr_addr_i(pipe_arr_tag_wr_set_s1_i),
      .wr_data_i(tag_wr_data),
      .wr_mask_i(tag_wr_mask)
  );

  assign arr_pipe_tags_s1_o = tag_rd_data;

  // Line state and pseudo-LRU
  logic [RC_SETS-1:0][  RC_WAYS-1:0] valid_q;
  logic [RC_SETS-1:0][  RC_WAYS-1:0] dirty_q;
  logic [RC_SETS-1:0][RC_PLRU_W-1:0] plru_q;

  assign arr_pipe_valid_s1_o = valid_q[pipe_arr_state_set_s1_i];
  assign arr_pipe_dirty_s1_o = dirty_q[pipe_arr_state_set_s1_i];
  assign arr_pipe_plru_s1_o  = plru_q[pipe_arr_state_set_s1_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      dirty_q <= '0;
      plru_q  <= '0;
    end else begin
      for (int unsigned set = 0; set < RC_SETS; set++) begin
        if (pipe_arr_clear_s1_i && (rc_set_home(
                cha_rc_set_t'(set)
            ) == pipe_arr_clear_home_s1_i)) begin
          valid_q[set] <= '0;
          dirty_q[set] <= '0;
        end else if (pipe_arr_state_wr_s1_i && (pipe_arr_state_set_s1_i == cha_rc_set_t'(set))) begin
          valid_q[set] <= pipe_arr_valid_s1_i;
          dirty_q[set] <= pipe_arr_dirty_s1_i;
          plru_q[set]  <= pipe_arr_plru_s1_i;
        end
      end
    end
  end

  // Count the valid lines of each home
  logic [RC_LINES_W-1:0] lines_q[RC_HOMES];
  logic line_added;
  logic line_removed;
  cha_rc_home_t state_home;

  assign state_home = rc_set_home(pipe_arr_state_set_s1_i);
  assign line_added = pipe_arr_state_wr_s1_i && ($countones(
      pipe_arr_valid_s1_i
  ) > $countones(
      arr_pipe_valid_s1_o
  ));
  assign line_removed = pipe_arr_state_wr_s1_i && ($countones(
      pipe_arr_valid_s1_i
  ) < $countones(
      arr_pipe_valid_s1_o
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned home = 0; home < RC_HOMES; home++) lines_q[home] <= '0;
    end else begin
      for (int unsigned home = 0; home < RC_HOMES; home++) begin
        if (pipe_arr_clear_s1_i && (pipe_arr_clear_home_s1_i == cha_rc_home_t'(home))) begin
          lines_q[home] <= '0;
        end else if (state_home == cha_rc_home_t'(home)) begin
          if (line_added) lines_q[home] <= lines_q[home] + 1'b1;
          else if (line_removed) lines_q[home] <= lines_q[home] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned home = 0; home < RC_HOMES; home++)
    arr_regs_lines_valid_o[home] = lines_q[home];
  end

  // Data and poison macros
  for (genvar way = 0; way < RC_WAYS; way++) begin : g_way
    for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
      logic macro_en;
      logic macro_we;
      logic from_s3;
      cha_rc_set_t macro_set;
      logic [DATA_W-1:0] macro_data;
      logic [POISON_W-1:0] macro_poison;

      // Give S3 writes the macro, because the pipeline keeps S2 off a macro that S3 writes
      assign from_s3 = pipe_arr_data_we_s3_i[way][beat];
      assign macro_en = from_s3 || pipe_arr_data_en_s2_i[way][beat];
      assign macro_we = from_s3 || pipe_arr_data_we_s2_i;
      assign macro_set = from_s3 ? pipe_arr_data_set_s3_i : pipe_arr_data_set_s2_i;
      assign macro_data = from_s3 ? pipe_arr_data_wr_s3_i[beat] : pipe_arr_data_wr_s2_i[beat];
      assign macro_poison = from_s3 ? pipe_arr_poison_wr_s3_i[beat] : pipe_arr_poison_wr_s2_i[beat];

      cha_ram_1rw #(
          .DEPTH(RC_SETS),
          .WIDTH(DATA_W)
      ) u_data_ram (
          .clk      (clk),
          .en_i     (macro_en),
          .we_i     (macro_we),
          .addr_i   (macro_set),
          .wr_data_i(macro_data),
          .rd_data_o(arr_pipe_data_s3_o[way][beat])
      );

      cha_ram_1rw #(
          .DEPTH(RC_SETS),
          .WIDTH(POISON_W)
      ) u_poison_ram (
          .clk      (clk),
          .en_i     (macro_en),
          .we_i     (macro_we),
          .addr_i   (macro_set),
          .wr_data_i(macro_poison),
          .rd_data_o(arr_pipe_poison_s3_o[way][beat])
      );
    end
  end

endmodule
