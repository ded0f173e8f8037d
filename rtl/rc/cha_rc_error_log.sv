// Region cache error log

module cha_rc_error_log
  import cha_pkg::*;
  import cha_rc_pkg::*;
#(
    parameter int unsigned DEPTH = RC_LOG_DEPTH,
    parameter int unsigned LOST_W = 16,
    parameter int unsigned LANES = RC_ERR_LANES,
    parameter int unsigned LOST_SOURCES = RC_HOMES,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic            [       LANES-1:0] err_valid_i,
    input  cha_rc_err_rec_t [       LANES-1:0] err_rec_i,
    input  logic            [LOST_SOURCES-1:0] lost_i,
    input  logic                               pop_i,
    output logic                               head_valid_o,
    output cha_rc_err_rec_t                    head_o,
    output logic            [     COUNT_W-1:0] count_o,
    output logic            [      LOST_W-1:0] lost_count_o,
    output logic                               logged_o,
    output logic                               lost_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned LOST_IN_W = $clog2(LOST_SOURCES + 1);
  localparam logic [LOST_W-1:0] LOST_MAX = '1;

  logic            [       LANES-1:0]                   arrive_valid_q;
  cha_rc_err_rec_t [       LANES-1:0]                   arrive_rec_q;
  logic            [       LANES-1:0][LANE_COUNT_W-1:0] rank_d;
  logic            [       LANES-1:0][LANE_COUNT_W-1:0] rank_q;
  logic            [LANE_COUNT_W-1:0]                   arrive_count_q;
  cha_rc_err_rec_t [       DEPTH-1:0]                   record_q;
  logic            [       PTR_W-1:0]                   tail_q;
  logic            [       PTR_W-1:0]                   head_q;
  logic            [     COUNT_W-1:0]                   count_q;
  logic            [      LOST_W-1:0]                   lost_count_q;
  logic            [       LANES-1:0]                   store;
  logic            [LANE_COUNT_W-1:0]                   stored;
  logic            [LANE_COUNT_W-1:0]                   dropped;
  logic            [   LOST_IN_W-1:0]                   lost_in_q;
  logic            [       COUNT_W:0]                   room;
  logic                                                 pop_fire;
  logic            [        LOST_W:0]                   lost_sum;

  // Require a power-of-two depth, because the ring pointers wrap by overflow
  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("cha_rc_error_log DEPTH must be a power of two");
  end

  // Rank each record among the valid lanes below it, ahead of the register
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rank_d[lane] = LANE_COUNT_W'($countones(err_valid_i & LANES'((64'(1) << lane) - 1)));
    end
  end

  // Register the arriving records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q <= '0;
      rank_q         <= '0;
      arrive_count_q <= '0;
      lost_in_q      <= '0;
    end else begin
      arrive_valid_q <= err_valid_i;
      rank_q         <= rank_d;
      arrive_count_q <= LANE_COUNT_W'($countones(err_valid_i));
      lost_in_q      <= LOST_IN_W'($countones(lost_i));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (err_valid_i[lane]) arrive_rec_q[lane] <= err_rec_i[lane];
    end
  end

  // Store the records that fit, in lane order, and count the rest as lost
  // Records that a source could not queue on its way to the log count as lost too.
  assign pop_fire = pop_i && (count_q != '0);
  assign room = (COUNT_W + 1)'(DEPTH) - (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(pop_fire);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      store[lane] = arrive_valid_q[lane] && ((COUNT_W + 1)'(rank_q[lane]) < room);
    end
    stored  = ((COUNT_W + 1)'(arrive_count_q) < room) ? arrive_count_q : LANE_COUNT_W'(room);
    dropped = arrive_count_q - stored;
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic            [PTR_W-1:0] offset;
    logic            [LANES-1:0] select;
    cha_rc_err_rec_t             record;

    assign offset = PTR_W'(entry) - tail_q;

    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        select[lane] = store[lane] && ((COUNT_W + 1)'(rank_q[lane]) == (COUNT_W + 1)'(offset));
      end
    end

    cha_onehot_mux #(
        .T(cha_rc_err_rec_t),
        .N(LANES)
    ) u_select (
        .select_i(select),
        .data_i  (arrive_rec_q),
        .data_o  (record)
    );

    always_ff @(posedge clk) begin
      if (select != '0) record_q[entry] <= record;
    end
  end

  // Pointers, count and lost count
  assign lost_sum = (LOST_W + 1)'(lost_count_q) + (LOST_W + 1)'(dropped) + (LOST_W + 1)'(lost_in_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      head_q <= '0;
      count_q <= '0;
      lost_count_q <= '0;
    end else begin
      tail_q  <= tail_q + PTR_W'(stored);
      count_q <= count_q + COUNT_W'(stored) - COUNT_W'(pop_fire);
      if (pop_fire) head_q <= head_q + 1'b1;
      if ((dropped != '0) || (lost_in_q != '0)) begin
        lost_count_q <= (lost_sum > (LOST_W + 1)'(LOST_MAX)) ? LOST_MAX : lost_sum[LOST_W-1:0];
      end
    end
  end

  // Oldest record
  assign head_valid_o = (count_q != '0);
  assign head_o = head_valid_o ? record_q[head_q] : '0;
  assign count_o = count_q;
  assign lost_count_o = lost_count_q;
  assign logged_o = (stored != '0);
  assign lost_o = (dropped != '0) || (lost_in_q != '0);

endmodule
