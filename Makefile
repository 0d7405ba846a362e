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

.PHONY: all lint elab test model help

all: lint elab test

help:
	@echo "make lint | elab | test [BUILD=large|small] [TEST=name] [SEED=n] | model"

# Lint every shipped build with Verilator and slang. Waivers: UNUSEDPARAM
# because bal_pkg constants are shared by all units, SYNCASYNCNET because the
# bound checkers sample rst_n in disable iff while the flops use it as an
# asynchronous reset.
LINT_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET

lint:
	@for build in LARGE SMALL; do \
	  echo "lint: verilator BUILD_$$build"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) --top-module bal_top -GBUILD=bal_pkg::BUILD_$$build \
	    $(RTL_FILES) $(CHECK_FILES) || exit 1; \
	  echo "lint: slang BUILD_$$build"; \
	  slang --quiet --top bal_top -G BUILD=bal_pkg::BUILD_$$build $(RTL_FILES) $(CHECK_FILES) || exit 1; \
	done
	@echo "lint: clean"

# Elaborate in Yosys and look for latches, loops and bad drivers
elab:
	@mkdir -p $(OUT)/elab
	@for build in LARGE SMALL; do \
	  echo "elab: yosys BUILD_$$build"; \
	  yosys -q -l $(OUT)/elab/yosys_$$build.log -p "read_slang --top bal_top -G BUILD=bal_pkg::BUILD_$$build $(RTL_FILES); \
	    hierarchy -top bal_top; proc; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" \
	    || exit 1; \
	done
	@echo "elab: clean"

test:
	@BUILD=$(BUILD) SEED=$(SEED) TEST=$(TEST) OUT=$(OUT) sh dv/scripts/run_tests.sh

# Model-check the re-read protocol (outside CI)
model:
	@mkdir -p $(OUT)/protocol
	rumur --deadlock-detection=stuck --output $(OUT)/protocol/bal_reread.c dv/protocol/bal_reread.m
	cc -O2 -mcx16 -o $(OUT)/protocol/bal_reread $(OUT)/protocol/bal_reread.c -lpthread
	$(OUT)/protocol/bal_reread
