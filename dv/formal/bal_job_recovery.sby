# Job table and recovery sequencer bounded check

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang --top bal_job_recovery_formal -G ENTRIES=4 bal_pkg.sv bal_host_pkg.sv bal_fifo.sv bal_ram_1r1w.sv bal_job_dispatch.sv bal_job_usage.sv bal_job_record.sv bal_job_table.sv bal_recovery.sv bal_recovery_entry.sv bal_recovery_release.sv bal_recovery_request.sv bal_recovery_response.sv bal_recovery_select.sv bal_recovery_timeout.sv bal_job_recovery_formal.sv
prep -top bal_job_recovery_formal
cutpoint bal_job_recovery_formal/w:u_recovery.u_timeout.u_queue.pop_valid bal_job_recovery_formal/w:u_recovery.u_timeout.u_queue.pop_data
opt_clean

[files]
../../rtl/pkg/bal_pkg.sv
../../rtl/host/bal_host_pkg.sv
../../rtl/common/bal_fifo.sv
../../rtl/common/bal_ram_1r1w.sv
../../rtl/host/bal_job_dispatch.sv
../../rtl/host/bal_job_usage.sv
../../rtl/host/bal_job_record.sv
../../rtl/host/bal_job_table.sv
../../rtl/host/bal_recovery.sv
../../rtl/host/bal_recovery_entry.sv
../../rtl/host/bal_recovery_release.sv
../../rtl/host/bal_recovery_request.sv
../../rtl/host/bal_recovery_response.sv
../../rtl/host/bal_recovery_select.sv
../../rtl/host/bal_recovery_timeout.sv
bal_job_recovery_formal.sv
bal_job_table_env.svh
