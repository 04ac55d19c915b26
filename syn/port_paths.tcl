source [file join [file dirname [info script]] sta_load.tcl]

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

# INPUT TO OUTPUT
# Every input bit is traced on its own, because a path search from all inputs keeps only the
# worst start point per output.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set pairs [dict create]
foreach port $inputs {
  foreach delay {max min} scene {slow fast} {
    foreach path [find_timing_paths -from $port -to [all_outputs] -path_delay $delay \
      -scenes $scene -group_path_count 100000 -endpoint_path_count 1] {
      set output [bus_name [get_property $path endpoint]]
      keep_worst pairs [list [bus_name $port] $output $delay] [get_property $path slack]
    }
  }
}

puts "input to output paths of $::env(STA_TOP), worst slack in ns:"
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
