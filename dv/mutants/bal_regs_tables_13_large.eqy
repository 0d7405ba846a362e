# Mutant 13 against the unmutated registers tables, large build

# Read both versions with the unchanged staging and ladder units as black boxes. The mutant's
# extra generate iteration indexes past the port array, which slang reports as an error unless
# index-oob is lowered, and which the standard leaves without effect.
[gold]
read_slang -Wno-index-oob --blackboxed-module bal_code_stage --blackboxed-module bal_ladder_table -G BUILD=bal_pkg::BUILD_LARGE --top bal_regs_tables @ROOT@/rtl/pkg/bal_pkg.sv @ROOT@/rtl/host/bal_host_pkg.sv @ROOT@/rtl/host/bal_regs_pkg.sv @ROOT@/rtl/host/bal_code_stage.sv @ROOT@/rtl/host/bal_ladder_table.sv @ROOT@/rtl/host/bal_regs_tables.sv
prep -top bal_regs_tables

[gate]
read_slang -Wno-index-oob --blackboxed-module bal_code_stage --blackboxed-module bal_ladder_table -G BUILD=bal_pkg::BUILD_LARGE --top bal_regs_tables @ROOT@/rtl/pkg/bal_pkg.sv @ROOT@/rtl/host/bal_host_pkg.sv @ROOT@/rtl/host/bal_regs_pkg.sv @ROOT@/rtl/host/bal_code_stage.sv @ROOT@/rtl/host/bal_ladder_table.sv @MUTANT@
prep -top bal_regs_tables

# Keep each wide bus in one partition, since one partition per bit costs a solver run each
[collect *]
group tables_regs_stage_code
group llr_table_q
group read_value
group tables_regs_rd_data

[strategy sat]
use sat
depth 2
