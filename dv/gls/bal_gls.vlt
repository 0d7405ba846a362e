`verilator_config

// Compile each elementary check node netlist once, not once per instance
hier_block -module "bal_ecn_2x2_netlist"
hier_block -module "bal_ecn_1x2_netlist"
hier_block -module "bal_ecn_1x1_netlist"
