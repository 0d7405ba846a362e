# AXI4 DMA with one client

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_dma
export VERILOG_TOP_PARAMS = CLIENTS 1

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 12

# Build a shallower clock tree
# Stronger tree buffers and larger sink clusters shorten the tree, so fewer
# inputs need hold delay.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -buf_list BUFx12f_ASAP7_75t_R \
                  -sink_clustering_size 40 -sink_clustering_max_diameter 80
