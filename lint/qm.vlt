`verilator_config
// The checks read only the descriptor fields they validate.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_desc_check.sv" -match "*'desc_i'*"
// One-hot grants of the arbiters: the logic uses the grant index; the bound checkers read these.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_fetch_arb.sv" -match "*'gnt_onehot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_dispatch.sv" -match "*'arb_gnt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'rec_gnt'*"
// FIFOs that cannot overflow or underflow by construction (credits bound every queue to the
// cache size; a status or return only follows its own push): only the bound checkers read their
// ready, valid and level outputs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_fetch.sv" -match "*'cmdq_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_fetch.sv" -match "*'retq_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_fetch.sv" -match "*'retq_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_fetch.sv" -match "*'retq_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'rs_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'rs_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'rs_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'mq_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'mq_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'ms_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'ms_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/amp_qm_cmpl.sv" -match "*'ms_level'*"
