# Gate-level checks of the laid-out units' synthesized netlists

GLS_UNITS ?= $(PNR_UNITS) $(PNR_MISSED)
GLS_BENCHES ?= vnp cnp host encoder core
GLS_WORK = $(abspath $(OUT))/gls
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MACROS = $(wildcard $(CURDIR)/rtl/macros/*.sv)
GLS_NETLIST = $(PNR_WORK)/results/asap7/$(1)_$(BUILD)/base/1_2_yosys.v

.PHONY: gls

# Synthesize each unit with the flow, reset its netlist from X in Icarus,
# then run the unit benches that take a netlist
# A missing netlist, control output list or bench result fails the target.
gls:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GLS_WORK)
	@passed=; failed=; \
	for unit in $(GLS_UNITS); do \
	  config=$(CURDIR)/syn/$$unit/config.mk; \
	  netlist=$(call GLS_NETLIST,$${unit}); \
	  stem=$(GLS_WORK)/$${unit}_$(BUILD); \
	  outputs=$$(sed -n "s/^$$unit //p" dv/gls/control_outputs.txt); \
	  echo "gls: $$unit BUILD=$(BUILD), synthesizing with the flow"; \
	  if ! TMPDIR=/tmp $(PNR_FLOW) DESIGN_CONFIG=$$config synth > $$stem.synth.log 2>&1; then \
	    echo "gls: $$unit synthesis failed, see $$stem.synth.log"; failed="$$failed $$unit"; continue; \
	  fi; \
	  if [ ! -f $$netlist ]; then \
	    echo "gls: $$unit has no netlist $$netlist"; failed="$$failed $$unit"; continue; \
	  fi; \
	  if [ -z "$$outputs" ]; then \
	    echo "gls: $$unit has no control outputs listed"; failed="$$failed $$unit"; continue; \
	  fi; \
	  if ! python3 dv/gls/bal_gls_reset.py $$netlist $$stem.reset_tb.v $$outputs || \
	     ! iverilog -g2012 -o $$stem.reset $$stem.reset_tb.v $$netlist $(GLS_CELLS)/*RVT*.v $(GLS_CELLS)/empty.v $(GLS_MACROS) \
	       > $$stem.iverilog.log 2>&1; then \
	    echo "gls: $$unit reset bench did not build, see $$stem.iverilog.log"; failed="$$failed $$unit"; continue; \
	  fi; \
	  vvp -n $$stem.reset | tee $$stem.reset.log; \
	  if grep -q "^gls reset: PASS" $$stem.reset.log; then passed="$$passed $$unit"; \
	  else failed="$$failed $$unit"; fi; \
	done; \
	for bench in $(GLS_BENCHES); do \
	  echo "gls: $$bench bench on netlists, BUILD=$(BUILD)"; \
	  if dv/gls/bal_gls_bench.sh $$bench $(BUILD) $(PNR_WORK)/results/asap7 $(GLS_WORK)/$${bench}_$(BUILD); then \
	    passed="$$passed $$bench-bench"; \
	  else failed="$$failed $$bench-bench"; fi; \
	done; \
	echo "gls: passed:$${passed:- none}"; \
	echo "gls: failed:$${failed:- none}"; \
	if [ -n "$$failed" ]; then echo "gls: FAIL"; exit 1; fi; \
	echo "gls: PASS"
