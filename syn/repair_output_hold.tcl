# Timing repair as in repair_limit.tcl, with outputs repaired for hold against a minimum output
# delay OUTPUT_HOLD_EXTRA ns below the SDC's. At the fast corner the extracted clock tree reaches
# the launching flops earlier than the estimates of the clock tree stage and global routing,
# which takes that much hold slack from flop to output paths alone. The outputs named in
# OUTPUT_HOLD_KEEP have an earliest change of their own in the SDC and keep it. Every other
# output must have the SDC's common minimum delay, which is restored after each repair, so the
# layout is still checked against the SDC.
source [file join [file dirname [info script]] repair_limit.tcl]

if {[info procs repair_timing_outputs] eq ""} {
  rename repair_timing_helper repair_timing_outputs
  proc repair_timing_helper {args} {
    # Minimum output delay of syn/constraint.sdc: the tree latency and port_min
    set sdc_min_delay -1.0
    set outputs [all_outputs]
    foreach name $::env(OUTPUT_HOLD_KEEP) {
      set early [get_ports -quiet $name]
      if {[llength $early] == 0} {
        error "repair_output_hold.tcl: no output $name"
      }
      set outputs [delete_from_list $outputs $early]
    }
    set_output_delay -min [expr {$sdc_min_delay - $::env(OUTPUT_HOLD_EXTRA)}] \
      -network_latency_included -clock core_clock $outputs
    repair_timing_outputs {*}$args
    set_output_delay -min $sdc_min_delay -network_latency_included -clock core_clock $outputs
  }
}
