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

# BOUNDARY BUDGET
# A data port meets a port of another partition on the same clock tree, and both sides are
# timed against the same times at the boundary, counted from the clock edge at the flops, one
# tree latency after the ideal edge. The driver delivers by 40 percent of the period
# (port_time) and the receiver has the rest. No data at a boundary changes before port_min
# after the edge, which the driver is held to with the hold uncertainty on top and the
# receiver assumes. The top-level pins take the same budget.
set port_time 0.4
set port_min 0.1

# INPUTS
set rst_port [get_ports rst_n]
set data_in [delete_from_list [all_inputs] [list $clk_port $rst_port]]
set_input_delay -max [expr {$clk_tree_latency + $clk_period * $port_time}] \
  -network_latency_included -clock core_clock $data_in
set_input_delay -min [expr {$clk_tree_latency + $port_min}] -network_latency_included \
  -clock core_clock $data_in

# rst_n comes from a local reset synchronizer flop and fans out to every flop.
set_input_delay -max [expr {$clk_tree_latency + 0.5}] -network_latency_included \
  -clock core_clock $rst_port
set_input_delay -min [expr {$clk_tree_latency + $port_min}] -network_latency_included \
  -clock core_clock $rst_port

# OUTPUTS
# With the latency included, the required time of an output is the ideal edge less its delay.
set_output_delay -max [expr {$clk_period * (1 - $port_time) - $clk_tree_latency}] \
  -network_latency_included -clock core_clock [all_outputs]
set_output_delay -min [expr {-($clk_tree_latency + $port_min)}] -network_latency_included \
  -clock core_clock [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_in
set_load 0.01 [all_outputs]

# CROSSING PATHS
# An input that reaches an output in the same cycle would have no time under the budget above.
# Such ports are given the time at which the signal crosses them instead, as a fraction of the
# period after the edge, and both the driver's output delay and the receiver's input delay are
# taken from it. The last field is the earliest change in ns after the edge, where it is not
# port_min.
#
# An output driven from a flip-flop with a crossing time of 0.2 cannot be held to port_min at
# the fast corner, where the partition's own tree is about 0.4 ns shorter than the tree
# latency, without delay cells that take more of its setup budget than the hold repair allows.
# Such ports change from 0.4 ns before the edge, and so does cfg_ws_accept, which follows
# ws_pause and ws_pq_full through the binner in the same cycle. The receiver repairs their hold.
# The binner's status outputs, which the registers take into flip-flops at the port, change no
# earlier than 0.4 ns after the edge, so that their hold is repaired in the binner, where the
# late crossing time leaves room. cfg_paused follows window_open through the registers in the
# same cycle, and cfg_paused and cfg_ws_refuse are read only by assertions on the other side.
set crossings {
  cb_noise_conditioner_flat {
    ing_gsn         input  0.19  -0.4
    ing_ready       output 0.4   -
  }
  cb_binner_flat {
    desc_valid      output 0.4   -
    desc_head       output 0.4   -
    done_valid      input  0.2   -0.4
    done_ready      output 0.7   -
    lane_data       output 0.3   -
    lane_ready      input  0.45  -
    lane_valid      output 0.7   -
    lane_stall      input  0.6   -
    cfg_ws_pause    input  0.2   -0.4
    cfg_ws_pq_full  input  0.2   -0.4
    cfg_ws_accept   output 0.45  -0.4
    cfg_ws_refuse   output 0.9   -
    win_opened      output 0.9   0.4
    win_refused     output 0.9   0.4
    release_miss    output 0.9   0.4
    pool_stall      output 0.9   0.4
  }
  cb_hit_ingest_flat {
    ing_gsn         output 0.19  -0.4
  }
  cb_step_sequencer_flat {
    pool_rd_en      output 0.6   -
    pool_rd_addr    output 0.6   -
    cfg_paused      input  0.9   -
  }
  cb_core_slice_flat {
    cfg_paused      input  0.9   -
  }
  cb_core_ro_flat {
    cfg_paused      input  0.9   -
  }
  cb_readout_out_flat {
    cfg_paused      input  0.9   -
  }
  cb_regs_flat {
    ws_pause        output 0.2   -0.4
    ws_pq_full      output 0.2   -0.4
    ws_accept       input  0.45  -0.4
    ws_refuse       input  0.9   -
    win_opened      input  0.9   0.4
    win_refused     input  0.9   0.4
    release_miss    input  0.9   0.4
    pool_stall      input  0.9   0.4
    cfg_paused      output 0.9   -
  }
  cb_pool_lane_flat {
    pool_rd_en      input  0.6   -
    pool_rd_addr    input  0.6   -
    done_valid      output 0.2   -0.4
    done_ready      input  0.7   -
    in_data         input  0.3   -
    in_ready        output 0.45  -
    in_valid        input  0.7   -
    pool_stall      output 0.6   -
  }
}

set partition [current_design]
if {[dict exists $crossings $partition]} {
  foreach {name direction fraction earliest} [dict get $crossings $partition] {
    set ports [get_ports -quiet -filter "direction == $direction" $name]
    if {[llength $ports] == 0} {
      error "constraint.sdc: $partition has no $direction port $name"
    }
    if {$direction eq "input"} {
      set_input_delay -max [expr {$clk_tree_latency + $clk_period * $fraction}] \
        -network_latency_included -clock core_clock $ports
    } else {
      set_output_delay -max [expr {$clk_period * (1 - $fraction) - $clk_tree_latency}] \
        -network_latency_included -clock core_clock $ports
    }
    if {$earliest ne "-" && $direction eq "input"} {
      set_input_delay -min [expr {$clk_tree_latency + $earliest}] -network_latency_included \
        -clock core_clock $ports
    } elseif {$earliest ne "-"} {
      set_output_delay -min [expr {-($clk_tree_latency + $earliest)}] \
        -network_latency_included -clock core_clock $ports
    }
  }
}
