# Check node stream delay line, the deepest of the network

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The network holds 51 line shapes, 13 or 14 bits wide and 1 to 46 stages
# deep. Every line is the same one-flop-per-stage shift register, so the
# 14-bit, 46-stage line stands for all of them.
export DESIGN_NAME = bal_cnp_delay
export VERILOG_TOP_PARAMS = WIDTH 14 DELAY 46

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Delay the clock at the root by the share of the top tree
# The unit's own tree is three buffers deep (about 60 ps at BC), so its
# registered outputs would need about 70 ps of hold buffers each
# (clock_root.tcl). One cell brings its leaves to about 110 ps, where its
# registered inputs still hold.
export BAL_CLOCK_ROOT_CELLS = HB4xp67_ASAP7_75t_R

# Overfix hold by 10 ps only
# Nearly every path of the line runs from one flop's output to the next flop
# beside it, whose routed wire adds a few ps at most, and at the common 40 ps
# margin the repair buffers every stage and passes its buffer limit.
export HOLD_SLACK_MARGIN = 10

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3.5
