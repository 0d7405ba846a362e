# Unit-by-unit layout with OpenROAD-flow-scripts

# Lay out the small build unless a build is named
# The Layout table holds the small build's units, so plain make pnr and
# make gls take that build, whatever the default BUILD of the tests is.
LAYOUT_BUILD := $(if $(filter command line environment,$(origin BUILD)),$(BUILD),small)

# Lay out every run of the layout table
# A hierarchical run names its blocks as parent/block, each before its
# parent. The standalone configurations of bal_llr_gen, bal_encoder_accum_row
# and the three bal_ram_1r1w shapes are left out, because the sweep, the
# accumulator, the slot stages and the decision memories harden the same
# shapes as their blocks.
PNR_UNITS ?= bal_ecn_1x1 bal_ecn_1x2 bal_ecn_2x2 bal_vnp bal_cnp_presort bal_cnp_compact \
             bal_cnp_start_line bal_cnp_entry bal_cnp_switch_to_sorted bal_cnp_switch_to_input \
             bal_cnp_append bal_cnp_context bal_cnp_divide bal_cnp_phase_nm bal_cnp_phase_slot bal_cnp_delay_46 \
             bal_loader_fetch bal_loader_gather bal_loader_sweep/bal_llr_gen bal_loader_sweep bal_loader_control \
             bal_output bal_iter_ctrl bal_addr_gen bal_slot_read bal_slot_decide \
             bal_slot_write/bal_ram_1r1w bal_slot_write bal_slot_align/bal_ram_1r1w bal_slot_align \
             bal_dec_mem/bal_ram_1r1w bal_dec_mem bal_chd_mem/bal_ram_1r1w bal_chd_mem bal_c2v_mem bal_intr_mem \
             bal_regs bal_ring_fetch bal_job_table_8 bal_job_dispatch bal_job_usage bal_cpl_writer \
             bal_stats bal_dma_1 bal_encoder_setup bal_encoder_unpack bal_encoder_output bal_encoder_chain \
             bal_encoder_accum/bal_encoder_accum_row bal_encoder_accum bal_encoder_control \
             bal_recovery_entry bal_recovery_timeout bal_recovery_release_8 \
             bal_recovery_select bal_recovery_request bal_recovery_response \
             bal_code_table_8 bal_slot_ring_4
PNR_CORES ?= 2
PNR_MEMORY_GB ?= 18
PNR_WORK = $(abspath $(OUT))/pnr
PNR_RUN = $(if $(findstring /,$(1)),$(subst /,_$(LAYOUT_BUILD)_,$(1)),$(1)_$(LAYOUT_BUILD))
PNR_RESULTS = $(foreach unit,$(PNR_UNITS),$(PNR_WORK)/reports/asap7/$(call PNR_RUN,$(unit))/base/bal_pnr_result.txt)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_WORK) \
           BAL_BUILD=$(LAYOUT_BUILD) NUM_CORES=$(PNR_CORES)

.PHONY: pnr

# Lay out every unit, several at once, then report them
# Each configuration declares its flow's peak memory (BAL_PEAK_GB), and a
# unit starts only while the declared peaks of the running ones stay within
# PNR_MEMORY_GB. A parent starts once its blocks have written their
# abstracts. A unit whose flow fails leaves no result file, so the summary
# fails it.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_RESULTS)
	@python3 syn/pnr_run.py --work $(PNR_WORK) --syn $(CURDIR)/syn --build $(LAYOUT_BUILD) \
	  --memory-gb $(PNR_MEMORY_GB) --flow "$(PNR_FLOW)" $(PNR_UNITS)
	@python3 syn/summary.py pnr $(PNR_RESULTS)
