# Recovery entry selection

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_recovery_select

# Size the die for the pins
# From the synthesized area, the die edge at 30 % would have about 1,250 pin
# positions for the unit's 1,169 pins, too few to leave any room, so the core
# is drawn at 25 % (about 1,350 positions).
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 4
