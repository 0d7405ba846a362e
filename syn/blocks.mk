# Settings of a parent laid out with hardened blocks

# Time each block by its own model at each corner
# The flow's Makefile adds <block>_typ.lib of every block in BLOCKS to
# ADDITIONAL_LIBS, while the abstract step writes one model per corner.
BAL_BLOCK_LIBS = $(filter %_typ.lib,$(ADDITIONAL_LIBS))
BAL_OTHER_LIBS = $(filter-out %_typ.lib,$(ADDITIONAL_LIBS))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(BAL_OTHER_LIBS) $(BAL_BLOCK_LIBS:_typ.lib=_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(BAL_OTHER_LIBS) $(BAL_BLOCK_LIBS:_typ.lib=_BC.lib)

# Blackbox the blocks in synthesis without their Liberty models
# The flow makes every Liberty cell a blackbox of the slang frontend, which
# then gives each instance all of its module's parameters, and a Liberty cell
# declares none, so elaboration stops. The frontend's own blackboxes carry
# the parameters, and blocks_params.tcl strips them from the instances after
# elaboration, because the netlist reader refuses parameters on a macro. The
# block's LEF view is still a prerequisite of the synthesized database.
override export LIB_FILES = $(WC_NLDM_LIB_FILES) $(BAL_OTHER_LIBS)
export SYNTH_BLACKBOXES = $(BLOCKS)
export SYNTH_CANONICALIZE_TCL = $(BAL_SYN_DIR)/blocks_params.tcl
