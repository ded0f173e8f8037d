// Synchronizer

module cha_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  // Require two stages at least, because one flop leaves metastability on its output
  if (STAGES < 2) begin : g_stages_check
    $error("cha_sync STAGES must be at least 2");
  end

  // Shift the input through the flop chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], data_i};
    end
  end

  assign data_o = stage_q[STAGES-1];

endmodule
