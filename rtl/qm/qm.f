rtl/qm/amp_qm_desc_check.sv
rtl/qm/amp_qm_wrr_arb.sv
rtl/qm/amp_qm_fetch_arb.sv
rtl/qm/amp_qm_regs.sv
rtl/qm/amp_qm_fetch.sv
rtl/qm/amp_qm_dcache.sv
rtl/qm/amp_qm_dispatch.sv
rtl/qm/amp_qm_cmpl.sv
rtl/qm/amp_qm.sv
