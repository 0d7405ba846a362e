# Ballater-LDPC RTL, packages first
rtl/pkg/bal_pkg.sv
rtl/dma/bal_dma_pkg.sv
rtl/host/bal_host_pkg.sv
rtl/host/bal_regs_pkg.sv
rtl/core/bal_core_pkg.sv
rtl/core/bal_slot_pkg.sv
rtl/enc/bal_encoder_pkg.sv
rtl/cnp/bal_cnp.sv
rtl/cnp/bal_cnp_append.sv
rtl/cnp/bal_cnp_compact.sv
rtl/cnp/bal_cnp_context.sv
rtl/cnp/bal_cnp_count.sv
rtl/cnp/bal_cnp_delay.sv
rtl/cnp/bal_cnp_divide.sv
rtl/cnp/bal_cnp_entry.sv
rtl/cnp/bal_cnp_large.sv
rtl/cnp/bal_cnp_network.sv
rtl/cnp/bal_cnp_phase.sv
rtl/cnp/bal_cnp_presort.sv
rtl/cnp/bal_cnp_small.sv
rtl/cnp/bal_cnp_start_line.sv
rtl/cnp/bal_cnp_switch.sv
rtl/cnp/bal_ecn.sv
rtl/common/bal_fifo.sv
rtl/common/bal_ram_1r1w.sv
rtl/common/bal_ram_sp.sv
rtl/common/bal_rst_sync.sv
rtl/core/bal_addr_gen.sv
rtl/core/bal_c2v_mem.sv
rtl/core/bal_chd_mem.sv
rtl/core/bal_core.sv
rtl/core/bal_dec_mem.sv
rtl/core/bal_intr_mem.sv
rtl/core/bal_iter_ctrl.sv
rtl/core/bal_llr_gen.sv
rtl/core/bal_llr_merge.sv
rtl/core/bal_loader.sv
rtl/core/bal_loader_control.sv
rtl/core/bal_loader_fetch.sv
rtl/core/bal_loader_gather.sv
rtl/core/bal_loader_sweep.sv
rtl/core/bal_output.sv
rtl/core/bal_rotate.sv
rtl/core/bal_slot_align.sv
rtl/core/bal_slot_decide.sv
rtl/core/bal_slot_read.sv
rtl/core/bal_slot_ring.sv
rtl/core/bal_slot_write.sv
rtl/core/bal_vnp.sv
rtl/core/bal_vnp_column_large.sv
rtl/core/bal_vnp_column_small.sv
rtl/dma/bal_dma.sv
rtl/dma/bal_dma_arbiter.sv
rtl/dma/bal_dma_funnel.sv
rtl/dma/bal_dma_rd.sv
rtl/dma/bal_dma_rd_align.sv
rtl/dma/bal_dma_rd_split.sv
rtl/dma/bal_dma_wr.sv
rtl/dma/bal_dma_wr_align.sv
rtl/enc/bal_encoder.sv
rtl/enc/bal_encoder_accum.sv
rtl/enc/bal_encoder_accum_row.sv
rtl/enc/bal_encoder_chain.sv
rtl/enc/bal_encoder_control.sv
rtl/enc/bal_encoder_output.sv
rtl/enc/bal_encoder_setup.sv
rtl/enc/bal_encoder_unpack.sv
rtl/host/bal_code_stage.sv
rtl/host/bal_cpl_writer.sv
rtl/host/bal_job_dispatch.sv
rtl/host/bal_job_record.sv
rtl/host/bal_job_table.sv
rtl/host/bal_job_usage.sv
rtl/host/bal_ladder_table.sv
rtl/host/bal_recovery.sv
rtl/host/bal_recovery_entry.sv
rtl/host/bal_recovery_release.sv
rtl/host/bal_recovery_request.sv
rtl/host/bal_recovery_response.sv
rtl/host/bal_recovery_select.sv
rtl/host/bal_recovery_timeout.sv
rtl/host/bal_regs.sv
rtl/host/bal_regs_tables.sv
rtl/host/bal_ring_fetch.sv
rtl/host/bal_stats.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/top/bal_code_table.sv
rtl/top/bal_top.sv
