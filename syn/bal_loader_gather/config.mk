# Loader column gather

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_loader_gather
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 15

# Pad the cells for pin access
# The first runs passed global routing without overflow but ended detailed
# routing's first pass with 11,000 to 17,000 violations, most of them
# end-of-line keep-outs on M2 between the pins of neighbouring cells.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# Keep the clock pin at the middle of an edge
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/clock_pin.tcl
