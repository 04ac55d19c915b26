set clk_period 10.4
set clk_port [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# CLOCK
set_clock_uncertainty -setup 0.2 [get_clocks core_clock]
set_clock_uncertainty -hold 0.1 [get_clocks core_clock]

# The flops that drive and take the ports sit in the surrounding block on the same clock
# tree, whose insertion delay in the laid-out units is 0.8 to 1.0 ns. Every port delay
# therefore carries that latency, and the ideal clock before the tree is given the same
# latency, so that port paths are timed against a tree of the same depth in every stage.
set clk_tree_latency 0.9
set_clock_latency $clk_tree_latency [get_clocks core_clock]

# INPUTS
# Ports are registered at the block edge, so 40 percent of the period is left to the
# surrounding logic. The minimum delay is the shortest launch-to-port time of that logic.
set rst_port [get_ports rst_n]
set data_in [delete_from_list [all_inputs] [list $clk_port $rst_port]]
set_input_delay -max [expr {$clk_tree_latency + $clk_period * 0.4}] -network_latency_included \
  -clock core_clock $data_in
set_input_delay -min [expr {$clk_tree_latency + 0.3}] -network_latency_included \
  -clock core_clock $data_in

# rst_n comes from a local reset synchronizer flop and fans out to every flop.
set_input_delay -max [expr {$clk_tree_latency + 0.5}] -network_latency_included \
  -clock core_clock $rst_port
set_input_delay -min [expr {$clk_tree_latency + 0.3}] -network_latency_included \
  -clock core_clock $rst_port

# OUTPUTS
# The capturing flop's clock arrives one tree latency after the edge, which the external
# budget of 40 percent and the 0.3 ns minimum path are measured from.
set_output_delay -max [expr {$clk_period * 0.4 - $clk_tree_latency}] -network_latency_included \
  -clock core_clock [all_outputs]
set_output_delay -min [expr {0.3 - $clk_tree_latency}] -network_latency_included \
  -clock core_clock [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_in
set_load 0.01 [all_outputs]
