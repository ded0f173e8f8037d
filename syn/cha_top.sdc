# Cartmel-HA timing constraints, units of picoseconds

set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays count from a virtual copy of the clock. The neighbours hang on the
# same clock tree, so the layout gives this clock the tree's own latency; before
# the tree both clocks are ideal and time alike.
create_clock -name clk_ports -period $clock_period

# Setup keeps 100 ps for clock jitter and for the gap between the layout's
# parasitics and sign-off. Hold takes 20 ps, because a hold check launches and
# captures on the same edge, so jitter drops out, and the tree's skew is timed as
# built; the setup margin on hold made repair buffers outnumber most units' logic.
set_clock_uncertainty -setup 100 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_ports}]

# Port budgets: a neighbour launches and captures in the same clock
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk_ports -max 900 $data_inputs
set_input_delay -clock clk_ports -min 50 $data_inputs
set_output_delay -clock clk_ports -max 900 [all_outputs]
set_output_delay -clock clk_ports -min 50 [all_outputs]

# Reset is released synchronously by the integrator
set_input_delay -clock clk_ports -max 900 [get_ports rst_n]
set_input_delay -clock clk_ports -min 50 [get_ports rst_n]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs]
