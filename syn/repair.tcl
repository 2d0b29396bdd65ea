# Repair budget of the flow

# Let the repair add buffers up to the whole cell count of the design, not
# the stock fifth. A unit whose inputs go straight to registers needs a chain
# of hold buffers on every input bit, because the 20 ps minimum input delay
# does not cover the clock latency at the registers, and a small unit then
# reaches the stock limit with hold still failing.
#
# The resizer takes at most the whole cell count in one call, so a design
# whose hold chains need more than that is repaired again from where the
# last call stopped, up to REPAIR_ROUNDS calls.
if {[info procs ::repair_timing_stock] == ""} {
  rename ::repair_timing_helper ::repair_timing_stock
  proc ::repair_timing_helper {args} {
    set rounds 1
    if {[info exists ::env(REPAIR_ROUNDS)]} {
      set rounds $::env(REPAIR_ROUNDS)
    }

    # Repeat only on the buffer limit
    for {set round 1} {$round <= $rounds} {incr round} {
      set failed [catch {
        ::repair_timing_stock {*}$args -max_buffer_percent $::env(REPAIR_BUFFER_PERCENT)
      } message options]
      if {!$failed} {
        return
      }
      if {$round == $rounds || ![string match *RSZ-0060* $message]} {
        return -options $options $message
      }
      puts "Repair round $round stopped at the buffer limit, starting round [expr {$round + 1}] of $rounds"
    }
  }
}
