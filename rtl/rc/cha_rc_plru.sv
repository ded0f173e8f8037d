// Region cache pseudo-LRU tree

module cha_rc_plru
  import cha_rc_pkg::*;
(
    input  logic        [RC_PLRU_W-1:0] plru_i,
    input  logic                        touch_valid_i,
    input  cha_rc_way_t                 touch_way_i,
    output cha_rc_way_t                 victim_way_o,
    output logic        [RC_PLRU_W-1:0] plru_o
);

  localparam int unsigned NODE_W = (RC_PLRU_W > 1) ? $clog2(RC_PLRU_W) : 1;

  // Follow the tree bits from the root
  always_comb begin
    logic [NODE_W-1:0] node;
    victim_way_o = '0;
    for (int unsigned level = 0; level < RC_WAY_W; level++) begin
      node = NODE_W'((1 << level) - 1) + NODE_W'(victim_way_o >> (RC_WAY_W - level));
      victim_way_o[RC_WAY_W-1-level] = plru_i[node];
    end
  end

  // Point every node on the touched path away from it
  always_comb begin
    logic [NODE_W-1:0] node;
    plru_o = plru_i;
    for (int unsigned level = 0; level < RC_WAY_W; level++) begin
      node = NODE_W'((1 << level) - 1) + NODE_W'(touch_way_i >> (RC_WAY_W - level));
      if (touch_valid_i) plru_o[node] = !touch_way_i[RC_WAY_W-1-level];
    end
  end

endmodule
