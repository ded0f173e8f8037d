// Tracker scope of the gate-level netlist

// The netlist keeps no tracker hierarchy, and the victim wait checker is bound to
// the tracker of the RTL only. The victim tests switch that checker by its
// hierarchical name, so this scope gives the switch a place to land, and it
// checks nothing.
module cha_gl_tracker_scope;

  if (1) begin : u_cha_victim_wait_checker
    bit bound_on;
  end

endmodule

bind cha_top cha_gl_tracker_scope u_tracker ();
