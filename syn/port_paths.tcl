source [file join [file dirname [info script]] sta_load.tcl]

proc bus_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

# Latest (max) and earliest (min) arrival per bus at the ends of the paths, or the delay from
# the start when through is set. Every bit of a bus has the same port delay.
proc per_bus {from to scene through} {
  set figures [dict create]
  foreach delay {max min} {
    foreach path [find_timing_paths -from $from -to $to -path_delay $delay -scenes $scene \
      -group_path_count 1000000 -endpoint_path_count 1] {
      set points [get_property $path points]
      set time [get_property [lindex $points end] arrival]
      if {$through} {
        set time [expr {$time - [get_property [lindex $points 0] arrival]}]
      }
      set name [bus_name [get_property $path endpoint]]
      if {![dict exists $figures $name $delay] ||
          ($delay eq "max") == ($time > [dict get $figures $name $delay])} {
        dict set figures $name $delay $time
      }
    }
  }
  return $figures
}

proc pick {figures name} {
  return [lmap delay {max min} {expr {[dict exists $figures $name $delay] ?
    [format %.3f [dict get $figures $name $delay]] : "-"}}]
}

# CONNECTED PORTS
# Ports on a connection to another partition are the ends of the figures. Every other port keeps
# its SDC delay and is a start or end point like a flop.
set partition $::env(PARTITION)
set connected {input {} output {}}
set channel [open $::env(CONNECTIONS)]
foreach line [split [read $channel] "\n"] {
  lassign $line kind driver driver_port receiver receiver_port
  if {$kind eq "connection" && $driver eq $partition} {
    dict lappend connected output $driver_port
  }
  if {$kind in {connection unmatched} && $receiver eq $partition} {
    dict lappend connected input $receiver_port
  }
}
close $channel

set sources [all_registers]
set sinks [all_registers -data_pins]
set macros [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *]
if {[llength $macros] > 0} {
  lappend sources {*}$macros
  lappend sinks {*}[get_pins -of_objects $macros -filter "direction == input"]
}
set bits {}
foreach direction {input output} ports [list [all_inputs] [all_outputs]] {
  foreach port $ports {
    set name [bus_name $port]
    if {$name in [dict get $connected $direction]} {
      dict lappend bits $name $port
    } elseif {$name ne "clk"} {
      lappend [expr {$direction eq "input" ? "sources" : "sinks"}] $port
    }
  }
  dict set connected $direction [lsort -unique [dict get $connected $direction]]
  foreach name [dict get $connected $direction] {
    if {![dict exists $bits $name]} {
      error "port_paths.tcl: $sta_top has no $direction port $name"
    }
  }
}
set outputs [concat {*}[lmap name [dict get $connected output] {dict get $bits $name}]]

set out [open $::env(PORT_TIMES).part w]
puts $out "design $sta_top\nnetlist $::env(NETLIST)"
puts $out [format "period %.3f" [get_property [get_clocks core_clock] period]]
foreach scene {slow fast} {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1] 0]
    if {$path eq ""} {
      error "port_paths.tcl: no $check path at the $scene corner"
    }
    puts $out [format "slack %s %s %.3f" $scene $check [get_property $path slack]]
  }
}

# OUTPUTS
foreach scene {slow fast} {
  set figures [expr {[llength $outputs] ? [per_bus $sources $outputs $scene 0] : {}}]
  foreach name [dict get $connected output] {
    puts $out "port $name output $scene [pick $figures $name]"
  }
}

# INPUTS
# The latest and earliest arrival that still meet every check behind the port, at the SDC's
# external delay ahead of the driving cell, and the through delays to connected outputs
foreach name [dict get $connected input] {
  foreach scene {slow fast} {
    set figures {}
    foreach delay {max min} sign {1 -1} {
      set path [lindex [find_timing_paths -from [dict get $bits $name] -to $sinks \
        -path_delay $delay -scenes $scene -group_path_count 1 -sort_by_slack] 0]
      if {$path eq ""} {
        lappend figures -
        continue
      }
      set start [get_property [lindex [get_property $path points] 0] arrival]
      lappend figures [format %.3f [expr {$start + $sign * [get_property $path slack]}]]
    }
    puts $out "port $name input $scene $figures"
    if {[llength $outputs]} {
      set throughs [per_bus [dict get $bits $name] $outputs $scene 1]
      foreach to [lsort [dict keys $throughs]] {
        puts $out "through $name $to $scene [pick $throughs $to]"
      }
    }
  }
}

puts $out end
close $out
file rename -force $::env(PORT_TIMES).part $::env(PORT_TIMES)
