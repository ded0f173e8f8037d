# Region cache timing constraints, units of picoseconds

# Home clock at 333 MHz, fabric clock at its 400 MHz maximum
set clock_period 3000
set fabric_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name fab_clk -period $fabric_period [get_ports fab_clk]

# Port delays count from virtual copies of the two clocks
create_clock -name clk_ports -period $clock_period
create_clock -name fab_clk_ports -period $fabric_period

# Setup keeps 100 ps and hold 20 ps, as for the home
set all_clocks [get_clocks {clk clk_ports fab_clk fab_clk_ports}]
set_clock_uncertainty -setup 100 $all_clocks
set_clock_uncertainty -hold 20 $all_clocks

# Crossing: the two clocks are asynchronous, so a path between them has no edge
# relation. Gray pointers and synchronizer inputs must still arrive within one
# period of the faster clock, so that a pointer is never seen with two bits in
# flight; the FIFO data is held stable for longer than that. Hold between the
# clocks is not timed, because the synchronizers take any arrival.
set_max_delay $fabric_period -from [get_clocks {clk clk_ports}] -to [get_clocks {fab_clk fab_clk_ports}]
set_max_delay $fabric_period -from [get_clocks {fab_clk fab_clk_ports}] -to [get_clocks {clk clk_ports}]
set_false_path -hold -from [get_clocks {clk clk_ports}] -to [get_clocks {fab_clk fab_clk_ports}]
set_false_path -hold -from [get_clocks {fab_clk fab_clk_ports}] -to [get_clocks {clk clk_ports}]

# Home clock ports: the homes and the register bus
set home_inputs [delete_from_list [all_inputs] [get_ports {clk fab_clk fab_rst_n acc_*}]]
set home_outputs [delete_from_list [all_outputs] [get_ports acc_*]]
set_input_delay -clock clk_ports -max 900 $home_inputs
set_input_delay -clock clk_ports -min 50 $home_inputs
set_output_delay -clock clk_ports -max 900 $home_outputs
set_output_delay -clock clk_ports -min 50 $home_outputs

# Fabric clock ports: the accelerator port and its reset
set fabric_inputs [get_ports {fab_rst_n acc_req_valid_i acc_req_i* acc_rsp_ready_i}]
set fabric_outputs [get_ports {acc_req_ready_o acc_rsp_valid_o acc_rsp_o*}]
set_input_delay -clock fab_clk_ports -max 750 $fabric_inputs
set_input_delay -clock fab_clk_ports -min 50 $fabric_inputs
set_output_delay -clock fab_clk_ports -max 750 $fabric_outputs
set_output_delay -clock fab_clk_ports -min 50 $fabric_outputs

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs]
