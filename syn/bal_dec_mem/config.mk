# Decision memory

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_dec_mem
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Place the 96 bank RAMs as copies of one hardened block
export BLOCKS = bal_ram_1r1w
include $(BAL_SYN_DIR)/blocks.mk

# Size the die to the blocks, which fill their own dies at about a third
# At 30 % the die was three times the blocks' area, and the detailed router
# of bal_chd_mem's parent passed 12 GB on it.
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 7
