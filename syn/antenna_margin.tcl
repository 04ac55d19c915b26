# Timing repair as in repair_limit.tcl, and antenna repair with a 30 % ratio margin. Without
# the margin, one Metal2 net of the conditioner (ratio 229 against 200 at a buffer input) was
# left after global routing and kept its violation through every repair after detailed routing.
if {[info procs repair_timing_helper] ne ""} {
  source [file join [file dirname [info script]] repair_limit.tcl]
}

if {[info commands repair_antennas_plain] eq ""} {
  rename repair_antennas repair_antennas_plain
  proc repair_antennas {args} {
    if {"-ratio_margin" in $args} {
      return [repair_antennas_plain {*}$args]
    }
    return [repair_antennas_plain {*}$args -ratio_margin 30]
  }
}
