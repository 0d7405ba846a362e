# Loader command and phase control

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_loader_control
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 8

# Place the register files in a block under the clock pin
# The write data runs from input ports, clocked 135 ps after the edge,
# straight to the macros, whose hold time is 50 ps. Spread over the core by
# the macro placer, the macros sat behind a 220 ps clock tree at BC and their
# inputs needed more hold buffers than the repair may insert.
export MACRO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_loader_control/macro_pairs.tcl
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_loader_control/io.tcl

# Build a shallow clock tree with one leaf buffer per register file
# A macro clock pin loads 25 fF, so a leaf shared by two macros loses tens of
# picoseconds in its wire alone. Each leaf sits at its macro's clock pins.
export CTS_ARGS = $(BAL_SHALLOW_TREE_CTS_ARGS) -macro_clustering_size 2 -macro_clustering_max_diameter 2
