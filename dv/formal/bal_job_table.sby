# Job table induction proof

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top bal_job_table_formal -G ENTRIES=4 bal_pkg.sv bal_host_pkg.sv bal_fifo.sv bal_ram_1r1w.sv bal_job_dispatch.sv bal_job_usage.sv bal_job_record.sv bal_job_table.sv bal_job_table_formal.sv
prep -top bal_job_table_formal

[files]
../../rtl/pkg/bal_pkg.sv
../../rtl/host/bal_host_pkg.sv
../../rtl/common/bal_fifo.sv
../../rtl/common/bal_ram_1r1w.sv
../../rtl/host/bal_job_dispatch.sv
../../rtl/host/bal_job_usage.sv
../../rtl/host/bal_job_record.sv
../../rtl/host/bal_job_table.sv
bal_job_table_formal.sv
bal_job_table_env.svh
