# Largest elementary check node of the check node processor

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The whole processor is far past 40,000 cells, so its largest ECN
# (two bubble rows and two bubble columns) is laid out instead.
export DESIGN_NAME = bal_ecn
export VERILOG_TOP_PARAMS = T $(BAL_SLOT) BUBBLE_ROWS 2 BUBBLE_COLS 2

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.65
