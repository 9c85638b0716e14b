rtl/pkg/amp_pkg.sv
rtl/pkg/amp_rd_if.sv
rtl/pkg/amp_wr_if.sv
rtl/pkg/amp_job_if.sv
rtl/pkg/amp_done_if.sv
rtl/pkg/amp_bs_if.sv
rtl/pkg/amp_tok_if.sv
rtl/pkg/amp_seg_if.sv
rtl/pkg/amp_cks_if.sv
rtl/pkg/amp_htb_if.sv
rtl/pkg/amp_csr_if.sv
rtl/pkg/amp_evt_if.sv
rtl/pkg/amp_dbgrd_if.sv
rtl/pkg/amp_halt_if.sv
