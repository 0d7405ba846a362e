# Decision memory pin constraints

source [file join [file dirname [info script]] grid.tcl]

# Return a range of bits of a port bus
proc bal_bits { port first count } {
  set names {}
  for { set bit $first } { $bit < $first + $count } { incr bit } {
    lappend names "$port\[$bit\]"
  }
  return $names
}

# Put each bank's pins on the die edge nearest its group
# The outer pair columns take theirs on the side edges at the group's rows.
# The inner columns take theirs at the pair column's channel, on the bottom
# edge for the two lower rows and on the top edge for the others. The middle
# of the bottom edge holds the shared pins, so the middle column takes all of
# its groups' pins on the top edge.
set bank_size [bal_grid_bank_size]
set symbol_bits 24
set row_bits 4
for { set bank 0 } { $bank < 24 } { incr bank } {
  set pins [list "engine_dec_rd_bank_en\[$bank\]" "engine_dec_wr_bank_en\[$bank\]"]
  lappend pins {*}[bal_bits engine_dec_rd_row [expr { $bank * $row_bits }] $row_bits]
  lappend pins {*}[bal_bits engine_dec_wr_row [expr { $bank * $row_bits }] $row_bits]
  lappend pins {*}[bal_bits engine_dec_wr_data [expr { $bank * $symbol_bits }] $symbol_bits]
  lappend pins {*}[bal_bits dec_engine_rd_data [expr { $bank * $symbol_bits }] $symbol_bits]
  lassign [bal_grid_slot $bank] column row
  lassign [bal_grid_box $bank_size $column $row] x0 y0 x1 y1
  if { $column == 0 } {
    set region [format "left:%.2f-%.2f" $y0 $y1]
  } elseif { $column == $::bal_grid_columns - 1 } {
    set region [format "right:%.2f-%.2f" $y0 $y1]
  } elseif { $row <= 1 && $column != $::bal_grid_free_column } {
    set region [format "bottom:%.2f-%.2f" $x0 $x1]
  } else {
    set region [format "top:%.2f-%.2f" $x0 $x1]
  }
  set_io_pin_constraint -pin_names $pins -region $region
}

# Put the shared pins and the clock under the free slot
lassign [bal_grid_box $bank_size $::bal_grid_free_column 0] x0 y0 x1 y1
set middle [expr { ($x0 + $x1) / 2 }]
set engine_pins [concat [bal_bits engine_dec_rd_buf 0 2] [bal_bits engine_dec_wr_buf 0 2]]
set output_pins [concat out_dec_rd_valid [bal_bits out_dec_rd_buf 0 2] [bal_bits out_dec_rd_bank 0 5] \
                   [bal_bits out_dec_rd_row 0 4] [bal_bits dec_out_rd_data 0 $symbol_bits]]
set_io_pin_constraint -pin_names $engine_pins -region [format "bottom:%.2f-%.2f" $x0 [expr { $middle - 1 }]]
set_io_pin_constraint -pin_names $output_pins -region [format "bottom:%.2f-%.2f" [expr { $middle + 1 }] $x1]
set_io_pin_constraint -pin_names clk -region [format "bottom:%.2f-%.2f" [expr { $middle - 0.5 }] [expr { $middle + 0.5 }]]
