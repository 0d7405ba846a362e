# Ballater-LDPC timing constraints

# Define the clock (ASAP7 units are picoseconds)
# 360 MHz is 2,777.8 ps, rounded down to the picosecond, because synthesis
# takes a whole number as its delay target.
set clock_period 2777
create_clock -name clk -period $clock_period [get_ports clk]

# Reference the ports to the neighbours' clock tree
# In the subsystem the flops that launch a unit's inputs and capture its
# outputs sit at the end of a clock tree like the unit's own, so the port
# delays are taken from a virtual clock whose source latency stands for that
# tree. The figure is the mean insertion delay at the fast corner, where hold
# is checked, of six units after clock tree synthesis (83 to 224 ps, growing
# with the unit). At the slow corner the trees are about 75 ps longer, so
# there the inputs arrive about 75 ps early and the outputs are required about
# 75 ps early. Without the virtual clock every flop that takes an input
# directly meets its own tree's whole latency as hold time.
set neighbour_tree_latency 135.0
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $neighbour_tree_latency [get_clocks clk_ports]
set_clock_uncertainty 20 [get_clocks {clk clk_ports}]

# Give the unit's own clock that latency until its tree is built
# Synthesis and placement time an ideal clock. The flow makes the clock
# propagated after clock tree synthesis, which replaces this latency with the
# tree's own.
set_clock_latency $neighbour_tree_latency [get_clocks clk]

# Set port budgets as fractions of the period
# The hold budget of a port is split at one point, 0.005 of the period
# (13.9 ps) after the neighbours' edge. A driving unit must hold its outputs
# that long and a receiving unit may assume its inputs hold that long, so the
# two sides of every unit-to-unit path agree. The figure is the fastest
# clock-to-output delay of a DFFHQNx1 at BC (about 34 ps with a light load)
# less the 20 ps clock uncertainty, so a registered output needs few or no
# hold buffers, and an input that goes straight to a flop keeps about 14 ps
# against the flop's hold time of at most 5 ps at BC.
set input_max_fraction 0.30
set input_min_fraction 0.005
set output_max_fraction 0.30
set output_min_fraction -0.005

# Constrain every data input, rst_n included
# rst_n is timed as data because bal_top releases it synchronously and a
# unit laid out alone sees it as a plain input.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period * $input_max_fraction}] -clock clk_ports $data_inputs
set_input_delay -min [expr {$clock_period * $input_min_fraction}] -clock clk_ports $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Load every output with a wire to its neighbour
# A unit laid out alone drives its outputs across the top to another unit.
# 3.898 fF is the platform's synthesis load, about 20 um of signal wire at
# the platform's 0.173 fF/um and one input pin, and synthesis reads it here.
set output_load 3.898
set_load $output_load [all_outputs]

# Constrain every output
set_output_delay -max [expr {$clock_period * $output_max_fraction}] -clock clk_ports [all_outputs]
set_output_delay -min [expr {$clock_period * $output_min_fraction}] -clock clk_ports [all_outputs]
