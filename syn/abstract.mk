# Settings of a block hardened for a parent's hierarchical run

# Name the run where the parent's flow looks for the abstract
# The flow's Makefile takes a block from the results of <parent run>_<block>
# and its configuration from the folder named after the block's module.
BAL_PARENT := $(notdir $(abspath $(dir $(DESIGN_CONFIG))/..))
export DESIGN_NICKNAME = $(BAL_PARENT)_$(BAL_BUILD)_$(DESIGN_NAME)

# Write the WC timing model a second time under the typical name
# With CORNERS set the abstract step writes one model per corner, while the
# flow's Makefile makes the parent's database depend on <block>.lef and
# <block>_typ.lib together and would lay the block out again without the
# second. The parent's corners read the WC and BC models (blocks.mk).
ifeq ($(MAKECMDGOALS),do-generate_abstract)
  export CORNERS = WC BC typ
  export TYP_LIB_FILES = $(WC_LIB_FILES)
endif

# Keep the block below M6, which the parent's grid uses over it
# The platform's block grid rings the block on M4 and M5 and gives its power
# pins on M5, where the parent's M6 stripes connect. Its signals stay on M2
# to M5 for the same reason, and its pins are placed on M4 and M5 already.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
