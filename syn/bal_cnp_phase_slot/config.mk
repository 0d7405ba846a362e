# Check phase counter over the T positions of a slot

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_cnp_phase
export VERILOG_TOP_PARAMS = LENGTH $(BAL_SLOT)

# Draw the die at 3 %, so the core of about 4 um2 of cells still spans two
# pitches of the 5.4 um power stripes on M5 and M6
export CORE_UTILIZATION = 3
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3.5
