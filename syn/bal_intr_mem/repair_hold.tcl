# Intrinsic memory timing repair

# Let the hold repair insert delay cells
# Every write data and address input runs from a port, clocked 135 ps after
# the edge, to macros that sit at the end of the unit's clock tree and hold
# their inputs 50 ps. Each of the 1,600 input nets therefore needs about
# 150 ps of delay at BC. The platform keeps the HB delay cells from the
# repair (DONT_USE_CELLS), which then pads with BUFx2 cells of 11 to 15 ps
# and runs out of buffers, so the repair takes them here and gives them back
# afterwards.
source [file join [file dirname [info script]] .. repair_limit.tcl]

if {[info procs bal_unit_repair_timing_helper] eq ""} {
  rename repair_timing_helper bal_unit_repair_timing_helper
  proc repair_timing_helper {args} {
    set cells [get_lib_cells $::env(BAL_HOLD_DELAY_CELLS)]
    unset_dont_use $cells
    bal_unit_repair_timing_helper {*}$args
    set_dont_use $cells
  }
}
