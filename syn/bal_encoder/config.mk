# Systematic encoder

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_encoder
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 32
