# Intrinsic memory macro grid

# Place the 72 banks in a grid of bank blocks
# Each bank is a wrapper of three rows of two fakeram7_64x25 macros. The two
# macros of a row face each other across a channel for their left-edge pins,
# and the rows between bank blocks are left for the read multiplexers. The
# flow's macro placer found no placement of the 432 macros (MPL-0040), so
# they are placed here and fixed, and the placer then has none to move.
set block [ord::get_db_block]
set banks [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  if { ![regexp {g_buffer\\?\[(\d+)\\?\]\.g_bank\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} \
          [$inst getName] -> buffer bank row column] } {
    error "macro_grid: unexpected macro [$inst getName]"
  }
  dict set banks [format "%d %02d" $buffer $bank] "$row $column" $inst
}

# Size the grid to the core
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_width [expr { [ord::dbu_to_microns [$core xMax]] - $core_x }]
set core_height [expr { [ord::dbu_to_microns [$core yMax]] - $core_y }]
set macro_width 13.11
set macro_height 6.0
set pin_channel 6.048
set row_gap 0.54
set bank_width [expr { 2 * $macro_width + $pin_channel }]
set bank_height [expr { 3 * $macro_height + 2 * $row_gap }]
set columns 9
set rows [expr { int(ceil([dict size $banks] / double($columns))) }]
set pitch_x [expr { $core_width / $columns }]
set pitch_y [expr { $core_height / $rows }]
if { $pitch_x < $bank_width + 4 || $pitch_y < $bank_height + 4 } {
  error "macro_grid: core $core_width x $core_height too small for $columns x $rows banks"
}

# Snap a coordinate to the placement grid
proc bal_snap { value step } {
  return [expr { round($value / $step) * $step }]
}

# Place and fix every macro
set index 0
foreach key [lsort [dict keys $banks]] {
  set bank_x [expr { $core_x + ($index % $columns) * $pitch_x + ($pitch_x - $bank_width) / 2 }]
  set bank_y [expr { $core_y + ($index / $columns) * $pitch_y + ($pitch_y - $bank_height) / 2 }]
  dict for {position inst} [dict get $banks $key] {
    lassign $position row column
    set x [expr { $bank_x + $column * ($macro_width + $pin_channel) }]
    set y [expr { $bank_y + $row * ($macro_height + $row_gap) }]
    $inst setOrient [expr { $column == 0 ? "MY" : "R0" }]
    $inst setLocation [ord::microns_to_dbu [bal_snap $x 0.216]] [ord::microns_to_dbu [bal_snap $y 0.27]]
    $inst setPlacementStatus FIRM
  }
  incr index
}
puts "macro_grid: [dict size $banks] banks in $columns x $rows, pitch $pitch_x x $pitch_y um"
