# Channel decision RAM bank in flops, 24 bits by 64 words

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_ram_1r1w
export VERILOG_TOP_PARAMS = WIDTH 24 DEPTH 64

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 4
