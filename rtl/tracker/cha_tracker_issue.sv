// Tracker action scheduler

module cha_tracker_issue #(
  parameter int unsigned N = 4,
  parameter type T = logic,
  parameter bit HOLD = 1'b1
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic [N-1:0] req_i,
  input  T     [N-1:0] payload_i,
  input  logic         inject_valid_i,
  input  T             inject_i,
  output logic         inject_taken_o,
  output logic [N-1:0] load_o,
  input  logic         ready_i,
  output logic         valid_o,
  output T             data_o,
  output logic         take_o
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic             valid_q;
  T                 data_q;
  logic [    N-1:0] pick_req;
  logic [    N-1:0] pick_gnt;
  logic [IDX_W-1:0] pick_idx_unused;
  logic             pick_valid;
  logic             hold_reg;
  logic             hold_inject;
  logic             load_pick;

  // Round-robin pick over the candidates
  cha_rr_arb #(
    .N(N)
  ) u_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (pick_req),
    .advance_i  (load_pick),
    .gnt_o      (pick_gnt),
    .gnt_idx_o  (pick_idx_unused),
    .gnt_valid_o(pick_valid)
  );

  assign load_o = load_pick ? pick_gnt : '0;

  // Select the payload as an AND-OR with the one-hot grant, which never points past the end
  logic [$bits(T)-1:0] pick_bits;

  always_comb begin
    pick_bits = '0;
    for (int unsigned index = 0; index < N; index++) begin
      pick_bits = pick_bits | ({$bits(T) {pick_gnt[index]}} & payload_i[index]);
    end
  end

  if (HOLD) begin : g_hold
    logic inject_present;

    // Present a held command, else the injected one, and keep it until taken
    assign pick_req = req_i;
    assign inject_present = inject_valid_i && !valid_q;
    assign valid_o = valid_q || inject_present;
    assign data_o = valid_q ? data_q : inject_i;
    assign take_o = valid_o && ready_i;
    assign inject_taken_o = inject_present;
    assign hold_reg = valid_q && !ready_i;
    assign hold_inject = inject_present && !ready_i;
    assign load_pick = !hold_reg && !hold_inject && pick_valid;
  end else begin : g_withdraw
    logic [N-1:0] held_q;
    logic         unused_inject;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
      end else begin
        held_q <= load_pick ? pick_gnt : '0;
      end
    end

    // Offer only while the target has room; an unsent pick goes back to the pool
    assign pick_req = req_i & ~(valid_q ? held_q : '0);
    assign valid_o = valid_q && ready_i;
    assign data_o = data_q;
    assign take_o = valid_o;
    assign inject_taken_o = 1'b0;
    assign hold_reg = 1'b0;
    assign hold_inject = 1'b0;
    assign load_pick = pick_valid;
    assign unused_inject = inject_valid_i ^ (^inject_i);
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (!hold_reg) begin
      valid_q <= hold_inject || load_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_inject) begin
      data_q <= inject_i;
    end else if (load_pick) begin
      data_q <= T'(pick_bits);
    end
  end

endmodule
