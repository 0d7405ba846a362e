# Intrinsic memory with its 432 SRAM macros

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_intr_mem
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 8.5

# Place the macros in one cluster per bank column
export MACRO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_intr_mem/macro_banks.tcl
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_intr_mem/io.tcl
export BAL_CLUSTER_COLUMNS = 6

# Build the clock tree by hand
export PRE_CTS_TCL = $(BAL_SYN_DIR)/bal_intr_mem/clock_tree.tcl
export BAL_MACRO_CLOCK_CELL = BUFx12f_ASAP7_75t_R

# Pad the macro inputs for hold with delay cells
export PRE_GLOBAL_ROUTE_TCL = $(BAL_SYN_DIR)/bal_intr_mem/repair_hold.tcl
export BAL_HOLD_DELAY_CELLS = HB4xp67_ASAP7_75t_R
