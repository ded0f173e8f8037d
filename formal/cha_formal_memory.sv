// Formal memory model

module cha_formal_memory
  import cha_pkg::*;
  import cha_formal_pkg::*;
#(
    // Force a stalled channel ready after FAIR_STALL cycles
    parameter bit FAIR = 1'b1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  cha_memory_choice_t choice_i,
    input  logic               ar_valid_i,
    output logic               ar_ready_o,
    input  cha_axi_ax_t        ar_i,
    output logic               r_valid_o,
    input  logic               r_ready_i,
    output cha_axi_r_t         r_o,
    input  logic               aw_valid_i,
    output logic               aw_ready_o,
    input  logic               w_valid_i,
    output logic               w_ready_o,
    input  cha_axi_w_t         w_i,
    output logic               b_valid_o,
    input  logic               b_ready_i,
    output cha_axi_b_t         b_o
);

  localparam int unsigned READ_DEPTH = NUM_TRACKERS;
  localparam int unsigned READ_PTR_W = $clog2(READ_DEPTH);
  localparam int unsigned COUNT_W = 4;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;

  // Reads answer in order, two beats each
  logic [AXI_ID_W-1:0] read_id_q[READ_DEPTH];
  logic [READ_PTR_W-1:0] read_head_q;
  logic [READ_PTR_W-1:0] read_tail_q;
  logic [READ_PTR_W:0] read_count_q;
  logic read_beat_q;
  logic [1:0] ar_stall_q;
  logic [1:0] r_wait_q;
  logic r_hold_q;
  logic r_error_q;
  logic r_poison_q;
  logic ar_fire;
  logic r_fire;

  assign ar_ready_o = (choice_i.ar_ready || FAIR && ar_stall_q == 2'(FAIR_STALL))
                      && read_count_q != (READ_PTR_W + 1)'(READ_DEPTH);
  assign ar_fire = ar_valid_i && ar_ready_o;
  assign r_valid_o = read_count_q != '0
                     && (choice_i.r_go || FAIR && r_wait_q == 2'(FAIR_STALL) || r_hold_q);
  assign r_fire = r_valid_o && r_ready_i;

  always_comb begin
    r_o = '0;
    r_o.id = read_id_q[read_head_q];
    r_o.resp = (r_hold_q ? r_error_q : choice_i.r_error) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    r_o.last = read_beat_q;
    r_o.poison = {POISON_W{r_hold_q ? r_poison_q : choice_i.r_poison}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < READ_DEPTH; i++) read_id_q[i] <= '0;
      read_head_q <= '0;
      read_tail_q <= '0;
      read_count_q <= '0;
      read_beat_q <= 1'b0;
      ar_stall_q <= '0;
      r_wait_q <= '0;
      r_hold_q <= 1'b0;
      r_error_q <= 1'b0;
      r_poison_q <= 1'b0;
    end else begin
      r_hold_q <= r_valid_o && !r_ready_i;

      // Hold a stalled beat's response and poison
      r_error_q <= r_o.resp != AXI_RESP_OKAY;
      r_poison_q <= r_o.poison[0];
      ar_stall_q <= (ar_valid_i && !ar_ready_o && ar_stall_q != 2'(FAIR_STALL))
                    ? ar_stall_q + 1'b1 : '0;
      r_wait_q <= (read_count_q != '0 && !r_fire && r_wait_q != 2'(FAIR_STALL))
                  ? r_wait_q + 1'b1 : '0;
      if (ar_fire) begin
        read_id_q[read_tail_q] <= ar_i.id;
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (r_fire) begin
        read_beat_q <= !read_beat_q;
        if (read_beat_q) read_head_q <= read_head_q + 1'b1;
      end
      read_count_q <= read_count_q + (READ_PTR_W + 1)'(ar_fire)
                      - (READ_PTR_W + 1)'(r_fire && read_beat_q);
    end
  end

  // Writes: a B for every AW matched with a whole W burst, in order
  logic [COUNT_W-1:0] aw_waiting_q;
  logic [COUNT_W-1:0] w_waiting_q;
  logic [COUNT_W-1:0] b_owed_q;
  logic [1:0] aw_stall_q;
  logic [1:0] w_stall_q;
  logic [1:0] b_wait_q;
  logic aw_fire;
  logic w_last_fire;
  logic b_fire;
  logic b_hold_q;
  logic b_error_q;
  logic [COUNT_W-1:0] aw_total;
  logic [COUNT_W-1:0] w_total;
  logic [COUNT_W-1:0] matched;

  assign aw_ready_o = choice_i.aw_ready || FAIR && aw_stall_q == 2'(FAIR_STALL);
  assign w_ready_o = choice_i.w_ready || FAIR && w_stall_q == 2'(FAIR_STALL);
  assign aw_fire = aw_valid_i && aw_ready_o;
  assign w_last_fire = w_valid_i && w_ready_o && w_i.last;
  assign b_valid_o = b_owed_q != '0 && (choice_i.b_go || FAIR && b_wait_q == 2'(FAIR_STALL) || b_hold_q);
  assign b_fire = b_valid_o && b_ready_i;
  assign aw_total = aw_waiting_q + COUNT_W'(aw_fire);
  assign w_total = w_waiting_q + COUNT_W'(w_last_fire);
  assign matched = (aw_total < w_total) ? aw_total : w_total;

  always_comb begin
    b_o = '0;
    b_o.id = AXI_WRITE_ID;
    b_o.resp = (b_hold_q ? b_error_q : choice_i.b_error) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting_q <= '0;
      w_waiting_q <= '0;
      b_owed_q <= '0;
      aw_stall_q <= '0;
      w_stall_q <= '0;
      b_wait_q <= '0;
      b_hold_q <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_hold_q <= b_valid_o && !b_ready_i;
      b_error_q <= b_o.resp != AXI_RESP_OKAY;
      aw_stall_q <= (aw_valid_i && !aw_ready_o && aw_stall_q != 2'(FAIR_STALL))
                    ? aw_stall_q + 1'b1 : '0;
      w_stall_q <= (w_valid_i && !w_ready_o && w_stall_q != 2'(FAIR_STALL)) ? w_stall_q + 1'b1 : '0;
      b_wait_q <= (b_owed_q != '0 && !b_fire && b_wait_q != 2'(FAIR_STALL)) ? b_wait_q + 1'b1 : '0;
      aw_waiting_q <= aw_total - matched;
      w_waiting_q <= w_total - matched;
      b_owed_q <= b_owed_q + matched - COUNT_W'(b_fire);
    end
  end

endmodule
