# Code slot table at 8 slots

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_code_table
export VERILOG_TOP_PARAMS = READERS 2 SLOTS 8

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 13
