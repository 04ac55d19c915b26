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

# Design name and the instance pins of the SPEF that the netlist lacks, as instance, pin, net and
# the cell that the SPEF gives, if any
proc spef_missing_pins {path} {
  set design ""
  set delimiter ":"
  set names [dict create]
  set in_map 0
  set net ""
  set missing {}
  set channel [open $path]
  while {[gets $channel line] >= 0} {
    if {[string match {\*I *} $line] && $net ne ""} {
      set fields [regexp -all -inline {\S+} $line]
      set reference [lindex $fields 1]
      set split [string last $delimiter $reference]
      set instance [spef_name [string range $reference 0 [expr {$split - 1}]] $names]
      if {[sta::find_instance $instance] eq "NULL"} {
        set cell [lindex $fields [expr {[lsearch -exact $fields "*D"] + 1}]]
        if {"*D" ni $fields} {
          set cell ""
        }
        lappend missing $instance [string range $reference [expr {$split + 1}] end] $net $cell
      }
    } elseif {[string match {\*D_NET *} $line]} {
      set in_map 0
      set net [spef_name [lindex [regexp -all -inline {\S+} $line] 1] $names]
    } elseif {[string match {\*END*} $line]} {
      set net ""
    } elseif {$in_map && [regexp {^(\*[0-9]+)\s+(\S+)} $line -> key name]} {
      dict set names $key $name
    } elseif {[string match {\*NAME_MAP*} $line]} {
      set in_map 1
    } elseif {[string match {\*PORTS*} $line] || [string match {\*[PG][OR]*_NETS*} $line]} {
      set in_map 0
    } else {
      regexp {^\*DESIGN\s+"([^"]+)"} $line -> design
      regexp {^\*DELIMITER\s+(\S)} $line -> delimiter
    }
  }
  close $channel
  return [list $design $missing]
}

proc spef_name {name names} {
  if {[dict exists $names $name]} {
    set name [dict get $names $name]
  }
  regsub -all {\\(.)} $name {\1} name
  return $name
}

if {$sta_layout} {
  if {![file readable $::env(SPEF)]} {
    error "sta_load.tcl: SPEF file $::env(SPEF) cannot be read"
  }
  lassign [spef_missing_pins $::env(SPEF)] spef_design missing_pins
  if {$spef_design ne $sta_top} {
    error "sta_load.tcl: SPEF is for design '$spef_design', not $sta_top"
  }

  # ANTENNA DIODES
  # The final netlist leaves out the physical-only cells, and the antenna diodes among them are
  # still on their nets in the SPEF. The RC tree of a net that runs through a diode pin would be
  # cut there, the pins behind it would lose their wire and the driver most of its load, and every
  # path through the net would come out too fast. Every diode is therefore put back on its net.
  set diode_cell sg13g2_antennanp
  set diode_pin [get_name [lindex [get_lib_pins -quiet */$diode_cell/*] 0]]
  set diodes [dict create]
  foreach {instance pin net cell} $missing_pins {
    if {$pin ne $diode_pin || $cell ni [list "" $diode_cell]} {
      error "sta_load.tcl: SPEF pin $instance/$pin is in no netlist instance and no diode pin"
    }
    if {[dict exists $diodes $instance] && [dict get $diodes $instance] ne $net} {
      error "sta_load.tcl: SPEF puts diode $instance on two nets"
    }
    dict set diodes $instance $net
  }
  dict for {instance net} $diodes {
    set net_object [sta::find_net $net]
    if {$net_object eq "NULL"} {
      error "sta_load.tcl: the netlist has no net $net for diode $instance"
    }
    make_instance $instance $diode_cell
    connect_pin $net_object $instance/$diode_pin
  }
  puts "antenna diodes put back from the SPEF: [dict size $diodes]"

  read_spef $::env(SPEF)

  # A driver whose net is only partly annotated has lost the wire behind a node that the
  # netlist does not have, so its figures would be wrong
  with_output_to_variable annotation {report_parasitic_annotation -report_unannotated}
  set annotation_lines [split $annotation "\n"]
  set partial_line [lsearch -regexp $annotation_lines {^Found [0-9]+ partially unannotated drivers}]
  if {$partial_line < 0} {
    error "sta_load.tcl: no count of partially annotated drivers in the annotation report"
  }
  puts [join [lsearch -all -inline -regexp $annotation_lines {^Found }] "\n"]
  if {[lindex [lindex $annotation_lines $partial_line] 1] > 0} {
    puts [join [lrange $annotation_lines [expr {$partial_line + 1}] end] "\n"]
    error "sta_load.tcl: the SPEF leaves nets of the netlist partly annotated"
  }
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
