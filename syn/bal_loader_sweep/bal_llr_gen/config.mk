# Symbol LLR generator, hardened for the sweep

include $(dir $(lastword $(MAKEFILE_LIST)))../../bal_llr_gen/config.mk
include $(BAL_SYN_DIR)/abstract.mk

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 9
