# Timing repair buffer limit

# Raise the timing repair's buffer limit to the unit's BAL_MAX_BUFFER_PERCENT
# A unit whose clock tree is much deeper or much shallower than the port
# clock's latency must delay every input or every output that a flop takes
# or drives directly. In the largest units and in the smallest these delays
# pass the repair's default limit of 20 % of the instances (RSZ-0060) before
# hold is met. The flow sources this file before its clock tree and global
# route steps, the two steps that repair timing.
source [file join [file dirname [info script]] clock_root.tcl]

if {[info procs bal_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper bal_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    bal_clock_root_delay
    bal_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(BAL_MAX_BUFFER_PERCENT)
  }
}
