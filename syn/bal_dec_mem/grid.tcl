# Decision memory bank grid

# Lay the 96 banks out as bank groups in facing pairs
# Every bank block has its pins on its left edge. Two columns of banks face
# each other across a pin channel, and five such pair columns stand side by
# side. A bank group holds the four buffers of one bank in two rows of one
# pair column, so its write data and its read multiplexer stay in one
# channel. The groups fill a five by five grid from the bottom row up, and
# the middle slot of the bottom row is left for the output multiplexer and
# the pins of the shared ports.

# Leave placement rows between back-to-back pair columns
# Without them a clock tree buffer placed over the middle of two abutting
# banks was more than the legalizer's reach from any free site (DPL-0036).
set ::bal_grid_columns 5
set ::bal_grid_rows 5
set ::bal_grid_free_column 2
set ::bal_grid_channel 10.8
set ::bal_grid_pair_gap 6.48
set ::bal_grid_row_gap 0.54

# Snap a coordinate to a grid
proc bal_snap { value step } {
  return [expr { round($value / $step) * $step }]
}

# Return the grid slot {column row} of a bank group
proc bal_grid_slot { bank } {
  if { $bank < $::bal_grid_columns - 1 } {
    set column [expr { $bank < $::bal_grid_free_column ? $bank : $bank + 1 }]
    return [list $column 0]
  }
  set index [expr { $bank - ($::bal_grid_columns - 1) }]
  return [list [expr { $index % $::bal_grid_columns }] [expr { 1 + $index / $::bal_grid_columns }]]
}

# Return the pair column's width and the grid's width and height in microns
proc bal_grid_size { bank_size } {
  set pair [expr { 2 * $bank_size + $::bal_grid_channel }]
  set width [expr { $::bal_grid_columns * $pair + ($::bal_grid_columns - 1) * $::bal_grid_pair_gap }]
  set height [expr { 2 * $::bal_grid_rows * $bank_size + (2 * $::bal_grid_rows - 1) * $::bal_grid_row_gap }]
  return [list $pair $width $height]
}

# Return the grid's lower left corner, centred in the core
proc bal_grid_origin { bank_size } {
  lassign [bal_grid_size $bank_size] pair width height
  set core [[ord::get_db_block] getCoreArea]
  set core_x [ord::dbu_to_microns [$core xMin]]
  set core_y [ord::dbu_to_microns [$core yMin]]
  set core_width [expr { [ord::dbu_to_microns [$core xMax]] - $core_x }]
  set core_height [expr { [ord::dbu_to_microns [$core yMax]] - $core_y }]
  if { $width > $core_width || $height > $core_height } {
    error "bank grid: core $core_width x $core_height um too small for $width x $height um"
  }
  return [list [expr { $core_x + ($core_width - $width) / 2 }] [expr { $core_y + ($core_height - $height) / 2 }]]
}

# Return the box {x0 y0 x1 y1} of a grid slot
proc bal_grid_box { bank_size column row } {
  lassign [bal_grid_size $bank_size] pair width height
  lassign [bal_grid_origin $bank_size] left bottom
  set x0 [expr { $left + $column * ($pair + $::bal_grid_pair_gap) }]
  set y0 [expr { $bottom + 2 * $row * ($bank_size + $::bal_grid_row_gap) }]
  return [list $x0 $y0 [expr { $x0 + $pair }] [expr { $y0 + 2 * $bank_size + $::bal_grid_row_gap }]]
}

# Return the size of the bank block
proc bal_grid_bank_size {} {
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      return [ord::dbu_to_microns [$master getWidth]]
    }
  }
  error "bank grid: no bank block found"
}
