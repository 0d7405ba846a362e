# Check node sorted stream register

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_cnp_append
export VERILOG_TOP_PARAMS = NM $(BAL_NM)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Overfix hold by 20 ps only
# Nearly every flop of the unit drives an output, which its tree, two or
# three buffers deep, reaches about 70 ps before the port budget allows, so
# each output needs about 60 ps of hold buffers. At the common 40 ps margin
# the repair passes its buffer limit.
export HOLD_SLACK_MARGIN = 20

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3.5
