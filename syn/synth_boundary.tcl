# Timing of one unit with the units that it holds as extracted models

set root $::env(BAL_ROOT)
set out $::env(BAL_SYNTH_OUT)
set top $::env(BAL_SYNTH_TOP)
set unit $::env(BAL_BOUNDARY_UNIT)

# Read the cells, the macros and the models of the units held
foreach lib [concat $::env(BAL_SYNTH_LIBS) $::env(BAL_BOUNDARY_MODELS)] {
  read_liberty $lib
}
read_verilog $out/${top}_boundary.v
link_design $top

# Fail on a held unit without a model, which would leave its paths untimed
set missing {}
foreach cell [get_cells -hierarchical *] {
  if { ![get_property $cell is_hierarchical] && [get_property $cell liberty_cell] in {"" NULL} } {
    lappend missing [get_full_name $cell]
  }
}
if { [llength $missing] > 0 } {
  puts "synth_boundary: [llength $missing] instances without a model, first [lindex $missing 0]"
  exit 1
}
read_sdc $root/syn/constraint.sdc

# Leave resets out until they are buffered in the layout
set_false_path -from [get_ports rst_n]
set sta_recovery_removal_checks_enabled 0

# Write the worst slack and the worst paths, one per endpoint
set stream [open $out/boundary.txt w]
puts $stream "wns [format %.1f [sta::worst_slack -max]]"
puts $stream "tns [format %.1f [sta::total_negative_slack -max]]"
set paths [find_timing_paths -path_delay max -group_path_count 5 -endpoint_path_count 1 -sort_by_slack]
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $stream "path [format %.1f [get_property $path slack]] $start $end"
}
close $stream
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout net} -digits 1 \
  > $out/boundary_paths.rpt

# Extract this unit's own model for the unit that holds it
write_timing_model -library_name ${unit}_model -cell_name $unit $out/$unit.model.lib
puts "synth_boundary: $unit done"
