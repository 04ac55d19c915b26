# Timing repair as in repair_limit.tcl, with outputs repaired for hold against a minimum output
# delay 0.3 ns below the SDC's. At the fast corner the extracted clock tree reaches the
# launching flops up to 0.5 ns earlier than the estimate after global routing, which takes that
# much hold slack from flop to output paths alone, and the hold margin covers the rest. The
# outputs with an earliest change of their own in the SDC (ws_pause and ws_pq_full) keep its
# delay, because their 0.2 crossing time leaves no setup room for more delay cells. The SDC's
# delay is restored after each repair, so the layout is still checked against the SDC.
source [file join [file dirname [info script]] repair_limit.tcl]

if {[info procs repair_timing_limited] eq ""} {
  rename repair_timing_helper repair_timing_limited
  proc repair_timing_helper {args} {
    # Minimum output delay of syn/constraint.sdc: the tree latency and port_min
    set sdc_min_delay -1.0
    set outputs [all_outputs]
    set early [get_ports {ws_pause ws_pq_full}]
    if {[llength $early] != 2} {
      error "repair_outputs.tcl: no ports ws_pause and ws_pq_full"
    }
    set outputs [delete_from_list $outputs $early]
    set_output_delay -min [expr {$sdc_min_delay - 0.3}] -network_latency_included \
      -clock core_clock $outputs
    repair_timing_limited {*}$args
    set_output_delay -min $sdc_min_delay -network_latency_included -clock core_clock $outputs
  }
}
