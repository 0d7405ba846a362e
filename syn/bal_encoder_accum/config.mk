# Encoder check-sum accumulator

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_encoder_accum

# Place the two check rows as copies of one hardened block
export BLOCKS = bal_encoder_accum_row
include $(BAL_SYN_DIR)/blocks.mk

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 5
