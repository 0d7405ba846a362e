# Check node stream delay line, the deepest of the network

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The network holds 51 line shapes, 13 or 14 bits wide and 1 to 46 stages
# deep. Every line is the same one-flop-per-stage shift register, so the
# 14-bit, 46-stage line stands for all of them.
export DESIGN_NAME = bal_cnp_delay
export VERILOG_TOP_PARAMS = WIDTH 14 DELAY 46

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3.5
