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

.PHONY: all lint elab test model model-faults help mutants ci fer formal coverage coverage-report

include syn/synth.mk
include syn/pnr.mk
include syn/gls.mk

all: lint elab test

help:
	@echo "make lint | elab | test [BUILD=large|small] [TEST=name] [SEED=n] | coverage | mutants | fer | formal | model | model-faults | synth | pnr"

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

# Elaborate in Yosys and look for latches, loops and bad drivers. Each
# build's top is read whole with its hierarchy kept. The check node, its
# elementary nodes, the variable node, the symbol LLR generator and the RAM
# macro models repeat in one shape per build, so they are read as blackboxes
# and then elaborated once per shape (syn/elab.tcl). A blackbox whose port
# widths differ between instances would leave nets unchecked, so a resized
# port fails the build.
ELAB_BUILDS ?= SMALL LARGE

elab:
	@mkdir -p $(OUT)/elab
	@for build in $(ELAB_BUILDS); do \
	  log=$(OUT)/elab/bal_top_$$build.log; \
	  echo "elab: yosys bal_top BUILD_$$build, log in $$log"; \
	  TMPDIR=/tmp BAL_ROOT=$(CURDIR) BAL_ELAB_OUT=$(abspath $(OUT))/elab BAL_ELAB_BUILD=$$build \
	    yosys -q -l $$log -c syn/elab.tcl || exit 1; \
	  if grep -q "Resizing cell port" $$log; then \
	    echo "elab: a blackbox port was resized, see $$log"; exit 1; \
	  fi; \
	done
	@echo "elab: clean"

# THROUGHPUT_JOBS sets the job count of the subsystem test throughput_hard
# (16 unless set, 500 for target 2). FORM=short runs the short form of the
# subsystem tests with many frames, as continuous integration does.
THROUGHPUT_JOBS ?=
FORM ?= full
TB_ARGS := $(strip $(BAL_TB_ARGS) $(if $(filter short,$(FORM)),+SHORT) \
  $(if $(THROUGHPUT_JOBS),+THROUGHPUT_JOBS=$(THROUGHPUT_JOBS)))

# With COVERAGE=1 the tests run instrumented for line, branch and cover point
# coverage, in their own build folder, and each leaves its data file in
# COVERAGE_DIR for make coverage-report. Their verdicts are the same as those
# of the plain run.
COVERAGE ?=
COVERAGE_DIR := $(abspath $(OUT))/coverage/data/$(BUILD)
TEST_OUT := $(if $(filter 1,$(COVERAGE)),$(OUT)/coverage,$(OUT))

test:
	@BUILD=$(BUILD) SEED=$(SEED) TEST=$(TEST) OUT=$(TEST_OUT) BAL_TB_ARGS="$(TB_ARGS)" \
	  COVERAGE=$(COVERAGE) COVERAGE_DIR=$(COVERAGE_DIR) bash dv/scripts/run_tests.sh

# Run the tests instrumented and report, or report from the data of an
# earlier instrumented run. The report runs even when a test failed.
coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report && test $$status -eq 0

coverage-report:
	@python3 dv/scripts/bal_coverage.py --data $(COVERAGE_DIR) --build $(BUILD)

# Run the drawn RTL mutants of every unit, each on its own copy of the tree.
# A row whose test is the test step's own command takes its unmutated verdict
# from that step's passing result in MUTANT_RESULTS (CI names its
# instrumented run's results) when the result is newer than the sources, and
# any other test first runs unmutated. A survivor whose row names an eqy
# proof is proved equivalent in the same run, so eqy must be installed. One
# row of each bench runs first and fills the compiler cache, and the bench's
# other rows start after it, each compiling little more than its mutated
# module. Every row runs plain in its own copy's build folder, whatever
# COVERAGE or OUT this make was given.
# The benches start in the order of their units here, slowest first.
MUTANT_UNITS ?= host core llr_gen cnp dma encoder vnp
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))
MUTANT_TIMEOUT ?= 3600

MUTANT_RESULTS ?= $(OUT)/test

mutants:
	@python3 dv/mutants/bal_mutants.py run --out $(OUT)/mutants --results $(MUTANT_RESULTS) --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) $(MUTANT_UNITS)

# Continuous integration, sized for a machine with two cores. The steps run
# in two chains side by side, each step with every core, and each step reports
# its time. A step runs even when an earlier one failed, and tests listed in
# dv/tests/known_issues.txt are skipped. The small build's tests run once,
# instrumented and in their short form (FORM=short), and their data feed the
# coverage report. The mutants follow them and take their unmutated verdicts
# from those results. On the large build CI runs the subsystem tests of
# CI_TESTS_large, which run both cores, the recovery ladder and DECODE_SOFT.
# The README lists what runs only under make test and the measured time of
# each step.
CI_JOBS ?= $(shell nproc)
CI_CHAINS := test-small,coverage-small,mutants lint,elab,formal,test-large
CI_TESTS_large := smoke_decode_hard,dual_core,decode_soft,recover_abort
CI_TESTS_small := all
CI_OPTIONS_small := COVERAGE=1
# The histogram counters' bounded proof takes about 8 CPU-minutes, so only
# make formal runs it
CI_FORMAL_SKIP := bal_stats_hist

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
	            FORM=short TEST=$(CI_TESTS_$(*:test-%=%)) $(CI_OPTIONS_$(*:test-%=%)) ;; \
	  coverage-*) $(MAKE) --no-print-directory coverage-report BUILD=$(*:coverage-%=%) ;; \
	  mutants) $(MAKE) --no-print-directory mutants MUTANT_RESULTS=$(OUT)/coverage/test ;; \
	  formal) FORMAL_SKIP="$(CI_FORMAL_SKIP)" $(MAKE) --no-print-directory formal ;; \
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

# Model-check the re-read protocol (outside CI). Deadlock detection is off,
# because a job may wait for an entry for good behind a lost request, as the
# specification allows, and the liveness property catches every other stop.
# make model-faults checks copies of the model with planted faults, each of
# which must fail.
MODEL_THREADS ?= 2
MODEL_JOBS ?= 2

model:
	@mkdir -p $(OUT)/protocol
	rumur --deadlock-detection=off --threads $(MODEL_THREADS) --output $(OUT)/protocol/bal_reread.c \
	  dv/protocol/bal_reread.m
	cc -O2 -mcx16 -o $(OUT)/protocol/bal_reread $(OUT)/protocol/bal_reread.c -lpthread
	$(OUT)/protocol/bal_reread

model-faults:
	@python3 dv/protocol/bal_model_faults.py --out $(OUT)/protocol/faults --jobs $(MODEL_JOBS)
