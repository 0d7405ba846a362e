# Clock pin at the middle of an edge

# Keep the clock pin at the middle of the bottom edge
# The pin placer tends to put it near a corner, and the unbuffered trunk from
# there to the root buffer at the centre lengthens the tree, which every flop
# that takes an input must then match with hold delay.
set die [[ord::get_db_block] getDieArea]
set middle [expr { ([ord::dbu_to_microns [$die xMin]] + [ord::dbu_to_microns [$die xMax]]) / 2 }]
set_io_pin_constraint -pin_names clk -region bottom:[expr { $middle - 4 }]-[expr { $middle + 4 }]
