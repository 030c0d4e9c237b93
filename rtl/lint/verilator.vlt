`verilator_config

// The assertion macros sample the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// Package constants are shared by all units, and no single build uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/rx/*_pkg.sv"
