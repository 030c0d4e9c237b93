`verilator_config

// The assertion macros sample the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// Package constants are shared by all units, and no single build uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/rx/*_pkg.sv"

// The pass status outputs of the decode loop are read by testbenches only, so the core leaves them open
lint_off -rule PINCONNECTEMPTY -file "*rtl/rx/plm_rx_core.sv" -match "*'pass_busy_o'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rx/plm_rx_core.sv" -match "*'freeze_o'"
