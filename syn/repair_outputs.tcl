# Timing repair as in repair_limit.tcl, with outputs repaired for hold against a minimum output
# delay 0.5 ns below the SDC's. At the fast corner the extracted clock tree reaches the
# launching flops up to 0.5 ns earlier than the estimate after global routing, which takes that
# much hold slack from flop to output paths alone. The SDC's delay is restored after each
# repair, so the layout is still checked against the SDC.
source [file join [file dirname [info script]] repair_limit.tcl]

if {[info procs repair_timing_limited] eq ""} {
  rename repair_timing_helper repair_timing_limited
  proc repair_timing_helper {args} {
    # Minimum output delay of syn/constraint.sdc, 0.3 ns less the 0.9 ns tree latency
    set sdc_min_delay -0.6
    set outputs [all_outputs]
    set_output_delay -min [expr {$sdc_min_delay - 0.5}] -network_latency_included \
      -clock core_clock $outputs
    repair_timing_limited {*}$args
    set_output_delay -min $sdc_min_delay -network_latency_included -clock core_clock $outputs
  }
}
