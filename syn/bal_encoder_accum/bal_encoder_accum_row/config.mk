# Check-sum row, hardened for the accumulator

include $(dir $(lastword $(MAKEFILE_LIST)))../../bal_encoder_accum_row/config.mk
include $(BAL_SYN_DIR)/abstract.mk

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 11
