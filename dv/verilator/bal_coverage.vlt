`verilator_config

// Count no lines in code that the report never reads. Cover properties in
// these files stay on, because coverage_off leaves user points alone.
coverage_off -file "*rtl/check/*.sv"
coverage_off -file "*rtl/macros/*.sv"
coverage_off -file "*dv/*"
