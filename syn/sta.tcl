# Post-synthesis static timing at the slow and fast corners, without wire parasitics.
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set std_dir $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib
set out_dir $::env(STA_OUT)
set paths_per_unit 10

# LIBRARIES AND DESIGN
define_corners slow fast
read_liberty -corner slow $std_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $std_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach macro [split [string trim $::env(CB_SRAMS)]] {
  read_liberty -corner slow $sram_dir/${macro}_slow_1p08V_125C.lib
  read_liberty -corner fast $sram_dir/${macro}_fast_1p32V_m55C.lib
}

read_verilog $::env(NETLIST)
link_design [expr {[info exists ::env(STA_TOP)] ? $::env(STA_TOP) : "cb_snn"}]
read_sdc $::env(SDC)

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
puts [format "worst hold slack (fast): %.3f ns" [worst_slack fast min]]
puts [format "setup TNS (slow): %.3f ns" [negative_slack_sum slow max]]
puts [format "hold TNS (fast): %.3f ns" [negative_slack_sum fast min]]

# UNITS
# An endpoint belongs to the unit whose instance contains it. Flat netlists keep the
# hierarchy in the instance name with dots, hierarchical ones with slashes.
set units {
  hit  {^g_port\[[0-9]+\][./]u_hit_port}
  bin  {^u_binner[./]}
  seq  {^u_sequencer[./]}
  core {^g_core\[[0-9]+\][./]u_core}
  regs {^u_regs[./]}
  out  {^u_(readout|trigger_out)[./]}
}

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

set paths [find_timing_paths -path_delay max -scenes slow -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack]
foreach unit {hit bin seq core regs out top} {
  set endpoints($unit) {}
}
foreach path $paths {
  set pin [get_property $path endpoint]
  set unit [endpoint_unit [get_full_name $pin]]
  if {[llength $endpoints($unit)] < $paths_per_unit} {
    lappend endpoints($unit) $pin
  }
}

puts "worst setup slack by unit (slow):"
foreach unit {hit bin seq core regs out top} {
  set file [file join $out_dir $unit.txt]
  set pins $endpoints($unit)
  if {[llength $pins] == 0} {
    puts [format "  %-5s no constrained endpoint" $unit]
    set channel [open $file w]
    puts $channel "No constrained endpoint."
    close $channel
    continue
  }
  set worst [get_property [lindex [find_timing_paths -to [lindex $pins 0] -path_delay max \
    -scenes slow] 0] slack]
  puts [format "  %-5s %9.3f ns" $unit $worst]
  set channel [open $file w]
  puts $channel "Worst $paths_per_unit setup endpoints, slow corner, 10.4 ns, after synthesis."
  close $channel
  foreach pin $pins {
    report_checks -to $pin -path_delay max -scenes slow -fields {fanout} -digits 3 >> $file
  }
}

puts "worst hold paths (fast):"
report_checks -path_delay min -scenes fast -group_path_count 3 -format end
