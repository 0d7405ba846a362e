# AXI4 DMA with one client

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_dma
export VERILOG_TOP_PARAMS = CLIENTS 1

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 16.5

# Build a shallower clock tree
export CTS_ARGS = $(BAL_SHALLOW_TREE_CTS_ARGS)
