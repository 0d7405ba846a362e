# Elementary check node, one bubble row and one column

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_ecn
export VERILOG_TOP_PARAMS = T $(BAL_SLOT) BUBBLE_ROWS 1 BUBBLE_COLS 1

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3.5
