# Recovery buffer release at 8 waiting entries

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_recovery_release
export VERILOG_TOP_PARAMS = ENTRIES 8

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 12
