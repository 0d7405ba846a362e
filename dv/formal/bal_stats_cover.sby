# Statistics counter covers

[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang --top bal_stats_formal bal_pkg.sv bal_host_pkg.sv bal_stats.sv bal_stats_formal.sv
prep -top bal_stats_formal

[files]
../../rtl/pkg/bal_pkg.sv
../../rtl/host/bal_host_pkg.sv
../../rtl/host/bal_stats.sv
bal_stats_formal.sv
