# Intrinsic memory pin constraints

# Put the clock pin at the middle of the bottom edge
# The root of the macro tree then lies on the axis of the cluster grid, and
# no leaf is more than half the core width and the core height from it.
set die [[ord::get_db_block] getDieArea]
set middle [expr { ([ord::dbu_to_microns [$die xMin]] + [ord::dbu_to_microns [$die xMax]]) / 2 }]
set_io_pin_constraint -pin_names clk -region bottom:[expr { $middle - 2 }]-[expr { $middle + 2 }]
