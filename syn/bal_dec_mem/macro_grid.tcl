# Decision memory macro grid

source [file join [file dirname [info script]] grid.tcl]

# Place and fix every bank, pins towards its pair's channel
# The bottom edge is snapped to the 48 nm pitch of M4, on which the bank's
# pins lie, and the left edge to four placement sites.
set bank_size [bal_grid_bank_size]
set placed 0
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {g_buf\\?\[(\d+)\\?\]\.g_bank\\?\[(\d+)\\?\]} $name -> buffer bank] } {
    error "macro_grid: unexpected macro $name"
  }
  lassign [bal_grid_slot $bank] column row
  lassign [bal_grid_box $bank_size $column $row] x0 y0 x1 y1
  set side [expr { $buffer % 2 }]
  set level [expr { $buffer / 2 }]
  set x [expr { $side == 0 ? $x0 : $x1 - $bank_size }]
  set y [expr { $y0 + $level * ($bank_size + $::bal_grid_row_gap) }]
  $inst setOrient [expr { $side == 0 ? "MY" : "R0" }]
  $inst setLocation [ord::microns_to_dbu [bal_snap $x 0.216]] [ord::microns_to_dbu [bal_snap $y 0.048]]
  $inst setPlacementStatus FIRM
  incr placed
}
if { $placed != 96 } {
  error "macro_grid: placed $placed banks, expected 96"
}
lassign [bal_grid_size $bank_size] pair width height
puts "macro_grid: 96 banks in a grid of $width x $height um"
