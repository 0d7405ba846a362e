`verilator_config

// Count the check node and variable node lines in their own unit benches
// only. Their counters cost the core and subsystem benches most of the
// instrumentation overhead, and the merged report still reads every line
// once from the unit benches' data.
coverage_off -file "*rtl/cnp/*.sv"
coverage_off -file "*rtl/core/bal_vnp.sv"
