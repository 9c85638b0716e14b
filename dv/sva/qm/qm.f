dv/sva/qm/amp_qm_chk.sv
dv/sva/qm/amp_qm_dcache_chk.sv
dv/sva/qm/amp_qm_fetch_chk.sv
dv/sva/qm/amp_qm_fetch_arb_chk.sv
dv/sva/qm/amp_qm_wrr_arb_chk.sv
dv/sva/qm/amp_qm_dispatch_chk.sv
dv/sva/qm/amp_qm_cmpl_chk.sv
dv/sva/qm/amp_qm_regs_chk.sv
dv/sva/qm/amp_qm_stateful_chk.sv
dv/sva/qm/amp_qm_abort_chk.sv
dv/sva/qm/amp_qm_order_chk.sv
dv/sva/qm/amp_qm_bind.sv
dv/sva/qm/amp_qm_cov.sv
dv/sva/qm/amp_qm_cov_bind.sv
