# Unit-by-unit layout with OpenROAD-flow-scripts

# Units of the layout table that route clean
PNR_UNITS ?= bal_cpl_writer bal_ecn_1x1 bal_ecn_1x2 bal_ecn_2x2 bal_vnp bal_encoder_setup bal_encoder_unpack \
             bal_output bal_ring_fetch bal_regs bal_job_table_8 bal_encoder_output

# Units of the layout table that miss, kept for PNR_UNITS and make gls
PNR_MISSED = bal_loader_fetch bal_encoder_chain
PNR_CORES ?= 2
PNR_MEMORY_GB ?= 20
PNR_WORK = $(abspath $(OUT))/pnr
PNR_RESULTS = $(foreach unit,$(PNR_UNITS),$(PNR_WORK)/reports/asap7/$(unit)_$(BUILD)/base/bal_pnr_result.txt)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_WORK) \
           BAL_BUILD=$(BUILD) NUM_CORES=$(PNR_CORES)

.PHONY: pnr

# Lay out every unit, several at once, then report them
# Each configuration declares its flow's peak memory (BAL_PEAK_GB), and a
# unit starts only while the declared peaks of the running ones stay within
# PNR_MEMORY_GB. A unit whose flow fails leaves no result file, so the
# summary fails it.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_RESULTS)
	@python3 syn/pnr_run.py --work $(PNR_WORK) --syn $(CURDIR)/syn --build $(BUILD) \
	  --memory-gb $(PNR_MEMORY_GB) --flow "$(PNR_FLOW)" $(PNR_UNITS)
	@python3 syn/summary.py pnr $(PNR_RESULTS)
