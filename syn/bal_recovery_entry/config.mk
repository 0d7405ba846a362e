# Recovery waiting entry

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_recovery_entry

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3

# Let the hold repair delay every registered output
# The unit's clock tree is two or three buffers deep, so its registered
# outputs change about 40 ps before the port clock's hold edge, and in a
# unit this small their delay buffers pass the repair's default limit of
# 20 % of the instances.
export BAL_MAX_BUFFER_PERCENT = 50
export PRE_CTS_TCL = $(BAL_SYN_DIR)/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BAL_SYN_DIR)/repair_limit.tcl
