# Gate-level checks of the laid-out units' synthesized netlists

GLS_UNITS ?= $(PNR_UNITS)
GLS_BENCHES ?= vnp cnp host encoder core
GLS_WORK = $(abspath $(OUT))/gls
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MACROS = $(wildcard $(CURDIR)/rtl/macros/*.sv)
GLS_RESULTS = $(PNR_WORK)/results/asap7

.PHONY: gls

# Synthesize each unit with the flow, reset its netlist from X in Icarus,
# then run the unit benches that take a netlist
# A missing netlist, control output list or bench result fails the target.
# A parent is reset with its blocks' netlists, and its synthesis needs the
# blocks' abstracts, so make pnr must have run in the same OUT. A unit with
# no control output ("none" in the list) is only synthesized and listed apart.
gls:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GLS_WORK)
	@passed=; failed=; nocontrol=; \
	for pair in $(foreach unit,$(GLS_UNITS),$(unit):$(call PNR_RUN,$(unit))); do \
	  unit=$${pair%%:*}; run=$${pair#*:}; \
	  config=$(CURDIR)/syn/$$unit/config.mk; \
	  netlist=$(GLS_RESULTS)/$$run/base/1_2_yosys.v; \
	  stem=$(GLS_WORK)/$$run; \
	  outputs=$$(sed -n "s#^$$unit ##p" dv/gls/control_outputs.txt); \
	  blocks=$$(sed -n 's/^export BLOCKS = //p' $$config); \
	  block_netlists=; missing=; \
	  for block in $$blocks; do \
	    block_netlists="$$block_netlists $(GLS_RESULTS)/$${run}_$$block/base/1_2_yosys.v"; \
	    [ -f $(GLS_RESULTS)/$${run}_$$block/base/$$block.lef ] || missing="$$missing $$block"; \
	  done; \
	  if [ -n "$$missing" ]; then \
	    echo "gls: $$unit needs the abstracts of$$missing from make pnr"; failed="$$failed $$unit"; continue; \
	  fi; \
	  echo "gls: $$unit BUILD=$(LAYOUT_BUILD), synthesizing with the flow"; \
	  if ! TMPDIR=/tmp $(PNR_FLOW) DESIGN_CONFIG=$$config synth > $$stem.synth.log 2>&1; then \
	    echo "gls: $$unit synthesis failed, see $$stem.synth.log"; failed="$$failed $$unit"; continue; \
	  fi; \
	  for file in $$netlist $$block_netlists; do \
	    [ -f $$file ] || missing="$$missing $$file"; \
	  done; \
	  if [ -n "$$missing" ]; then \
	    echo "gls: $$unit has no netlist$$missing"; failed="$$failed $$unit"; continue; \
	  fi; \
	  if [ -z "$$outputs" ]; then \
	    echo "gls: $$unit has no control outputs listed"; failed="$$failed $$unit"; continue; \
	  fi; \
	  if [ "$$outputs" = none ]; then \
	    echo "gls: $$unit has no control output, synthesized only"; nocontrol="$$nocontrol $$unit"; continue; \
	  fi; \
	  if ! python3 dv/gls/bal_gls_reset.py $$netlist $$stem.reset_tb.v $$outputs || \
	     ! iverilog -g2012 -o $$stem.reset $$stem.reset_tb.v $$netlist $$block_netlists \
	       $(GLS_CELLS)/*RVT*.v $(GLS_CELLS)/empty.v $(GLS_MACROS) > $$stem.iverilog.log 2>&1; then \
	    echo "gls: $$unit reset bench did not build, see $$stem.iverilog.log"; failed="$$failed $$unit"; continue; \
	  fi; \
	  vvp -n $$stem.reset | tee $$stem.reset.log; \
	  if grep -q "^gls reset: PASS" $$stem.reset.log; then passed="$$passed $$unit"; \
	  else failed="$$failed $$unit"; fi; \
	done; \
	for bench in $(GLS_BENCHES); do \
	  echo "gls: $$bench bench on netlists, BUILD=$(LAYOUT_BUILD)"; \
	  if dv/gls/bal_gls_bench.sh $$bench $(LAYOUT_BUILD) $(PNR_WORK)/results/asap7 $(GLS_WORK)/$${bench}_$(LAYOUT_BUILD); then \
	    passed="$$passed $$bench-bench"; \
	  else failed="$$failed $$bench-bench"; fi; \
	done; \
	echo "gls: passed:$${passed:- none}"; \
	echo "gls: no control output, synthesized only:$${nocontrol:- none}"; \
	echo "gls: failed:$${failed:- none}"; \
	if [ -n "$$failed" ]; then echo "gls: FAIL"; exit 1; fi; \
	echo "gls: PASS"
