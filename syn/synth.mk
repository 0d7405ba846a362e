# Hierarchical synthesis and slow-corner timing of the full design

SYNTH_BUILDS ?= large small
SYNTH_WORK = $(abspath $(OUT))/synth
SYNTH_MEMORY_KB ?= 8000000
SYNTH_TIMEOUT ?= 3600
SYNTH_LONG_UNITS ?= bal_recovery bal_cnp bal_core
SYNTH_LONG_TIMEOUT ?= 7200
SYNTH_ONLY ?=
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACROS = fakeram7_64x25 fakeram7_64x28 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_CELL_LIBS = $(foreach name,AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
                    SIMPLE_RVT_SS_nldm_211120,$(SYNTH_WORK)/lib/asap7sc7p5t_$(name).lib) \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
export BAL_SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)

# Units that bal_cnp, bal_core and bal_top hold as blackboxes
# The check node processor holds its elementary check nodes in three
# bubble shapes (rows x columns), each mapped once as its own unit.
SYNTH_ECN_UNITS = bal_ecn_2x2 bal_ecn_1x2 bal_ecn_1x1
SYNTH_CNP_UNITS = bal_ecn
SYNTH_CORE_UNITS = bal_vnp bal_cnp bal_llr_gen
# The core's RAM wrappers and rotators repeat hundreds of times in a few
# shapes, so they are mapped once per shape, read from the core's netlist.
SYNTH_SHAPED_UNITS = bal_ram_1r1w bal_ram_sp bal_rotate
SYNTH_TOP_UNITS = bal_core bal_dma bal_encoder bal_regs bal_job_table bal_recovery \
                  bal_ring_fetch bal_cpl_writer bal_code_table

# Units in mapping order, each after the units it holds
SYNTH_ORDER = $(SYNTH_ECN_UNITS) $(SYNTH_CORE_UNITS) $(filter-out bal_core,$(SYNTH_TOP_UNITS)) bal_core bal_top

.PHONY: synth

# Map and time one unit, with a memory cap and a time limit
# The recovery sequencer, the check node and the core each take longer
# than the other units, so they get their own limit.
# A unit that fails leaves a status line, so the summary fails it too.
# usage: $(call synth_unit,build,unit,parameters,blackboxes[,top module])
synth_unit = $(if $(filter $(2),$(or $(SYNTH_ONLY),$(2))),$(call synth_run,$(1),$(2),$(3),$(4),$(or $(5),$(2))))
define synth_run
	out=$(SYNTH_WORK)/$(1)/$(2); log=$(SYNTH_WORK)/$(1)/$(2).log; \
	limit=$(if $(filter $(2),$(SYNTH_LONG_UNITS)),$(SYNTH_LONG_TIMEOUT),$(SYNTH_TIMEOUT)); \
	echo "synth: $(2) BUILD=$(1), log in $$log"; \
	rm -rf $$out; mkdir -p $$out; start=$$(date +%s); \
	export TMPDIR=/tmp BAL_ROOT=$(CURDIR) BAL_SYNTH_OUT=$$out BAL_SYNTH_TOP=$(5) \
	  BAL_SYNTH_PARAMS="$(3)" BAL_SYNTH_BLACKBOXES="$(4)"; \
	( ulimit -v $(SYNTH_MEMORY_KB); timeout $$limit yosys -q -l $$log -c syn/synth.tcl > /dev/null ); rc=$$?; \
	if [ $$rc -eq 0 ]; then \
	  ( ulimit -v $(SYNTH_MEMORY_KB); timeout $$limit sta -no_splash -exit syn/synth_timing.tcl >> $$log 2>&1 ); rc=$$?; \
	  step=timing; \
	else \
	  step=synthesis; \
	fi; \
	if [ $$rc -eq 124 ]; then \
	  echo "$$step did not finish in $$limit s" > $$out/status; \
	elif [ $$rc -ne 0 ]; then \
	  echo "$$step failed with exit code $$rc under a $(SYNTH_MEMORY_KB) KB cap, see the log" > $$out/status; \
	else \
	  echo ok > $$out/status; \
	fi; \
	echo $$(( $$(date +%s) - start )) > $$out/seconds; \
	echo "synth: $(2) BUILD=$(1) $$(cat $$out/status) after $$(cat $$out/seconds) s";
endef

# Map each distinct unit once, then add up per instance
# Each build starts with its core, the longest unit, and the units that are
# the same in both builds come last.
# The lanes and check nodes repeat inside a core and the cores repeat in
# the large build, so each is mapped and timed once and counted per instance.
# The units without parameters are the same in both builds, so they are
# mapped once into the common folder and counted in each build.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_WORK)/lib
	@for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do \
	  lib=$(SYNTH_WORK)/lib/asap7sc7p5t_$$name.lib; \
	  test -s $$lib || { gzip -dc $(SYNTH_LIB_DIR)/asap7sc7p5t_$$name.lib.gz > $$lib.$$$$ && mv $$lib.$$$$ $$lib; }; \
	done
	@for build in $(SYNTH_BUILDS); do \
	  case $$build in \
	    large) nm=16; enum=bal_pkg::BUILD_LARGE; clients=4; readers=3 ;; \
	    *) nm=12; enum=bal_pkg::BUILD_SMALL; clients=3; readers=2 ;; \
	  esac; \
	  slot=$$((nm + 4)); \
	  $(call synth_unit,$$build,bal_core,BUILD $$enum CORE_ID 0,$(SYNTH_CORE_UNITS) $(SYNTH_SHAPED_UNITS)) \
	  core=$(SYNTH_WORK)/$$build/bal_core; \
	  if [ "$$(cat $$core/status 2>/dev/null)" = ok ]; then \
	    python3 syn/summary.py shapes $$core $(SYNTH_SHAPED_UNITS) > $$core.shapes || exit 1; \
	    while read -r unit top params <&3; do \
	      case " $(or $(SYNTH_ONLY),$$unit) " in \
	        *" $$unit "*|*" $$top "*|*" bal_core "*) $(call synth_run,$$build,$$unit,$$params,,$$top) ;; \
	      esac; \
	    done 3< $$core.shapes; \
	  fi; \
	  $(call synth_unit,$$build,bal_dma,CLIENTS $$clients,) \
	  $(call synth_unit,$$build,bal_encoder,BUILD $$enum,) \
	  $(call synth_unit,$$build,bal_regs,BUILD $$enum,) \
	  $(call synth_unit,$$build,bal_job_table,BUILD $$enum,) \
	  $(call synth_unit,$$build,bal_code_table,READERS $$readers,) \
	  $(call synth_unit,$$build,bal_vnp,NM $$nm,) \
	  $(call synth_unit,$$build,bal_top,BUILD $$enum,$(SYNTH_TOP_UNITS)) \
	  $(call synth_unit,$$build,bal_llr_gen,NM $$nm SYMS 1,) \
	  $(call synth_unit,$$build,bal_ecn_2x2,T $$slot BUBBLE_ROWS 2 BUBBLE_COLS 2,,bal_ecn) \
	  $(call synth_unit,$$build,bal_ecn_1x2,T $$slot BUBBLE_ROWS 1 BUBBLE_COLS 2,,bal_ecn) \
	  $(call synth_unit,$$build,bal_ecn_1x1,T $$slot BUBBLE_ROWS 1 BUBBLE_COLS 1,,bal_ecn) \
	  $(call synth_unit,$$build,bal_cnp,NM $$nm,$(SYNTH_CNP_UNITS)) \
	done
	@$(call synth_unit,common,bal_ring_fetch,,) \
	  $(call synth_unit,common,bal_cpl_writer,,) \
	  $(call synth_unit,common,bal_recovery,,) true
	@$(MAKE) --no-print-directory synth-boundary
	@python3 syn/summary.py synth $(SYNTH_WORK) "$(SYNTH_BUILDS)" $(SYNTH_ORDER) > $(SYNTH_WORK)/summary.txt; \
	  rc=$$?; python3 syn/summary.py boundary $(SYNTH_WORK) "$(SYNTH_BUILDS)" $(SYNTH_PARENTS) >> $(SYNTH_WORK)/summary.txt \
	  || rc=1; cat $(SYNTH_WORK)/summary.txt; exit $$rc

# Time each unit that holds others with the held units as extracted models
# Every unit's model is extracted from its netlist by OpenSTA, bottom up, so
# the holding unit's timing covers every path that crosses into, out of or
# between its held units. The check node processor, the core and the top hold
# units, so each is timed this way after the units it holds.
SYNTH_PARENTS = bal_cnp bal_core bal_top
define boundary_run
	dir=$(1); unit=$$(basename $$dir); \
	top=$$(ls $$dir/*.v | grep -v -e '_timing\.v$$' -e '_boundary\.v$$' | xargs -n 1 basename | sed 's/\.v$$//'); \
	echo "synth-boundary: $$unit"; \
	python3 syn/summary.py netlist $$dir $$top || exit 1; \
	( export BAL_ROOT=$(CURDIR) BAL_SYNTH_OUT=$$dir BAL_SYNTH_TOP=$$top BAL_BOUNDARY_UNIT=$$unit BAL_BOUNDARY_MODELS="$(2)"; \
	  ulimit -v $(SYNTH_MEMORY_KB); timeout $(SYNTH_TIMEOUT) sta -no_splash -exit syn/synth_boundary.tcl > $$dir/boundary.log 2>&1 ) \
	  || { echo "synth-boundary: $$unit failed, see $$dir/boundary.log"; rm -f $$dir/boundary.txt; };
endef

# A unit without held units keeps its model while the model is newer than
# the unit's last mapping.
.PHONY: synth-boundary
synth-boundary:
	@for dir in $(SYNTH_WORK)/common/* $(foreach build,$(SYNTH_BUILDS),$(SYNTH_WORK)/$(build)/*); do \
	  case " $(SYNTH_PARENTS) " in *" $$(basename $$dir) "*) continue ;; esac; \
	  test "$$(cat $$dir/status 2>/dev/null)" = ok || continue; \
	  test $$dir/$$(basename $$dir).model.lib -nt $$dir/seconds && continue; \
	  $(call boundary_run,$$dir,) \
	done
	@for build in $(SYNTH_BUILDS); do \
	  work=$(SYNTH_WORK)/$$build; \
	  for parent in $(SYNTH_PARENTS); do \
	    dir=$$work/$$parent; \
	    test "$$(cat $$dir/status 2>/dev/null)" = ok || continue; \
	    models=$$(for unit in $$(python3 syn/summary.py held $$dir); do \
	      ls $$work/$$unit/$$unit.model.lib $(SYNTH_WORK)/common/$$unit/$$unit.model.lib 2>/dev/null; done); \
	    $(call boundary_run,$$dir,$$models) \
	  done; \
	done
