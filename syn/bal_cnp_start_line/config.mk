# Check start delay line

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The processor's line is 58 stages and the network's 49, in both builds.
# The network's is the same shift register cut short, so the longer one
# stands for both.
export DESIGN_NAME = bal_cnp_start_line
export VERILOG_TOP_PARAMS = LENGTH 58

# Draw the die at 15 %, so the core of about 26 um2 of cells spans two
# pitches of the 5.4 um power stripes on M5 and M6
export CORE_UTILIZATION = 15
export PLACE_DENSITY = 0.50

# Delay the clock at the root by the share of the top tree
# The unit's own tree is one or two buffers deep, so its registered outputs
# would need about 90 ps of hold buffers each (clock_root.tcl).
export BAL_CLOCK_ROOT_CELLS = HB4xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R

# Overfix hold by 20 ps only
# Most of the unit's paths run from one flop to a flop or a port beside it,
# whose routed wires add a few ps at most, and at the common 40 ps margin the
# repair passes its buffer limit.
export HOLD_SLACK_MARGIN = 20

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3.5
