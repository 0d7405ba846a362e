# Check node input switch, lanes to sorted positions

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_cnp_switch
export VERILOG_TOP_PARAMS = WIDTH 13 TO_SORTED 1

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 5
