# Loader control macro grid

# Place the 18 register files in a block of facing pairs under the clock pin
# The two macros of a pair face each other across a pin channel, and the block
# has three rows of three pairs, the count memory below and the group memory
# on top. The flow's macro placer spread the macros over the whole core, which
# put their clock pins behind a tree about 220 ps deep at BC, and every macro
# input, driven from a port clocked 135 ps after the edge, then needed more
# hold buffers than the repair's limit allows. The channel is wide enough for
# the pins of six macros and their hold buffers, a 6 um channel shared by four
# macros could not be routed.
set block [ord::get_db_block]
set rows [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {u_count_ram.*g_row\\?\[0\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> column] } {
    dict set rows [expr { $column / 6 }] [expr { $column % 6 }] $inst
  } elseif { [regexp {u_group_ram.*g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> row column] } {
    dict set rows 2 [expr { $row * 2 + $column }] $inst
  } else {
    error "macro_pairs: unexpected macro $name"
  }
}
foreach row {0 1 2} {
  if { ![dict exists $rows $row] || [dict size [dict get $rows $row]] != 6 } {
    error "macro_pairs: expected six macros in row $row"
  }
}

# Snap a coordinate to the placement grid
proc bal_snap { value step } {
  return [expr { round($value / $step) * $step }]
}

# Centre the block on the core's bottom edge
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_width [expr { [ord::dbu_to_microns [$core xMax]] - $core_x }]
set macro_width 8.36
set row_heights {28.0 28.0 33.6}
set pin_channel 10.8
set pair_gap 0.432
set row_gap 0.54
set pair_width [expr { 2 * $macro_width + $pin_channel }]
set block_width [expr { 3 * $pair_width + 2 * $pair_gap }]
if { $block_width > $core_width } {
  error "macro_pairs: core $core_width um too narrow for $block_width um of macros"
}
set left [expr { $core_x + ($core_width - $block_width) / 2 }]

# Place and fix every macro, pins towards its pair's channel
# The bottom edge is snapped to the 48 nm pitch of M4, on which the macro
# pins lie. A macro on the 270 nm row grid alone leaves its pins between the
# tracks, and the router then finds no access to them (DRT-0419, DRT-0255).
set y $core_y
foreach row {0 1 2} {
  dict for {slot inst} [dict get $rows $row] {
    set pair [expr { $slot / 2 }]
    set side [expr { $slot % 2 }]
    set x [expr { $left + $pair * ($pair_width + $pair_gap) + $side * ($macro_width + $pin_channel) }]
    $inst setOrient [expr { $side == 0 ? "MY" : "R0" }]
    $inst setLocation [ord::microns_to_dbu [bal_snap $x 0.216]] [ord::microns_to_dbu [bal_snap $y 0.048]]
    $inst setPlacementStatus FIRM
  }
  set y [expr { $y + [lindex $row_heights $row] + $row_gap }]
}
puts "macro_pairs: three rows of three pairs from x $left um, $block_width um wide"
