# Shared ORFS settings for every unit

export PLATFORM = asap7

# Locate the repository from this file
BAL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BAL_ROOT := $(abspath $(BAL_SYN_DIR)/..)

# Select the build parameters
BAL_BUILD ?= small
ifeq ($(BAL_BUILD),large)
  BAL_NM = 16
  BAL_SLOT = 20
  BAL_CLIENTS = 4
  BAL_BUILD_ENUM = bal_pkg::BUILD_LARGE
else
  BAL_NM = 12
  BAL_SLOT = 16
  BAL_CLIENTS = 3
  BAL_BUILD_ENUM = bal_pkg::BUILD_SMALL
endif
# Name the run after the configuration folder, one module can have several
BAL_UNIT := $(notdir $(abspath $(dir $(DESIGN_CONFIG))))
export DESIGN_NICKNAME = $(BAL_UNIT)_$(BAL_BUILD)

# Read the RTL file list, the macros come from their Liberty views
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(BAL_ROOT)/,$(filter-out rtl/macros/%, \
                         $(shell sed -e 's/\#.*//' $(BAL_ROOT)/rtl/bal.f)))
export SDC_FILE = $(BAL_SYN_DIR)/constraint.sdc

# Keep adders generic, the ASAP7 adder map gives slow ripple chains
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Time both corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Add the RAM macros that the wrappers pick
BAL_MACROS = fakeram7_64x25 fakeram7_64x28 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(BAL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BAL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2

# Overfix hold by 40 ps in clock tree and global route repair
# The repair works from estimated parasitics, and the wires extracted after
# detailed routing come out faster. Under the split port budget with a 20 ps
# margin, bal_loader_fetch and bal_llr_gen routed with hold at BC 4.6 and
# 2.9 ps short, so each path lost about 25 ps after detailed routing.
export HOLD_SLACK_MARGIN ?= 40

# Let the hold repair add buffers up to the instance count
# The port clock's fixed latency of 135 ps lies between the clock trees of
# the smallest units (two or three buffers deep) and of the largest (five to
# seven), so every unit delays its registered outputs or its registered
# inputs, and many of them pass the repair's default limit of 20 % of the
# instances (RSZ-0060) before hold is met. The largest repair that met hold
# added 61 % of the instances (bal_slot_read at 18 % utilization).
export BAL_MAX_BUFFER_PERCENT ?= 100
export PRE_CTS_TCL = $(BAL_SYN_DIR)/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BAL_SYN_DIR)/repair_limit.tcl

# Build a shallower clock tree in the units with the deepest trees
# Stronger tree buffers and larger sink clusters shorten the tree, so fewer
# inputs need hold delay. A configuration takes it as its CTS_ARGS.
BAL_SHALLOW_TREE_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -buf_list BUFx12f_ASAP7_75t_R \
                            -sink_clustering_size 40 -sink_clustering_max_diameter 80

