# Loader control pin constraints

# Put the clock pin under the pin channel of the middle macro pair
set_io_pin_constraint -pin_names clk -region bottom:65-68
