# Hold buffers may add up to 40 % of the unit's instances instead of the resizer's 20 %. At the
# 0.2 ns margin every register-to-register path without logic needs one, because the fastest
# clock-to-Q (0.12 ns at the fast corner) is below the margin, and units that are mostly FIFOs,
# job records and pipeline stages have more such paths than 20 % of their cells.
if {[info procs gr_repair_timing_helper] eq ""} {
  rename repair_timing_helper gr_repair_timing_helper
  proc repair_timing_helper {args} {
    gr_repair_timing_helper -max_buffer_percent 40 {*}$args
  }
}
