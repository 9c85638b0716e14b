`verilator_config
// Package constants serve the whole design; any one unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/amp_pkg.sv"
// The interface clock serves bound checkers and monitors; the units take their own clk_i.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/amp_*_if.sv" -match "*'clk_i'*"
// 'abort' is the read requester interface's signal name; Verilator only renames it in the C++.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/amp_rd_if.sv" -match "*abort*"
// The job tag travels with each read command for the trace unit; the read DMA orders by port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/amp_rd_if.sv" -match "*'cmd_tag'*"
