# Ballater-LDPC build and check targets

BUILD ?= large
SEED  ?= 1
TEST  ?= all
FRAMES ?= 2000
OUT   ?= build

ifeq ($(BUILD),large)
  BUILD_PARAM := 1
else ifeq ($(BUILD),small)
  BUILD_PARAM := 0
else
  $(error BUILD must be large or small)
endif

RTL_FILES := $(shell sed -e 's/\#.*//' rtl/bal.f)
CHECK_FILES := $(shell sed -e 's/\#.*//' rtl/bal_check.f)

comma := ,

.PHONY: all lint elab test model help mutants ci fer formal coverage coverage-report

include syn/synth.mk
include syn/pnr.mk
include syn/gls.mk

all: lint elab test

help:
	@echo "make lint | elab | test [BUILD=large|small] [TEST=name] [SEED=n] | coverage | mutants | fer | formal | model | synth | pnr"

# Lint every shipped build with Verilator and slang. Waivers: UNUSEDPARAM
# because bal_pkg constants are shared by all units, SYNCASYNCNET because the
# bound checkers sample rst_n in disable iff while the flops use it as an
# asynchronous reset.
LINT_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET

# The configuration file keeps every repeated unit (check and variable node
# processors, RAM models) as one shared model, so Verilator converts each
# once instead of once per instance.
SIM_CONFIG := dv/verilator/bal_sim.vlt

# Verilator lints flat and converts every instance anew (bal_core alone at
# the large build's parameters needed 4.4 GB and nine minutes). So each top is
# linted with port-only stand-ins for its check node and variable node column
# wrappers, and each wrapper is then linted once as its own top, which covers
# the check and variable node processors at both builds' parameters. slang
# reads both tops whole.
LINT_WRAPPERS := bal_cnp_small bal_vnp_column_small bal_cnp_large bal_vnp_column_large
LINT_STANDINS := $(addprefix dv/verilator/lint/,$(addsuffix .sv,$(LINT_WRAPPERS)))
LINT_TOP_SMALL := $(filter-out %/bal_cnp_small.sv %/bal_vnp_column_small.sv,$(RTL_FILES)) \
  $(filter %_small.sv,$(LINT_STANDINS))
LINT_TOP_LARGE := $(filter-out %/bal_cnp_large.sv %/bal_vnp_column_large.sv,$(RTL_FILES)) \
  $(filter %_large.sv,$(LINT_STANDINS))
VERILATOR_LINT = verilator --lint-only -Wall $(LINT_WAIVERS) $(SIM_CONFIG)

lint:
	@echo "lint: verilator bal_top BUILD_SMALL"
	@$(VERILATOR_LINT) --top-module bal_top -GBUILD=0 $(LINT_TOP_SMALL) $(CHECK_FILES)
	@echo "lint: verilator bal_top BUILD_LARGE"
	@$(VERILATOR_LINT) --top-module bal_top -GBUILD=1 $(LINT_TOP_LARGE) $(CHECK_FILES)
	@for top in $(LINT_WRAPPERS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR_LINT) --top-module $$top $(RTL_FILES) $(CHECK_FILES) || exit 1; \
	done
	@for build in LARGE SMALL; do \
	  echo "lint: slang bal_top BUILD_$$build"; \
	  slang --quiet --top bal_top -G BUILD=bal_pkg::BUILD_$$build $(RTL_FILES) $(CHECK_FILES) || exit 1; \
	done
	@echo "lint: clean"

# Elaborate in Yosys and look for latches, loops and bad drivers. The small
# build's top is read whole with its hierarchy kept, the check node and
# variable node processors as black boxes that are then elaborated once each.
# The large top, read the same way with its check node and variable node
# column wrappers as black boxes, had not finished after 7.5 CPU-minutes in
# the slang frontend's process pruning, and bal_loader and bal_loader_sweep
# alone at the large build's parameters had not finished after 40 and 15
# minutes either. So the large build's units whose parameters differ from the
# small build are read one by one, all but those two and bal_core (README
# known issues).
ELAB_CHECK = hierarchy -check; proc; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr
ELAB_BLACKBOXES := bal_cnp bal_vnp
ELAB_LARGE_CORE := bal_addr_gen bal_c2v_mem bal_chd_mem bal_dec_mem bal_intr_mem bal_iter_ctrl \
  bal_loader_gather bal_output bal_slot_align bal_slot_decide bal_slot_read bal_slot_ring bal_slot_write
ELAB_UNITS := bal_cnp:NM=12 bal_vnp:NM=12 bal_cnp:NM=16 bal_vnp:NM=16 bal_llr_gen:NM=16 bal_dma:CLIENTS=4 \
  $(addsuffix :BUILD=bal_pkg::BUILD_LARGE,$(ELAB_LARGE_CORE))

elab:
	@mkdir -p $(OUT)/elab
	@echo "elab: yosys bal_top BUILD_SMALL"
	@yosys -q -l $(OUT)/elab/bal_top_SMALL.log -p "read_slang --keep-hierarchy \
	  $(addprefix --blackboxed-module ,$(ELAB_BLACKBOXES)) --top bal_top -G BUILD=bal_pkg::BUILD_SMALL \
	  $(RTL_FILES); $(ELAB_CHECK)"
	@for unit in $(ELAB_UNITS); do \
	  top=$${unit%%:*}; param=$${unit#*:}; \
	  echo "elab: yosys $$top $$param"; \
	  yosys -q -l $(OUT)/elab/$${top}_$${param##*[=_]}.log -p "read_slang --keep-hierarchy --top $$top -G $$param \
	    $(RTL_FILES); $(ELAB_CHECK)" || exit 1; \
	done
	@echo "elab: clean"

# THROUGHPUT_JOBS sets the job count of the subsystem test throughput_hard
# (16 unless set, 500 for target 2)
THROUGHPUT_JOBS ?=
TB_ARGS := $(strip $(BAL_TB_ARGS) $(if $(THROUGHPUT_JOBS),+THROUGHPUT_JOBS=$(THROUGHPUT_JOBS)))

test:
	@BUILD=$(BUILD) SEED=$(SEED) TEST=$(TEST) OUT=$(OUT) BAL_TB_ARGS="$(TB_ARGS)" bash dv/scripts/run_tests.sh

# Line, branch and cover point coverage of the RTL. make coverage runs the
# tests instrumented in their own build folder and reports, and
# coverage-report reads the data of an earlier instrumented run.
COVERAGE_DIR := $(abspath $(OUT))/coverage/data/$(BUILD)
COVERAGE_REPORT := python3 dv/scripts/bal_coverage.py --data $(COVERAGE_DIR) --build $(BUILD)

coverage:
	@status=0; \
	COVERAGE=1 COVERAGE_DIR=$(COVERAGE_DIR) BUILD=$(BUILD) SEED=$(SEED) TEST=$(TEST) OUT=$(OUT)/coverage \
	  BAL_TB_ARGS="$(TB_ARGS)" bash dv/scripts/run_tests.sh || status=1; \
	$(COVERAGE_REPORT) && test $$status -eq 0

coverage-report:
	@$(COVERAGE_REPORT)

# Run the drawn RTL mutants of every unit. A survivor whose row names an eqy
# proof is proved equivalent in the same run, so eqy must be installed. The
# rows start in the order of their units here, so the slowest units come first.
MUTANT_UNITS ?= host core llr_gen cnp dma encoder vnp
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))
MUTANT_TIMEOUT ?= 3600

mutants:
	@python3 dv/mutants/bal_mutants.py run --out $(OUT)/mutants --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) $(MUTANT_UNITS)

# Continuous integration. The steps run in two chains side by side, each step
# with every core, and each step reports its time. The mutants follow the
# small build's tests, so their unmutated builds come from the compiler cache
# that those tests fill. A step runs even when an earlier one failed. Tests
# listed in dv/tests/known_issues.txt are skipped. The large build's
# subsystem bench needs about 21 CPU-minutes to build and simulates about 100
# cycles per CPU second, so CI runs five of its tests besides the unit suites
# and core bench. They cover a lone decode, codewords, encode then decode, 16
# back-to-back jobs over both cores and the spread of 64 jobs over the two
# cores, about 7 CPU-minutes together. The model and GF(64) checks do not
# depend on the build, so they run with the small build only. The CPU time of
# each step and the projected time on two cores are in the README's known
# issues.
CI_JOBS ?= $(shell nproc)
CI_CHAINS := test-small,mutants lint,elab,test-large,formal
CI_TESTS_large := cnp,vnp,llr_gen,dma,host,encoder,core,smoke_decode_hard,codeword,encode_decode,throughput_hard,dual_core
CI_TESTS_small := all

# Compiler cache for the testbench C++, inside the build folder. The run
# scripts name their sources relative to the project root. Verilator adds the
# path from its output folder back to the root as an include folder, which
# holds no header the model uses, so the cache leaves that option out of its
# key and a build in another folder or copy of the tree reuses the objects.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(OUT))/ccache
CCACHE_IGNOREOPTIONS ?= -I../*
export OBJCACHE CCACHE_DIR CCACHE_IGNOREOPTIONS

ci:
	@echo "ci: $(CI_JOBS) jobs, compiler cache: $(or $(OBJCACHE),none)"
	@$(MAKE) --no-print-directory -k -j 2 $(addprefix ci-chain-,$(CI_CHAINS))

ci-chain-%:
	@status=0; \
	for step in $(subst $(comma), ,$*); do \
	  $(MAKE) --no-print-directory ci-$$step || status=1; \
	done; \
	exit $$status

ci-%:
	@start=$$(date +%s); \
	case $* in \
	  test-*) BAL_SKIP_KNOWN=1 JOBS=$(CI_JOBS) $(MAKE) --no-print-directory test BUILD=$(*:test-%=%) SEED=7 \
	            TEST=$(CI_TESTS_$(*:test-%=%)) ;; \
	  *) $(MAKE) --no-print-directory $* ;; \
	esac; \
	status=$$?; \
	echo "ci: $* ended with status $$status after $$(($$(date +%s) - start)) s"; \
	exit $$status

# Frame error rate of the fixed-point model against the floating-point decoder,
# and the first FER_RTL_FRAMES frames of each point through the subsystem
# testbench, which holds every record and output to the model. The model runs
# side by side with the testbench, and its point logs are kept as make targets
# so that a later call with the same settings reuses them.
ifeq ($(BUILD),large)
  FER_NM := 16
else
  FER_NM := 12
endif
FER_RTL_FRAMES ?= 100
FER_JOBS ?= 2

# Time limit of the RTL run, 60 s a frame. A frame took about 9 s of CPU time
# in the 3-frame run, and the run shares the host with the model.
FER_RTL_TIMEOUT ?= $(shell echo $$((3 * 60 * $(FER_RTL_FRAMES) + 600)))
FER_DIR := $(OUT)/fer/$(BUILD)_frames$(FRAMES)_seed$(SEED)_head$(FER_RTL_FRAMES)
FER_LOGS := $(FER_DIR)/point_0.log $(FER_DIR)/point_1.log $(FER_DIR)/point_2.log

# Named apart from MAKE, so that make -n fer does not run the testbench line
FER_MAKE := $(MAKE)

$(FER_DIR)/bal_fer: dv/fer/bal_fer.c dv/fer/bal_fer_points.h $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(FER_DIR)
	cc -O2 -Wall -Idv/model -o $@ dv/fer/bal_fer.c dv/model/bal_channel.c \
	  $(filter-out %_test.c,$(wildcard dv/model/bal_model_*.c)) -lm

$(FER_DIR)/point_%.log: $(FER_DIR)/bal_fer
	@echo "fer: model point $*, $(FRAMES) frames"
	@$< --nm=$(FER_NM) --frames=$(FRAMES) --seed=$(SEED) --point=$* --head=$(FER_RTL_FRAMES) > $@.part 2>&1; \
	  if grep -q "^fer: [01] passed" $@.part; then mv $@.part $@; else echo "fer: model point $* did not finish"; fi

fer:
	@mkdir -p $(FER_DIR)
	@echo "fer: model, $(FRAMES) frames at each of 3 points; RTL, the first $(FER_RTL_FRAMES) of them"
	@$(FER_MAKE) --no-print-directory -j 3 $(FER_LOGS) & \
	echo "fer: RTL run of fer_rtl started"; \
	BAL_TB_ARGS="+FER_FRAMES=$(FER_RTL_FRAMES) +FER_SEED=$(SEED)" BAL_TB_TIMEOUT=$(FER_RTL_TIMEOUT) \
	  JOBS=$(FER_JOBS) bash dv/tb/run.sh \
	  BUILD=$(BUILD) TEST=fer_rtl SEED=$(SEED) OUT=$(OUT)/tb > $(FER_DIR)/rtl.log 2>&1; \
	echo "fer: RTL run ended, waiting for the model"; wait
	@head -2 $(FER_DIR)/point_0.log | tail -1
	@for point in 0 1 2; do grep -E '^[0-9.]+ ' $(FER_DIR)/point_$$point.log || echo "point $$point: no result"; done
	@grep -E '^fer_rtl: point [0-9] sigma' $(FER_DIR)/rtl.log || echo "fer: the RTL run printed no point results"
	@met=$$(grep -l "fer: 1 passed, 0 failed" $(FER_LOGS) | wc -l); \
	  echo "fer: model $$met passed, $$((3 - met)) failed"; \
	  rtl=0; frames=0; \
	  for point in 0 1 2; do \
	    model=$$(grep -m1 "^fer: point $$point head" $(FER_DIR)/point_$$point.log | sed 's/^fer: //'); \
	    design=$$(grep -m1 "^fer_rtl: point $$point head" $(FER_DIR)/rtl.log | sed 's/^fer_rtl: //'); \
	    if [ -n "$$model" ] && [ "$$model" = "$$design" ]; then \
	      rtl=$$((rtl + 1)); frames=$$((frames + $(FER_RTL_FRAMES))); echo "fer: RTL $$design, as the model"; \
	    else \
	      echo "fer: RTL point $$point differs, model '$$model', RTL '$$design'"; \
	    fi; \
	  done; \
	  grep -q "^1 passed, 0 failed" $(FER_DIR)/rtl.log || { rtl=0; echo "fer: fer_rtl failed, see $(FER_DIR)/rtl.log"; }; \
	  echo "fer: RTL ran $$frames frames, $$rtl of 3 points matched the model"; \
	  echo "fer: $$((met + rtl)) passed, $$((6 - met - rtl)) failed"; test $$met -eq 3 && test $$rtl -eq 3

# Run the SymbiYosys proofs
formal:
	@bash dv/formal/run.sh $(OUT)/formal

# Model-check the re-read protocol (outside CI)
model:
	@mkdir -p $(OUT)/protocol
	rumur --deadlock-detection=stuck --output $(OUT)/protocol/bal_reread.c dv/protocol/bal_reread.m
	cc -O2 -mcx16 -o $(OUT)/protocol/bal_reread $(OUT)/protocol/bal_reread.c -lpthread
	$(OUT)/protocol/bal_reread
