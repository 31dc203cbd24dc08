# Hold repair with a larger buffer allowance, sourced before clock-tree synthesis and
# global routing of the units that set WKL_MAX_BUFFER_PERCENT

# Every collar fail and chain input of the memory BIST controller goes straight into a
# flop. The port's minimum delay includes only the smallest insertion delay among the
# layout units, and the controller's own tree is about 60 ps later than that at the fast
# corner, so each input still needs about 75 ps of hold delay. That is more buffers than
# the repair's default allowance of 20 % of the instances.
if {[info commands wkl_repair_timing_helper] eq ""} {
  rename repair_timing_helper wkl_repair_timing_helper
  proc repair_timing_helper {args} {
    wkl_repair_timing_helper {*}$args -max_buffer_percent $::env(WKL_MAX_BUFFER_PERCENT)
  }
}
