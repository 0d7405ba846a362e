# Ballater-LDPC timing repair buffer limit

# Raise the timing repair's buffer limit
# Every output must hold its value for 0.05 of the period after the
# neighbours' clock edge, about 130 ps more than its flop and wire give, so
# the hold repair puts a chain of delay buffers on every output. In units
# with many outputs for their size these chains pass the repair's default
# limit of 20 % of the instances (RSZ-0060) before the margin is met. The
# flow sources this file before its clock tree and global route steps, the
# two steps that repair timing.
if {[info procs bal_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper bal_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    bal_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(BAL_MAX_BUFFER_PERCENT)
  }
}
