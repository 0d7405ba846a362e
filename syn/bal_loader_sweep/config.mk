# Loader bank-order sweep

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_loader_sweep
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Place the four symbol LLR generators as copies of one hardened block
export BLOCKS = bal_llr_gen
include $(BAL_SYN_DIR)/blocks.mk

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 13
