`verilator_config
// A window record carries the fields of every later stage of the lane; each stage decodes the
// record and reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlane/amp_mlane_*.sv" -match "*'rec_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlane/amp_mlane_*.sv" -match "*'ra_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlane/amp_mlane_*.sv" -match "*'rd_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlane/amp_mlane_*.sv" -match "*'cs_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlane/amp_mlane_*.sv" -match "*'c1_rec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlane/amp_mlane_*.sv" -match "*'pr_rec'*"
// The lane uses the level, seg_len and prime_len fields of the segment command; the other
// fields serve the feeder, token buffer and encoder.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlane/amp_mlane_ctrl.sv" -match "*'seg_cmd_i'*"
// The unit's token port is named tok by the unit specification, like the token array of
// amp_tok_if.
lint_off -rule VARHIDDEN -file "*rtl/pkg/amp_tok_if.sv" -match "*'tok'*"
