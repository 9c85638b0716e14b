`verilator_config
// Package constants serve the whole design; any one unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/amp_pkg.sv"
// The interface clock serves bound checkers and monitors; the units take their own clk_i.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/amp_*_if.sv" -match "*'clk_i'*"
