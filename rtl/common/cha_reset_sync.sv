// Reset synchronizer

module cha_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  // Assert with the input at once and release after STAGES edges of clk
  cha_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync (
      .clk   (clk),
      .rst_n (rst_n_i),
      .data_i(1'b1),
      .data_o(rst_n_o)
  );

endmodule
