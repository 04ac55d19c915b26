# CROSSING PAIRS
# Driver partition and port, receiver partition and port, and the crossing time of the SDC as a
# fraction of the period, repeated from syn/constraint.sdc. The sequencer and ingest keep their
# own port budgets. cfg_ws_refuse has no receiver outside the assertions.
set crossing_pairs {
  ingest ing_gsn        cond   ing_gsn       0.19
  cond   ing_ready      ingest ing_ready     0.4
  binner desc_valid     seq    desc_valid    0.4
  binner desc_head      seq    desc_head     0.4
  seq    pool_rd_en     lane   pool_rd_en    0.6
  seq    pool_rd_addr   lane   pool_rd_addr  0.6
  binner lane_data      lane   in_data       0.3
  lane   in_ready       binner lane_ready    0.45
  binner lane_valid     lane   in_valid      0.7
  lane   done_valid     binner done_valid    0.2
  binner done_ready     lane   done_ready    0.7
  lane   pool_stall     binner lane_stall    0.6
  regs   ws_pause       binner cfg_ws_pause  0.2
  regs   ws_pq_full     binner cfg_ws_pq_full 0.2
  binner cfg_ws_accept  regs   ws_accept     0.45
  binner win_opened     regs   win_opened    0.9
  binner win_refused    regs   win_refused   0.9
  binner release_miss   regs   release_miss  0.9
  binner pool_stall     regs   pool_stall    0.9
}

proc bus_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

proc keep_worst {table_name key slack} {
  upvar $table_name table
  if {![dict exists $table $key] || $slack < [dict get $table $key]} {
    dict set table $key $slack
  }
}

proc pair_sides {partition} {
  global crossing_pairs
  set sides {}
  foreach {driver driver_port receiver receiver_port fraction} $crossing_pairs {
    if {$driver eq $partition} {
      lappend sides $driver_port output $fraction
    }
    if {$receiver eq $partition} {
      lappend sides $receiver_port input $fraction
    }
  }
  return $sides
}

proc signed {value} {
  return [format %+.3f $value]
}

# PAIR REPORT
# Run without a design, on the port figures that the layout runs of the partitions wrote.
proc read_partition {file_name} {
  set result [dict create status timed ports {} throughs {} slacks {}]
  set channel [open $file_name]
  set complete 0
  foreach line [split [read $channel] "\n"] {
    if {[string trim $line] eq ""} {
      continue
    }
    set fields [lrange $line 1 end]
    switch -- [lindex $line 0] {
      missing {
        close $channel
        return [dict create status missing reason [lindex $fields 0]]
      }
      design - netlist - period {
        dict set result [lindex $line 0] [lindex $fields 0]
      }
      slack {
        dict set result slacks {*}$fields
      }
      port {
        dict set result ports [lindex $fields 0] [lrange $fields 1 end]
      }
      through {
        dict lappend result throughs $fields
      }
      end {
        set complete 1
      }
      default {
        close $channel
        error "port_paths.tcl: cannot parse '$line' in $file_name"
      }
    }
  }
  close $channel
  if {!$complete} {
    return [dict create status missing reason "port figures are incomplete"]
  }
  return $result
}

# The other side of a pair port
proc pair_partner {key port} {
  global crossing_pairs
  foreach {driver driver_port receiver receiver_port fraction} $crossing_pairs {
    if {$driver eq $key && $driver_port eq $port} {
      return [list $receiver $receiver_port]
    }
    if {$receiver eq $key && $receiver_port eq $port} {
      return [list $driver $driver_port]
    }
  }
  error "port_paths.tcl: $key $port is in no crossing pair"
}

# Figure of one pair port, with every path that runs through the partition from or to another
# crossing port followed to the flops on the far side. The result is a time, "none" when no
# path exists, or "missing" when a partition on the way was not timed. Setup takes the latest
# arrival at an output and the latest allowed arrival at an input, hold the earliest of both.
proc port_time {key port check} {
  global info visiting missing_on_way
  if {[dict get $info($key) status] ne "timed"} {
    lappend missing_on_way $key
    return missing
  }
  if {[info exists visiting([list $key $port])]} {
    error "port_paths.tcl: combinational loop through $key $port"
  }
  set visiting([list $key $port]) 1
  lassign [dict get $info($key) ports $port] direction setup - - hold - -
  set result [expr {$check eq "setup" ? $setup : $hold}]
  if {$result eq "-"} {
    set result none
  }
  set output [expr {$direction eq "output"}]
  set setup_check [expr {$check eq "setup"}]
  foreach through [dict get $info($key) throughs] {
    lassign $through from to delay_max delay_min
    set delay [expr {$setup_check ? $delay_max : $delay_min}]
    if {$delay eq "-" || ($output && $to ne $port) || (!$output && $from ne $port)} {
      continue
    }
    set other [expr {$output ? $from : $to}]
    set far [port_time {*}[pair_partner $key $other] $check]
    if {$far eq "missing" || $result eq "missing"} {
      set result missing
      continue
    }
    if {$far eq "none"} {
      continue
    }
    # Arrivals move forward through the partition, required times back
    set candidate [expr {$output ? $far + $delay : $far - $delay}]
    set later [expr {$output == $setup_check}]
    if {$result eq "none" || ($later && $candidate > $result) ||
        (!$later && $candidate < $result)} {
      set result $candidate
    }
  }
  unset visiting([list $key $port])
  return $result
}

proc time_text {value own {offset ""}} {
  if {[string is double -strict $value]} {
    set shown [expr {$offset eq "" ? $value : $offset - $value}]
    return [format "%.3f%s" $shown [expr {$value == $own ? "" : "*"}]]
  }
  if {$value eq "missing" && [string is double -strict $own]} {
    set shown [expr {$offset eq "" ? $own : $offset - $own}]
    return [format "%.3f?" $shown]
  }
  return -
}

proc pair_report {dir given} {
  global crossing_pairs info visiting missing_on_way
  set keys {}
  foreach {driver driver_port receiver receiver_port fraction} $crossing_pairs {
    foreach key [list $driver $receiver] {
      if {[lsearch -exact $keys $key] < 0} {
        lappend keys $key
      }
    }
  }
  foreach key $given {
    if {[lsearch -exact $keys $key] < 0} {
      lappend keys $key
    }
  }

  # Partitions
  set failures 0
  set period ""
  puts "partitions:"
  foreach key $keys {
    set file_name [file join $dir $key.txt]
    if {[lsearch -exact $given $key] < 0} {
      set info($key) [dict create status missing reason "not given"]
    } elseif {![file exists $file_name]} {
      set info($key) [dict create status missing reason "timing run failed, see $key.log"]
    } else {
      set info($key) [read_partition $file_name]
    }
    if {[dict get $info($key) status] ne "timed"} {
      incr failures
      puts [format "  %-7s MISSING  %s" $key [dict get $info($key) reason]]
      continue
    }
    if {$period eq ""} {
      set period [dict get $info($key) period]
    } elseif {$period != [dict get $info($key) period]} {
      error "port_paths.tcl: $key has period [dict get $info($key) period], not $period"
    }
    set slacks [dict get $info($key) slacks]
    puts [format "  %-7s timed    %s, setup slow %s fast %s, hold slow %s fast %s ns" $key \
      [dict get $info($key) design] [signed [dict get $slacks slow setup]] \
      [signed [dict get $slacks fast setup]] [signed [dict get $slacks slow hold]] \
      [signed [dict get $slacks fast hold]]]
    puts "          [dict get $info($key) netlist]"
  }
  if {$period eq ""} {
    puts "no partition was timed"
    return 1
  }

  # Pairs
  puts ""
  puts [format "crossing pairs, period %.3f ns, setup slow, hold fast:" $period]
  puts [format "  %-22s %-21s %5s %9s %9s %8s %8s %8s  %s" driver receiver cross \
    "drv arr" "rcv req" sum setup hold result]
  set counts [dict create fits 0 fails 0 "not timed" 0 "no path" 0]
  foreach {driver driver_port receiver receiver_port fraction} $crossing_pairs {
    array unset visiting
    set missing_on_way {}
    set own {}
    set figures {}
    foreach key [list $driver $driver $receiver $receiver] \
      port [list $driver_port $driver_port $receiver_port $receiver_port] \
      check {setup hold setup hold} index {1 4 1 4} {
      lappend figures [port_time $key $port $check]
      if {[dict get $info($key) status] eq "timed"} {
        lappend own [lindex [dict get $info($key) ports $port] $index]
      } else {
        lappend own -
      }
    }
    lassign $figures arrival earliest latest allowed
    lassign $own own_arrival own_earliest own_latest own_allowed

    set driver_text [time_text $arrival $own_arrival]
    set receiver_text [time_text $latest $own_latest $period]
    set sum -
    set setup_margin -
    set hold_margin -
    set note ""
    if {[lsearch -exact $figures missing] >= 0} {
      set result "not timed"
      set note " ([join [lsort -unique $missing_on_way] ", "] missing)"
    } else {
      if {$arrival ne "none" && $latest ne "none"} {
        set sum [format %.3f [expr {$arrival + $period - $latest}]]
        set setup_margin [signed [expr {$latest - $arrival}]]
      }
      if {$earliest ne "none" && $allowed ne "none"} {
        set hold_margin [signed [expr {$earliest - $allowed}]]
      }
      if {$setup_margin eq "-" && $hold_margin eq "-"} {
        set result "no path"
      } elseif {($setup_margin ne "-" && $setup_margin < 0) ||
                ($hold_margin ne "-" && $hold_margin < 0)} {
        set result fails
      } else {
        set result fits
      }
    }
    dict incr counts $result
    puts [format "  %-22s %-21s %5.2f %9s %9s %8s %8s %8s  %s%s" "$driver $driver_port" \
      "$receiver $receiver_port" $fraction $driver_text $receiver_text $sum $setup_margin \
      $hold_margin $result $note]
  }
  puts "  * through another crossing port of the partition, ? own paths only, the rest not timed"

  # Worst bits
  puts ""
  puts "own paths of each port, worst bit (ns after the clock edge at the partition's clock port):"
  foreach key $keys {
    if {[dict get $info($key) status] ne "timed"} {
      continue
    }
    dict for {port figures} [dict get $info($key) ports] {
      lassign $figures direction setup setup_bit setup_far hold hold_bit hold_far
      set way [expr {$direction eq "output" ? "from" : "to"}]
      set text [expr {$direction eq "output" ? "arrival" : "allowed arrival"}]
      if {$setup eq "-" && $hold eq "-"} {
        puts "  $key $port: none"
        continue
      }
      puts "  $key $port: latest $text $setup at $setup_bit $way $setup_far,\
        earliest $hold at $hold_bit $way $hold_far"
    }
    foreach through [dict get $info($key) throughs] {
      lassign $through from to delay_max delay_min
      puts "  $key $from to $to: through delay $delay_max (slow, longest), $delay_min (fast,\
        shortest)"
    }
  }

  puts ""
  puts "pairs: [dict get $counts fits] fit, [dict get $counts fails] fail,\
    [dict get $counts {no path}] with no timing path, [dict get $counts {not timed}] not timed"
  if {$failures > 0 || [dict get $counts fails] > 0 || [dict get $counts {not timed}] > 0} {
    puts "crossing check FAILED"
    return 1
  }
  puts "crossing check passed"
  return 0
}

if {[info exists ::env(CROSSING_DIR)]} {
  set given [expr {[info exists ::env(CROSSING_GIVEN)] ? $::env(CROSSING_GIVEN) : ""}]
  exit [pair_report $::env(CROSSING_DIR) $given]
}

source [file join [file dirname [info script]] sta_load.tcl]

# INPUT TO OUTPUT
# Every input bit is traced on its own, because a path search from all inputs keeps only the
# worst start point per output. The longest and shortest delay from the input's external delay
# to the output port is kept for the crossing ports.
proc keep_delay {table_name key delay longest} {
  upvar $table_name table
  if {![dict exists $table $key] || ($longest && $delay > [dict get $table $key]) ||
      (!$longest && $delay < [dict get $table $key])} {
    dict set table $key $delay
  }
}

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set pairs [dict create]
set delays [dict create]
foreach port $inputs {
  foreach delay {max min} scene {slow fast} {
    foreach path [find_timing_paths -from $port -to [all_outputs] -path_delay $delay \
      -scenes $scene -group_path_count 100000 -endpoint_path_count 1] {
      set output [bus_name [get_property $path endpoint]]
      set key [list [bus_name $port] $output $delay]
      keep_worst pairs $key [get_property $path slack]
      set points [get_property $path points]
      keep_delay delays $key [expr {[get_property [lindex $points end] arrival] -
        [get_property [lindex $points 0] arrival]}] [expr {$delay eq "max"}]
    }
  }
}

puts "input to output paths of $sta_top, worst slack in ns:"
puts [format "  %-24s %-24s %9s %9s" input output "setup" "hold"]
set listed {}
foreach key [lsort [dict keys $pairs]] {
  lassign $key from to
  if {[lsearch -exact $listed [list $from $to]] >= 0} {
    continue
  }
  lappend listed [list $from $to]
  set slacks {}
  foreach delay {max min} {
    if {[dict exists $pairs [list $from $to $delay]]} {
      lappend slacks [format %.3f [dict get $pairs [list $from $to $delay]]]
    } else {
      lappend slacks -
    }
  }
  puts [format "  %-24s %-24s %9s %9s" $from $to {*}$slacks]
}
puts "input to output pairs: [llength $listed]"

# PORTS AND CLOCKED CELLS
# Flops and SRAM macros
set macros [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *]
set launches [concat [all_registers] $macros]
set captures [all_registers -data_pins]
if {[llength $macros] > 0} {
  set captures [concat $captures [get_pins -of_objects $macros -filter "direction == input"]]
}

set edges [dict create]
foreach port $inputs {
  set paths [find_timing_paths -from $port -to $captures -path_delay max -scenes slow]
  if {[llength $paths] > 0} {
    keep_worst edges [list input [bus_name $port]] [get_property [lindex $paths 0] slack]
  }
}
foreach path [find_timing_paths -from $launches -to [all_outputs] -path_delay max -scenes slow \
  -group_path_count 100000 -endpoint_path_count 1] {
  set port [get_property $path endpoint]
  keep_worst edges [list output [bus_name $port]] [get_property $path slack]
}

puts "worst setup slack between a port and a flop or macro (slow), in ns:"
foreach key [lsort [dict keys $edges]] {
  puts [format "  %-6s %-24s %9.3f" {*}$key [dict get $edges $key]]
}

# CROSSING PORTS
# A port's own figure covers its paths to or from flops, macros and the ports that are not
# crossing ports. The driver's figure is the arrival at its output port. The receiver's figure
# is the latest (setup) or earliest (hold) arrival of the external delay at its input port that
# still meets every check behind it. That point lies ahead of the SDC's driving cell, so the
# delay of that cell is counted on top of the driver's own output stage.
proc port_bits {name direction} {
  set ports [expr {$direction eq "input" ? [all_inputs] : [all_outputs]}]
  set bits {}
  foreach port $ports {
    if {[bus_name $port] eq $name} {
      lappend bits $port
    }
  }
  return $bits
}

# Arrival at the port for an output, latest or earliest allowed arrival for an input. Every bit
# of a port has the same external delay, so the path of least slack gives the worst bit.
proc port_figures {name direction} {
  global sources sinks
  set bits [port_bits $name $direction]
  if {[llength $bits] == 0} {
    error "port_paths.tcl: $::sta_top has no $direction port $name"
  }
  set figures {}
  foreach {delay scene} {max slow min fast} {
    if {$direction eq "input"} {
      set ends [list -from $bits -to $sinks]
    } else {
      set ends [list -from $sources -to $bits]
    }
    set path [lindex [find_timing_paths {*}$ends -path_delay $delay -scenes $scene \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] 0]
    if {$path eq ""} {
      lappend figures - - -
      continue
    }
    set points [get_property $path points]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    if {$direction eq "output"} {
      set time [get_property [lindex $points end] arrival]
      lappend figures [format %.3f $time] $end $start
    } else {
      set arrival [get_property [lindex $points 0] arrival]
      set slack [get_property $path slack]
      set time [expr {$delay eq "max" ? $arrival + $slack : $arrival - $slack}]
      lappend figures [format %.3f $time] $start $end
    }
  }
  return $figures
}

proc write_port_times {partition_key file_name} {
  global crossings sta_top inputs delays launches captures sources sinks
  set sides [pair_sides $partition_key]

  # Crossing times must agree with the SDC
  if {[info exists crossings] && [dict exists $crossings $sta_top]} {
    foreach {name direction fraction} [dict get $crossings $sta_top] {
      set found 0
      foreach {side_port side_direction side_fraction} $sides {
        if {$side_port eq $name && $side_direction eq $direction && $side_fraction == $fraction} {
          set found 1
        }
      }
      if {!$found} {
        error "port_paths.tcl: SDC crossing $name $direction $fraction of $sta_top has no pair"
      }
    }
  }

  set crossing_names(input) {}
  set crossing_names(output) {}
  foreach {name direction fraction} $sides {
    lappend crossing_names($direction) $name
  }
  set sources $launches
  foreach port $inputs {
    if {[lsearch -exact $crossing_names(input) [bus_name $port]] < 0} {
      lappend sources $port
    }
  }
  set sinks $captures
  foreach port [all_outputs] {
    if {[lsearch -exact $crossing_names(output) [bus_name $port]] < 0} {
      lappend sinks $port
    }
  }

  set temporary $file_name.part
  set channel [open $temporary w]
  puts $channel [list design $sta_top]
  puts $channel [list netlist $::env(NETLIST)]
  puts $channel [list period [format %.3f [get_property [get_clocks core_clock] period]]]
  foreach scene {slow fast} {
    foreach {check delay} {setup max hold min} {
      set path [lindex [find_timing_paths -path_delay $delay -scenes $scene \
        -group_path_count 1] 0]
      if {$path eq ""} {
        error "port_paths.tcl: no $check path at the $scene corner"
      }
      puts $channel [list slack $scene $check [format %.3f [get_property $path slack]]]
    }
  }

  # Paths between two crossing ports
  set through_ports {}
  foreach from $crossing_names(input) {
    foreach to $crossing_names(output) {
      set through [list $from $to]
      foreach delay {max min} {
        if {[dict exists $delays [list $from $to $delay]]} {
          lappend through [format %.3f [dict get $delays [list $from $to $delay]]]
          lappend through_ports $from $to
        } else {
          lappend through -
        }
      }
      if {[lrange $through 2 end] ne {- -}} {
        puts $channel [list through {*}$through]
      }
    }
  }

  puts "crossing ports of $partition_key, own paths (ns after the clock edge):"
  foreach {name direction fraction} $sides {
    set figures [port_figures $name $direction]
    # A port with neither own nor through paths must have no path at all
    if {[lindex $figures 0] eq "-" && [lindex $figures 3] eq "-" &&
        [lsearch -exact $through_ports $name] < 0} {
      set side [expr {$direction eq "input" ? "-from" : "-to"}]
      foreach bit [port_bits $name $direction] {
        if {[llength [find_timing_paths $side $bit -unconstrained -group_path_count 1]] > 0} {
          error "port_paths.tcl: $name has unconstrained paths"
        }
      }
    }
    puts $channel [list port $name $direction {*}$figures]
    puts [format "  %-6s %-16s %s" $direction $name $figures]
  }
  puts $channel end
  close $channel
  file rename -force $temporary $file_name
}

if {[info exists ::env(PORT_TIMES)]} {
  write_port_times $::env(PARTITION) $::env(PORT_TIMES)
}
