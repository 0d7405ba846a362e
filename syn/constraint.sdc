# Ballater-LDPC timing constraints

# Define the clock (ASAP7 units are picoseconds)
set clock_period 2780.0
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

# Set port budgets as fractions of the period
set input_max_fraction 0.30
set input_min_fraction 0.05
set output_max_fraction 0.30
set output_min_fraction -0.05

# Constrain every data input, rst_n included
# rst_n is timed as data because bal_top releases it synchronously and a
# unit laid out alone sees it as a plain input.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period * $input_max_fraction}] -clock clk $data_inputs
set_input_delay -min [expr {$clock_period * $input_min_fraction}] -clock clk $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Constrain every output
set_output_delay -max [expr {$clock_period * $output_max_fraction}] -clock clk [all_outputs]
set_output_delay -min [expr {$clock_period * $output_min_fraction}] -clock clk [all_outputs]
