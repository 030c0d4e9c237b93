// Coverage scope of the test builds

`verilator_config

// Count lines and branches of the RTL only, because testbench counters slow every simulation
// Cover properties and covergroups in testbench files are still collected.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
