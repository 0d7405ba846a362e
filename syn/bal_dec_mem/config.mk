# Decision memory

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_dec_mem
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Place the 96 bank RAMs as copies of one hardened block
export BLOCKS = bal_ram_1r1w
include $(BAL_SYN_DIR)/blocks.mk

# Size the die to the bank grid with a 6 um margin for the port buffers
# Placed by the macro placer in a die at 45 % utilization, the banks spread
# over 520 um, and the clock reached them about 1 ns late, so every bank
# input needed more hold buffers than detailed placement could fit.
export DIE_AREA = 0 0 359.3 284.2
export CORE_AREA = 2 2 357.3 282.2
export PLACE_DENSITY = 0.50

# Place the banks in facing pairs and the pins next to their groups
export MACRO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_dec_mem/macro_grid.tcl
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_dec_mem/io.tcl

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 7

# Leave the banks' own clock insertion out of the tree balance
# Balanced against the banks' inner trees as well, the output select
# registers got their clock about 600 ps after the edge at WC, which left
# the select path to dec_out_rd_data 5 ps of setup slack.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
