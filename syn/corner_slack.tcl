# Clock periods and the worst setup and hold slack of every corner, after the final parasitics
# are read
set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach clock [all_clocks] {
  puts $report [format "period %s %.3f" [get_name $clock] [get_property $clock period]]
}
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    if {[catch {find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1} paths]} {
      puts $report "$check $corner ERROR $paths"
    } elseif {[llength $paths] == 0} {
      puts $report "$check $corner ERROR no constrained path"
    } else {
      puts $report [format "%s %s %.3f" $check $corner \
        [get_property [lindex $paths 0] slack]]
    }
  }
}
close $report
