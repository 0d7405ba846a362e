# Decision RAM bank, hardened for the decision memory

include $(dir $(lastword $(MAKEFILE_LIST)))../../bal_ram_1r1w_24x16/config.mk
include $(BAL_SYN_DIR)/abstract.mk

# Pack the bank at 60 %
# The parent's clock tree and read multiplexer span the array of 96 banks,
# and each picosecond of their wires counts, so the bank's die is kept small.
export CORE_UTILIZATION = 60
export PLACE_DENSITY = 0.70

# Put the pins on one edge for the parent's pin channels
export PRE_IO_PLACEMENT_TCL = $(BAL_SYN_DIR)/bal_dec_mem/bal_ram_1r1w/io.tcl

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 2
