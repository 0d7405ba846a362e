# Check node output division

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_cnp_divide
export VERILOG_TOP_PARAMS = NM $(BAL_NM)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 4
