`verilator_config

// testbench code is not measured, only the covergroups it declares
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
