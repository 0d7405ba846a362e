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

# Let the hold repair delay every registered input
# The register tree reaches the flops at 236 to 309 ps at BC, 100 to 175 ps
# after the port clock, and about 6,000 flops take an input directly, so the
# repair needs about 18,000 buffers, 46 % of the instances.
export BAL_MAX_BUFFER_PERCENT = 70
export PRE_CTS_TCL = $(BAL_SYN_DIR)/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BAL_SYN_DIR)/repair_limit.tcl
