# AXI4 DMA with its realignment buffers

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_dma
export VERILOG_TOP_PARAMS = CLIENTS $(BAL_CLIENTS)

# Leave room for the buffer register files
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 30
