# Job table at 8 entries

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_job_table
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM) ENTRIES 8

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 12.5
