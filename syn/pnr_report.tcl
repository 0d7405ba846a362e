# Sign-off figures of one routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time the routed design with extracted parasitics
set_propagated_clock [all_clocks]
set spef_file $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef_file] } {
  read_spef $spef_file
} else {
  puts "pnr_report: no 6_final.spef, parasitics estimated from global routes"
  estimate_parasitics -global_routing
}

set results [dict create unit $::env(DESIGN_NICKNAME)]

# Count cells and area without fill, decap and tap cells
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if { [string match "FILLER*" $name] || [string match "DECAP*" $name] || [string match "TAPCELL*" $name] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]] }]
}
dict set results cells $cells
dict set results macros $macros
dict set results area [format %.1f $area]

# Take utilization against the core area
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
dict set results utilization [format %.1f [expr { 100.0 * $area / $core_area }]]

# Report slack per corner in picoseconds
foreach corner $::env(CORNERS) {
  dict set results wns_setup_$corner [format %.1f [sta::worst_slack -corner $corner -max]]
  dict set results tns_setup_$corner [format %.1f [sta::total_negative_slack -corner $corner -max]]
  dict set results wns_hold_$corner [format %.1f [sta::worst_slack -corner $corner -min]]
  dict set results tns_hold_$corner [format %.1f [sta::total_negative_slack -corner $corner -min]]
}

# Count signal nets with pins but no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
dict set results unrouted $unrouted

# Take the router's final violation count from its log
set drc ""
set log_file $::env(LOG_DIR)/5_2_route.log
if { [file exists $log_file] } {
  set stream [open $log_file r]
  foreach line [split [read $stream] "\n"] {
    if { [regexp {Number of violations = ([0-9]+)} $line -> count] } {
      set drc $count
    }
  }
  close $stream
}
dict set results drc $drc

# Write one key=value line for the summary
set line "pnr_result"
dict for {key value} $results {
  append line " $key=$value"
}
puts $line
set stream [open $::env(REPORTS_DIR)/bal_pnr_result.txt w]
puts $stream $line
close $stream
