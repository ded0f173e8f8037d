// Round-robin arbiter

module cha_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [N-1:0]     req_i,
  input  logic             advance_i,
  output logic [N-1:0]     gnt_o,
  output logic [IDX_W-1:0] gnt_idx_o,
  output logic             gnt_valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  // Lowest set bit, above the last grant first
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt = req_i & ~(req_i - 1'b1);
  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign gnt_valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) gnt_idx_o = IDX_W'(i);
    end
  end

  // Move the mask past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= ~((gnt_o << 1) - 1'b1);
    end
  end

endmodule
