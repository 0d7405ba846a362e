# Intrinsic memory with its 432 SRAM macros

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_intr_mem
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 9

# Place the macros in a grid of banks
export MACRO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_intr_mem/macro_grid.tcl
