# LIBRARIES
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set std_dir $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib
define_corners slow fast
read_liberty -corner slow $std_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $std_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach macro [split [string trim $::env(CB_SRAMS)]] {
  read_liberty -corner slow $sram_dir/${macro}_slow_1p08V_125C.lib
  read_liberty -corner fast $sram_dir/${macro}_fast_1p32V_m55C.lib
}

# DESIGN
set sta_top [expr {[info exists ::env(STA_TOP)] ? $::env(STA_TOP) : "cb_snn"}]
foreach name {NETLIST SDC} {
  if {![file readable $::env($name)]} {
    error "sta_load.tcl: $name file $::env($name) cannot be read"
  }
}
read_verilog $::env(NETLIST)
link_design $sta_top

# PARASITICS
# A layout is timed with its extracted SPEF at both corners, as the flow does, because the
# extraction has a single process corner.
set sta_layout [expr {[info exists ::env(SPEF)] && $::env(SPEF) ne ""}]
if {$sta_layout} {
  if {![file readable $::env(SPEF)]} {
    error "sta_load.tcl: SPEF file $::env(SPEF) cannot be read"
  }
  set spef_file [open $::env(SPEF)]
  set spef_design ""
  for {set line_count 0} {$line_count < 20 && [gets $spef_file line] >= 0} {incr line_count} {
    if {[regexp {^\*DESIGN\s+"([^"]+)"} $line -> spef_design]} {
      break
    }
  }
  close $spef_file
  if {$spef_design ne $sta_top} {
    error "sta_load.tcl: SPEF is for design '$spef_design', not $sta_top"
  }
  # The final netlist leaves out the physical-only cells, and the SPEF still names the antenna
  # diodes among them. Those warnings are suppressed, and the annotation count is logged instead.
  suppress_msg 1648 1650
  read_spef $::env(SPEF)
  unsuppress_msg 1648 1650
  report_parasitic_annotation
}

# CONSTRAINTS
read_sdc $::env(SDC)
if {$sta_layout} {
  set_propagated_clock [all_clocks]
}

# Extra maximum port delays as pairs of port and crossing fraction, set the way the SDC sets its
# crossing times (for example the crossing time that the partition on the other side is held to)
if {[info exists ::env(PORT_DELAYS)] && [string trim $::env(PORT_DELAYS)] ne ""} {
  if {![info exists clk_tree_latency] || ![info exists clk_period]} {
    error "sta_load.tcl: the SDC sets no clk_tree_latency or clk_period for PORT_DELAYS"
  }
  if {[llength $::env(PORT_DELAYS)] % 2 != 0} {
    error "sta_load.tcl: PORT_DELAYS needs pairs of port and fraction"
  }
  foreach {name fraction} $::env(PORT_DELAYS) {
    set inputs [get_ports -quiet -filter "direction == input" $name]
    set outputs [get_ports -quiet -filter "direction == output" $name]
    if {[llength $inputs] > 0} {
      set_input_delay -max [expr {$clk_tree_latency + $clk_period * $fraction}] \
        -network_latency_included -clock core_clock $inputs
    } elseif {[llength $outputs] > 0} {
      set_output_delay -max [expr {$clk_period * (1 - $fraction) - $clk_tree_latency}] \
        -network_latency_included -clock core_clock $outputs
    } else {
      error "sta_load.tcl: $sta_top has no port $name for PORT_DELAYS"
    }
    puts "port delay: $name at $fraction of the period"
  }
}
