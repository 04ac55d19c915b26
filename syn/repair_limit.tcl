# Timing repair with a buffer limit of 40 % of the instances instead of 20 %. The pooling
# lane's ports feed about 3,000 flops and macro pins directly, and against the ideal clock at
# the ports these need about 4,600 hold buffers. The partitions that repair hold to 0.45 ns
# need the same room for the delay cells of their short flop to flop paths.
if {[info procs repair_timing_default] eq ""} {
  rename repair_timing_helper repair_timing_default
  proc repair_timing_helper {args} {
    repair_timing_default {*}$args -max_buffer_percent 40
  }
}
