# Re-read request stage

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_recovery_request

# Size the die for the pins
# The stage takes the fields of all 32 entries. From the synthesized area, the
# die edge at 30 % would have about 1,480 pin positions for the unit's 1,679
# pins, so the core is drawn at 18 % (about 1,860 positions).
export CORE_UTILIZATION = 18
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 4
