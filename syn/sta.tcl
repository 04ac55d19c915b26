# Post-synthesis static timing at the slow and fast corners, without wire parasitics.
set out_dir $::env(STA_OUT)
set paths_per_unit 10

source [file join [file dirname [info script]] sta_load.tcl]

# Before placement the reset net is one unbuffered net to every flop, so its delay here says
# nothing. Reset paths are left out of this report only, and the layout flow times them.
set_false_path -from [get_ports rst_n]

# SUMMARY
proc worst_slack {scene delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no $delay path at the $scene corner"
  }
  return [get_property [lindex $paths 0] slack]
}

proc negative_slack_sum {scene delay} {
  set total 0.0
  foreach path [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [get_property $path slack]}]
  }
  return $total
}

puts [format "worst setup slack (slow): %.3f ns" [worst_slack slow max]]
puts [format "setup TNS (slow): %.3f ns" [negative_slack_sum slow max]]

# HOLD
# The SRAM macros want about 0.47 ns of hold at their inputs, which only the clock tree and the
# hold repair of a layout can provide. Hold at macro inputs is therefore reported on its own and
# left to the layouts, while every flop and output must meet hold here.
set macros [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *]
set macro_inputs {}
if {[llength $macros] > 0} {
  set macro_inputs [get_pins -of_objects $macros -filter "direction == input"]
}
# The macros count as registers too, so the worst hold path that ends at a flop or an output is
# the first one, in slack order, whose endpoint is not a macro pin.
proc macro_pin {pin} {
  if {[catch {get_cells -of_objects $pin} cell] || [llength $cell] == 0} {
    return 0
  }
  return [string match RM_IHPSG13_* [get_property $cell ref_name]]
}

proc worst_hold {want_macro} {
  foreach path [find_timing_paths -path_delay min -scenes fast -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack] {
    if {[macro_pin [get_property $path endpoint]] == $want_macro} {
      return [get_property $path slack]
    }
  }
  error "no hold path at the fast corner"
}

puts [format "worst hold slack (fast), flops and outputs: %.3f ns" [worst_hold 0]]
if {[llength $macro_inputs] > 0} {
  puts [format "worst hold slack (fast), macro inputs, left to layout: %.3f ns" [worst_hold 1]]
}
puts [format "hold TNS (fast), all endpoints: %.3f ns" [negative_slack_sum fast min]]

# UNITS
# An endpoint belongs to the unit whose instance contains it. Flat netlists keep the
# hierarchy in the instance name with dots, hierarchical ones with slashes.
set units {}
set unit_file [open [file join [file dirname [info script]] units.txt]]
foreach line [split [read $unit_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  if {[llength $line] < 3} {
    error "units.txt: cannot parse '$line'"
  }
  set key [lindex $line 0]
  set patterns {}
  foreach path [split [lindex $line 1] ,] {
    lappend patterns [string map {[ {\[} ] {\]} . {[./]} # {[0-9]+}} $path]
  }
  lappend units $key "^([join $patterns |])\[./\]"
}
close $unit_file
if {[llength $units] == 0} {
  error "no unit in units.txt"
}
set unit_keys [concat [dict keys $units] top]

proc endpoint_unit {name} {
  global units
  set name [string map {\\ {}} $name]
  foreach {unit pattern} $units {
    if {[regexp $pattern $name]} {
      return $unit
    }
  }
  return top
}

# Every flop data pin and macro input is sorted into its unit, and the output ports go to top
foreach unit $unit_keys {
  set endpoints($unit) {}
}
set candidates [concat [all_registers -data_pins] $macro_inputs]
foreach pin $candidates {
  lappend endpoints([endpoint_unit [get_full_name $pin]]) $pin
}
set endpoints(top) [concat $endpoints(top) [all_outputs]]

puts "worst setup slack by unit (slow):"
foreach unit $unit_keys {
  set file [file join $out_dir $unit.txt]
  set paths {}
  if {[llength $endpoints($unit)] > 0} {
    set paths [find_timing_paths -to $endpoints($unit) -path_delay max -scenes slow \
      -group_path_count $paths_per_unit -endpoint_path_count 1 -sort_by_slack]
  }
  if {[llength $paths] == 0} {
    error "no constrained endpoint in unit $unit"
  }
  puts [format "  %-5s %9.3f ns" $unit [get_property [lindex $paths 0] slack]]
  set channel [open $file w]
  puts $channel "Worst $paths_per_unit setup endpoints, slow corner, 10.4 ns, after synthesis."
  close $channel
  report_checks -to $endpoints($unit) -path_delay max -scenes slow \
    -group_path_count $paths_per_unit -endpoint_path_count 1 -fields {fanout} -digits 3 >> $file
}

puts "worst hold paths (fast):"
report_checks -path_delay min -scenes fast -group_path_count 3 -format end
