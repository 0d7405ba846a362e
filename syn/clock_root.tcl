# Clock root delay of the shallowest units

# Delay the clock at the unit's root to the neighbours' tree latency
# The port budgets assume that the unit's leaves see the clock about as late
# as its neighbours' (neighbour_tree_latency in the SDC). In the subsystem the
# top tree taps a unit with a tree one or two buffers deep that much earlier,
# so a unit laid out alone carries that share of the top tree as a chain of
# cells between its clock pin and its own tree. BAL_CLOCK_ROOT_CELLS names the
# chain's cells from the pin inward. The chain is built once, after the clock
# tree step and before its timing repair. The tool may add a number to each
# cell's name, so a later step looks for the prefix.
proc bal_clock_root_delay {} {
  if {![info exists ::env(BAL_CLOCK_ROOT_CELLS)] || $::env(BAL_CLOCK_ROOT_CELLS) eq ""} {
    return
  }
  set block [ord::get_db_block]
  foreach inst [$block getInsts] {
    if {[string match bal_clock_root_* [$inst getName]]} {
      return
    }
  }

  # Place the chain at the clock pin
  set pin [$block findBTerm clk]
  set box [[lindex [$pin getBPins] 0] getBBox]
  set dbu [$block getDbUnitsPerMicron]
  set x [expr {double([$box xCenter]) / $dbu}]
  set y [expr {double([$box yCenter]) / $dbu}]
  set net [[$pin getNet] getName]

  # Insert each cell between the pin and the cells before it
  set cells [lreverse $::env(BAL_CLOCK_ROOT_CELLS)]
  for {set index 0} {$index < [llength $cells]} {incr index} {
    insert_buffer -buffer_cell [lindex $cells $index] -net $net -location [list $x $y] \
      -buffer_name bal_clock_root_$index -net_name bal_clock_root_net_$index
  }
  puts "clock root: [llength $cells] cells between clk and the tree ($::env(BAL_CLOCK_ROOT_CELLS))"

  detailed_placement
  estimate_parasitics -placement
  report_clock_skew -hold
}
