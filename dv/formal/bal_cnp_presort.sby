# Pre-sort ranks and switch round-trip proof

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top bal_cnp_presort_formal bal_pkg.sv bal_cnp_count.sv bal_cnp_presort.sv bal_cnp_switch.sv bal_cnp_presort_formal.sv
cutpoint w:u_presort.first_q w:u_presort.rank
prep -top bal_cnp_presort_formal

[files]
../../rtl/pkg/bal_pkg.sv
../../rtl/cnp/bal_cnp_count.sv
../../rtl/cnp/bal_cnp_presort.sv
../../rtl/cnp/bal_cnp_switch.sv
bal_cnp_presort_formal.sv
