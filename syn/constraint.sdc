current_design cb_snn

set clk_period 10.4
set clk_port [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# Ports are registered at the block edge, so 40 percent of the period is left to the
# surrounding logic in both directions. Hold is checked against a small positive input delay.
set in_ports [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.4}] -clock core_clock $in_ports
set_input_delay -min 0.3 -clock core_clock $in_ports
set_output_delay -max [expr {$clk_period * 0.4}] -clock core_clock [all_outputs]
set_output_delay -min 0.3 -clock core_clock [all_outputs]

# rst_n is synchronous and reaches every flop, so it gets a full cycle.
set_input_delay -max 0.5 -clock core_clock [get_ports rst_n]
