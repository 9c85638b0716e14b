`verilator_config
// The counter and trace sizes configure the debug and performance unit, which is not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/top/amp_top.sv" -match "*NUM_COUNTERS*"
lint_off -rule UNUSEDPARAM -file "*rtl/top/amp_top.sv" -match "*TRACE_DEPTH*"
