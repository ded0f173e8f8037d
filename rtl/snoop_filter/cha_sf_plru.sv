// Snoop filter PLRU tree

module cha_sf_plru
  import cha_pkg::*;
(
  input  logic [PLRU_W-1:0] plru_i,
  input  logic              touch_valid_i,
  input  logic [ WAY_W-1:0] touch_way_i,
  output logic [ WAY_W-1:0] victim_way_o,
  output logic [PLRU_W-1:0] plru_o
);

  localparam int unsigned NODE_W = (PLRU_W > 1) ? $clog2(PLRU_W) : 1;

  // Follow the tree bits from the root
  always_comb begin
    logic [NODE_W-1:0] node;
    victim_way_o = '0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      node = NODE_W'((1 << level) - 1) + NODE_W'(victim_way_o >> (WAY_W - level));
      victim_way_o[WAY_W-1-level] = plru_i[node];
    end
  end

  // Point every node on the touched path away from it
  always_comb begin
    logic [NODE_W-1:0] node;
    plru_o = plru_i;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      node = NODE_W'((1 << level) - 1) + NODE_W'(touch_way_i >> (WAY_W - level));
      if (touch_valid_i) plru_o[node] = !touch_way_i[WAY_W-1-level];
    end
  end

endmodule
