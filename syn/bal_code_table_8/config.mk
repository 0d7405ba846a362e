# Code slot table at 8 slots

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_code_table
export VERILOG_TOP_PARAMS = READERS 2 SLOTS 8

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 13

# Build a shallower clock tree from the middle of an edge
# Every slot flop takes its write data straight from the inputs, so each ps
# of tree latency is hold delay on about 640 input nets. The clock pin is
# kept off the corners (clock_pin.tcl).
export CTS_ARGS = $(BAL_SHALLOW_TREE_CTS_ARGS)
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/clock_pin.tcl

# Pad the cells for pin access
# Without padding the first detailed routing pass ended with about 5,000
# violations, and the second ran out of memory.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
