// One-hot multiplexer

module cha_onehot_mux #(
    parameter type T = logic,
    parameter int unsigned N = 2
) (
    input  logic [N-1:0] select_i,
    input  T     [N-1:0] data_i,
    output T             data_o
);

  localparam int unsigned WIDTH = $bits(T);

  logic [WIDTH-1:0] result;

  // AND each input with its select bit and OR the results
  always_comb begin
    result = '0;
    for (int unsigned i = 0; i < N; i++) begin
      result = result | (WIDTH'(data_i[i]) & {WIDTH{select_i[i]}});
    end
  end

  assign data_o = T'(result);

endmodule
