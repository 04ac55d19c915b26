set clk_period 10.4
set clk_port [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# CLOCK
set_clock_uncertainty -setup 0.2 [get_clocks core_clock]
set_clock_uncertainty -hold 0.1 [get_clocks core_clock]

# INPUTS
# Ports are registered at the block edge, so 40 percent of the period is left to the
# surrounding logic. The minimum delay is the shortest launch-to-port time of that logic.
set rst_port [get_ports rst_n]
set data_in [delete_from_list [all_inputs] [list $clk_port $rst_port]]
set_input_delay -max [expr {$clk_period * 0.4}] -clock core_clock $data_in
set_input_delay -min 0.3 -clock core_clock $data_in

# rst_n comes from a local reset synchronizer flop and fans out to every flop.
set_input_delay -max 0.5 -clock core_clock $rst_port
set_input_delay -min 0.3 -clock core_clock $rst_port

# OUTPUTS
set_output_delay -max [expr {$clk_period * 0.4}] -clock core_clock [all_outputs]
set_output_delay -min 0.3 -clock core_clock [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_in
set_load 0.01 [all_outputs]
