# Pre-sort comparison order proof

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top bal_cnp_order_formal bal_pkg.sv bal_cnp_count.sv bal_cnp_presort.sv bal_cnp_order_formal.sv
prep -top bal_cnp_order_formal

[files]
../../rtl/pkg/bal_pkg.sv
../../rtl/cnp/bal_cnp_count.sv
../../rtl/cnp/bal_cnp_presort.sv
bal_cnp_order_formal.sv
