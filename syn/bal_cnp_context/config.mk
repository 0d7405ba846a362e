# Check context queue

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Take the depth that bal_cnp gives the queue, one check more than fit
# between the switch and the last output couple
ifeq ($(BAL_BUILD),large)
  BAL_CONTEXT_DEPTH = 4
else
  BAL_CONTEXT_DEPTH = 5
endif

export DESIGN_NAME = bal_cnp_context
export VERILOG_TOP_PARAMS = DEPTH $(BAL_CONTEXT_DEPTH)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Declare the flow's peak memory for the layout runner
BAL_PEAK_GB = 5.5
