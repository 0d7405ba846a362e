# Check node input switch, lanes to sorted positions

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = bal_cnp_switch
export VERILOG_TOP_PARAMS = WIDTH 13 TO_SORTED 1

# Spread the crossbar's wires over a larger die
# At 30 % the detailed router had not cleared its violations after 13 passes.
export CORE_UTILIZATION = 15
export PLACE_DENSITY = 0.30
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 5
