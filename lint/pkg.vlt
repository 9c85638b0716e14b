`verilator_config
// Package constants serve the whole design; any one unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/amp_pkg.sv"
