# Slot read sequencer

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_slot_read
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Size the die for the pins
# At 30 % the die edge has 4,572 pin positions for the unit's 5,702 pins
# (PPL-0024), so the core is drawn at 18 %.
export CORE_UTILIZATION = 18
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 8.5

# Build a shallower clock tree
export CTS_ARGS = $(BAL_SHALLOW_TREE_CTS_ARGS)

# Keep the clock pin at the middle of an edge
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/clock_pin.tcl
