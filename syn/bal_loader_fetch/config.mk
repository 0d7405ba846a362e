# Loader read fetch

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_loader_fetch

# Size the die for the pins
# At 30 % the die edge has 1,768 pin positions for the unit's 2,366 pins
# (PPL-0024), so the core is drawn at 15 %.
export CORE_UTILIZATION = 15
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 3.5
