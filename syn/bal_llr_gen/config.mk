# Symbol LLR generator, one lane of the loader's sweep

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_llr_gen
export VERILOG_TOP_PARAMS = NM $(BAL_NM) SYMS 1

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 9
