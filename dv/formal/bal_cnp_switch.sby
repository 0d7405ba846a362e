# Switch round-trip proof

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top bal_cnp_switch_formal bal_pkg.sv bal_cnp_switch.sv bal_cnp_switch_formal.sv
prep -top bal_cnp_switch_formal

[files]
../../rtl/pkg/bal_pkg.sv
../../rtl/cnp/bal_cnp_switch.sv
bal_cnp_switch_formal.sv
