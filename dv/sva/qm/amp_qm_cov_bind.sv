// Binds the queue manager's functional coverage (amp_qm_cov) into amp_qm; signals resolve in
// the scope bound to.
bind amp_qm amp_qm_cov #(
  .NPORT     (NPORT),
  .DATA_BYTES(DATA_BYTES)
) u_amp_qm_cov (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .rd_rsp_valid(desc_rd.rsp_valid),
  .rd_rsp_ready(desc_rd.rsp_ready),
  .rd_rsp_err  (desc_rd.rsp_err),
  .cw_dat_valid(cmpl_wr.dat_valid),
  .cw_dat_ready(cmpl_wr.dat_ready),
  .cw_dat_data (cmpl_wr.dat_data),
  .cw_dat_last (cmpl_wr.dat_last),
  .cw_sts_valid(cmpl_wr.sts_valid),
  .cw_sts_ready(cmpl_wr.sts_ready),
  .cw_sts_err  (cmpl_wr.sts_err),
  .mw_sts_valid(msi_wr.sts_valid),
  .mw_sts_ready(msi_wr.sts_ready),
  .mw_sts_err  (msi_wr.sts_err),
  .job_valid   (job_valid),
  .job_ready   (job_ready),
  .job_desc    (job_desc),
  .qerr        (qerr_o)
);
