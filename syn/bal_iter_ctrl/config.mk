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
BAL_PEAK_GB = 16

# Build a shallower clock tree
# Stronger tree buffers and larger sink clusters bring the tree's latency at
# BC from 196-235 ps to 164-213 ps, so fewer inputs need hold delay.
export CTS_ARGS = $(BAL_SHALLOW_TREE_CTS_ARGS)
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/clock_pin.tcl

# Pad the cells for pin access
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
