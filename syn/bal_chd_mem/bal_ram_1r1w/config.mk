# Channel decision RAM bank, hardened for its memory

include $(dir $(lastword $(MAKEFILE_LIST)))../../bal_ram_1r1w_24x64/config.mk
include $(BAL_SYN_DIR)/abstract.mk

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 9
