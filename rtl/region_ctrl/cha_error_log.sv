// Error log

module cha_error_log
  import cha_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned OVERFLOW_W = 16,
    parameter int unsigned LANES = ERR_LANES,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [     LANES-1:0] err_valid_i,
    input  cha_err_rec_t [     LANES-1:0] err_rec_i,
    input  logic                          pop_i,
    output logic                          head_valid_o,
    output cha_err_rec_t                  head_o,
    output logic         [   COUNT_W-1:0] count_o,
    output logic         [OVERFLOW_W-1:0] overflow_count_o,
    output logic                          logged_o,
    output logic                          overflow_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam logic [OVERFLOW_W-1:0] OVERFLOW_MAX = '1;

  logic         [       LANES-1:0]                   in_valid_q;
  cha_err_rec_t [       LANES-1:0]                   in_rec_q;
  cha_err_rec_t [       DEPTH-1:0]                   storage_q;
  logic         [       PTR_W-1:0]                   write_ptr_q;
  logic         [       PTR_W-1:0]                   read_ptr_q;
  logic         [     COUNT_W-1:0]                   count_q;
  logic         [  OVERFLOW_W-1:0]                   overflow_count_q;
  logic         [       LANES-1:0][LANE_COUNT_W-1:0] offset_d;
  logic         [       LANES-1:0][LANE_COUNT_W-1:0] offset_q;
  logic         [LANE_COUNT_W-1:0]                   offered_q;
  logic         [       LANES-1:0]                   accept;
  logic         [LANE_COUNT_W-1:0]                   pushed;
  logic         [LANE_COUNT_W-1:0]                   lost;
  logic         [       COUNT_W:0]                   space;
  logic                                              pop_fire;
  logic         [    OVERFLOW_W:0]                   overflow_sum;

  // Require a power-of-two depth, because the ring pointers wrap by overflow
  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("cha_error_log DEPTH must be a power of two");
  end

  // Give each record its place after the tail, in lane order
  // Each lane counts the valid lanes ahead of it before the input register, which keeps the counts
  // off the path from the register to the storage write.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      offset_d[lane] = LANE_COUNT_W'($countones(err_valid_i & LANES'((64'(1) << lane) - 1)));
    end
  end

  // Register the records of every lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
      offset_q   <= '0;
      offered_q  <= '0;
    end else begin
      in_valid_q <= err_valid_i;
      offset_q   <= offset_d;
      offered_q  <= LANE_COUNT_W'($countones(err_valid_i));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (err_valid_i[lane]) in_rec_q[lane] <= err_rec_i[lane];
    end
  end

  // Store the records that fit and count the rest
  assign pop_fire = pop_i && (count_q != '0);
  assign space = (COUNT_W + 1)'(DEPTH) - (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(pop_fire);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      accept[lane] = in_valid_q[lane] && ((COUNT_W + 1)'(offset_q[lane]) < space);
    end
    if ((COUNT_W + 1)'(offered_q) < space) begin
      pushed = offered_q;
    end else begin
      pushed = LANE_COUNT_W'(space);
    end
    lost = offered_q - pushed;
  end

  // Write every accepted record into its entry
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic         [PTR_W-1:0] distance;
    logic         [LANES-1:0] select;
    cha_err_rec_t             record;

    assign distance = PTR_W'(entry) - write_ptr_q;

    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        select[lane] = accept[lane] && ((COUNT_W + 1)'(offset_q[lane]) == (COUNT_W + 1)'(distance));
      end
    end

    cha_onehot_mux #(
        .T(cha_err_rec_t),
        .N(LANES)
    ) u_select (
        .select_i(select),
        .data_i  (in_rec_q),
        .data_o  (record)
    );

    always_ff @(posedge clk) begin
      if (select != '0) storage_q[entry] <= record;
    end
  end

  // Pointers, count and overflow count
  assign overflow_sum = (OVERFLOW_W + 1)'(overflow_count_q) + (OVERFLOW_W + 1)'(lost);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      overflow_count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(pushed);
      if (pop_fire) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + COUNT_W'(pushed) - COUNT_W'(pop_fire);
      if (lost != '0) begin
        overflow_count_q <= (overflow_sum > (OVERFLOW_W + 1)'(OVERFLOW_MAX)) ? OVERFLOW_MAX
                                                                              : overflow_sum[OVERFLOW_W-1:0];
      end
    end
  end

  // Head record
  assign head_valid_o = (count_q != '0);
  assign head_o = head_valid_o ? storage_q[read_ptr_q] : '0;
  assign count_o = count_q;
  assign overflow_count_o = overflow_count_q;
  assign logged_o = (pushed != '0);
  assign overflow_o = (lost != '0);

endmodule
