# Slot decision compare and store

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_slot_decide
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Spread the cells for the router
# At 30 % and a density of 0.50 the detailed router's first pass left
# 14,531 violations, four times those of units of the same size.
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.35

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 9

# Pad the cells for pin access
# The first runs passed global routing without overflow but ended detailed
# routing's first pass with 11,000 to 17,000 violations, most of them
# end-of-line keep-outs on M2 between the pins of neighbouring cells.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
