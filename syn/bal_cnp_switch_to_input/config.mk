# Check node output switch, sorted positions back to the inputs

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_cnp_switch
export VERILOG_TOP_PARAMS = WIDTH 12 TO_SORTED 0

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 5.5
