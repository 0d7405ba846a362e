# Hierarchical synthesis of the full design

SYNTH_BUILDS ?= small large
SYNTH_WORK = $(abspath $(OUT))/synth

.PHONY: synth

# Synthesize one unit with the named units as blackboxes
# usage: $(call synth_unit,build,top,parameters,blackboxes)
define synth_unit
	echo "synth: $(2) BUILD=$(1), log in $(SYNTH_WORK)/$(1)/$(2).log"; \
	mkdir -p $(SYNTH_WORK)/$(1)/$(2); \
	TMPDIR=/tmp BAL_ROOT=$(CURDIR) BAL_SYNTH_OUT=$(SYNTH_WORK)/$(1)/$(2) BAL_SYNTH_TOP=$(2) \
	  BAL_SYNTH_PARAMS="$(3)" BAL_SYNTH_BLACKBOXES="$(4)" \
	  yosys -q -l $(SYNTH_WORK)/$(1)/$(2).log -c syn/synth.tcl > /dev/null \
	  || { echo "synth: $(2) BUILD=$(1) failed"; exit 1; }
endef

# Map each distinct unit once, bottom up, then add up cells and area
# The check node and variable node processors repeat P and 24 x P times per
# core, and the second core of the large build repeats the first, so each
# is synthesized once and counted per instance.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@set -e; for build in $(SYNTH_BUILDS); do \
	  case $$build in \
	    large) nm=16; enum=bal_pkg::BUILD_LARGE ;; \
	    *) nm=12; enum=bal_pkg::BUILD_SMALL ;; \
	  esac; \
	  $(call synth_unit,$$build,bal_vnp,NM $$nm,); \
	  $(call synth_unit,$$build,bal_cnp,NM $$nm,); \
	  $(call synth_unit,$$build,bal_core,BUILD $$enum CORE_ID 0,bal_vnp bal_cnp); \
	  $(call synth_unit,$$build,bal_top,BUILD $$enum,bal_core); \
	  python3 syn/summary.py synth $(SYNTH_WORK)/$$build bal_vnp bal_cnp bal_core bal_top; \
	done
