# Repair budget of the flow

# Let the repair add buffers up to the whole cell count of the design, not
# the stock fifth. A unit whose inputs go straight to registers needs a chain
# of hold buffers on every input bit, because the 20 ps minimum input delay
# does not cover the clock latency at the registers, and a small unit then
# reaches the stock limit with hold still failing.
if {[info procs ::repair_timing_stock] == ""} {
  rename ::repair_timing_helper ::repair_timing_stock
  proc ::repair_timing_helper {args} {
    ::repair_timing_stock {*}$args -max_buffer_percent $::env(REPAIR_BUFFER_PERCENT)
  }
}
