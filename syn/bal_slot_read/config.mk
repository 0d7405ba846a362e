# Slot read sequencer

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_slot_read
export VERILOG_TOP_PARAMS = BUILD $(BAL_BUILD_ENUM)

# Size the die for the pins
# At 30 % the die edge has 4,572 pin positions for the unit's 5,702 pins
# (PPL-0024), so the core is drawn at 18 %.
export CORE_UTILIZATION = 18
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 8.5

# Build a shallower clock tree
# Stronger tree buffers and larger sink clusters shorten the tree, so fewer
# inputs need hold delay.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -buf_list BUFx12f_ASAP7_75t_R \
                  -sink_clustering_size 40 -sink_clustering_max_diameter 80
