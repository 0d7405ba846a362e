# Loader command and phase control

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_loader_control
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 6
