# Slot write-back

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_slot_write
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Place the 24 delay RAMs as copies of one hardened block
export BLOCKS = bal_ram_1r1w
include $(BAL_SYN_DIR)/blocks.mk

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 12
