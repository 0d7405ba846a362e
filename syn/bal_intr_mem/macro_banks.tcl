# Intrinsic memory macro placement

# Collect the 432 macros by bank
# A bank column j holds three buffers, each a wrapper of three rows of two
# fakeram7_64x25 macros, and all 18 share the column's write data and
# address ports. They are placed as one cluster, so the input nets of a
# column stay within it.
set block [ord::get_db_block]
set banks [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  if { ![regexp {g_buffer\\?\[(\d+)\\?\]\.g_bank\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} \
          [$inst getName] -> buffer bank row column] } {
    error "macro_banks: unexpected macro [$inst getName]"
  }
  dict set banks $bank [expr { $buffer * 3 + $row }] $column $inst
}
dict for {bank pairs} $banks {
  if { [dict size $pairs] != 9 } {
    error "macro_banks: bank $bank has [dict size $pairs] macro pairs, expected 9"
  }
}

# Size the cluster grid to the core
# A cluster is a stack of nine facing pairs, the two macros of a pair
# mirrored about a pin channel that also holds the bank's read multiplexer.
# The pair pitch of 6.48 um is a multiple of both the 0.27 um row and the
# 0.048 um M4 track pitch, so every macro keeps its pins on the tracks.
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_width [expr { [ord::dbu_to_microns [$core xMax]] - $core_x }]
set core_height [expr { [ord::dbu_to_microns [$core yMax]] - $core_y }]
set macro_width 13.11
set pin_channel 12.0
set pair_pitch 6.48
set cluster_width [expr { 2 * $macro_width + $pin_channel }]
set cluster_height [expr { 8 * $pair_pitch + 6.0 }]
set columns $::env(BAL_CLUSTER_COLUMNS)
set rows [expr { int(ceil([dict size $banks] / double($columns))) }]
set pitch_x [expr { $core_width / $columns }]
set pitch_y [expr { $core_height / $rows }]
if { $pitch_x < $cluster_width + 8 || $pitch_y < $cluster_height + 8 } {
  error "macro_banks: core $core_width x $core_height too small for $columns x $rows clusters"
}

# Snap a coordinate down to a grid
proc bal_snap { value step } {
  return [expr { floor($value / $step + 1e-6) * $step }]
}

# Place and fix every macro, pins towards its pair's channel
dict for {bank pairs} $banks {
  set left [bal_snap [expr { $core_x + ($bank % $columns + 0.5) * $pitch_x - $cluster_width / 2 }] 0.216]
  set bottom [expr { $core_y + [bal_snap [expr { ($bank / $columns + 0.5) * $pitch_y - $cluster_height / 2 }] 2.16] }]
  dict for {pair sides} $pairs {
    dict for {side inst} $sides {
      set x [expr { $left + $side * ($macro_width + $pin_channel) }]
      set y [expr { $bottom + $pair * $pair_pitch }]
      $inst setOrient [expr { $side == 0 ? "MY" : "R0" }]
      $inst setLocation [ord::microns_to_dbu $x] [ord::microns_to_dbu $y]
      $inst setPlacementStatus FIRM
    }
  }
}
puts "macro_banks: [dict size $banks] clusters in $columns x $rows, pitch $pitch_x x $pitch_y um"
