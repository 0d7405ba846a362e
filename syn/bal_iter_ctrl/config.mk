# Iteration control

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_iter_ctrl
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Spread the cells for routing
# At 30 % utilization and a density of 0.50 the first detailed routing pass
# ended with about 9,300 violations.
export CORE_UTILIZATION = 24
export PLACE_DENSITY = 0.40

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 13

# Build a shallower clock tree
# Stronger tree buffers and larger sink clusters bring the tree's latency at
# BC from 196-235 ps to 164-213 ps, so fewer inputs need hold delay.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -buf_list BUFx12f_ASAP7_75t_R \
                  -sink_clustering_size 40 -sink_clustering_max_diameter 80

# Let the hold repair delay every registered input
# The tree reaches the flops at 164 to 213 ps at BC and 248 to 306 ps at WC,
# against the port clock's 135 ps, and about 5,000 flops take an input
# directly or through reset, so the repair needs about 13,000 buffers, a
# third of the instances.
export BAL_MAX_BUFFER_PERCENT = 60
export PRE_CTS_TCL = $(BAL_SYN_DIR)/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BAL_SYN_DIR)/repair_limit.tcl
