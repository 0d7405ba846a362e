# Bound checker modules
rtl/check/bal_check_pkg.sv
rtl/check/bal_cnp_chk.sv
rtl/check/bal_cnp_compact_chk.sv
rtl/check/bal_cnp_context_chk.sv
rtl/check/bal_cnp_presort_chk.sv
rtl/check/bal_cnp_switch_chk.sv
rtl/check/bal_core_chk.sv
rtl/check/bal_cpl_writer_chk.sv
rtl/check/bal_dma_chk.sv
rtl/check/bal_dma_rd_chk.sv
rtl/check/bal_ecn_chk.sv
rtl/check/bal_encoder_chk.sv
rtl/check/bal_encoder_control_chk.sv
rtl/check/bal_fifo_chk.sv
rtl/check/bal_first_edge.sv
rtl/check/bal_iter_ctrl_chk.sv
rtl/check/bal_job_queue_model.sv
rtl/check/bal_job_ladder_chk.sv
rtl/check/bal_job_record_chk.sv
rtl/check/bal_job_sequencer_chk.sv
rtl/check/bal_job_invariant_chk.sv
rtl/check/bal_job_table_chk.sv
rtl/check/bal_loader_chk.sv
rtl/check/bal_output_chk.sv
rtl/check/bal_recovery_chk.sv
rtl/check/bal_regs_chk.sv
rtl/check/bal_stats_chk.sv
rtl/check/bal_top_chk.sv
rtl/check/bal_vnp_chk.sv
