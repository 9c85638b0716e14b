// amp_ilane_ctx_bind: binds the context-port checker into every amp_ilane (compilation-unit
// scope; compile after the checker).

bind amp_ilane amp_ilane_ctx_chk #(
  .DATA_BYTES(DATA_BYTES)
) u_amp_ilane_ctx_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .job_valid  (job.valid),
  .job_ready  (job.ready),
  .job_tag    (job.tag),
  .job_desc   (job.desc),
  .job_abort  (job_abort_i),
  .done_valid (done.valid),
  .done_ready (done.ready),
  .done_result(done.result),
  .cmd_valid  (ctx_rd.cmd_valid),
  .cmd_ready  (ctx_rd.cmd_ready),
  .cmd_addr   (ctx_rd.cmd_addr),
  .cmd_len    (ctx_rd.cmd_len),
  .cmd_gather (ctx_rd.cmd_gather),
  .cmd_skip   (ctx_rd.cmd_skip),
  .rsp_valid  (ctx_rd.rsp_valid),
  .rsp_ready  (ctx_rd.rsp_ready),
  .rsp_data   (ctx_rd.rsp_data),
  .rsp_nbytes (ctx_rd.rsp_nbytes),
  .rsp_last   (ctx_rd.rsp_last),
  .rsp_err    (ctx_rd.rsp_err),
  .rd_abort   (ctx_rd.abort),
  .open_valid (ctx_wr.open_valid),
  .open_ready (ctx_wr.open_ready),
  .open_addr  (ctx_wr.open_addr),
  .open_cap   (ctx_wr.open_cap),
  .dat_valid  (ctx_wr.dat_valid),
  .dat_ready  (ctx_wr.dat_ready),
  .dat_data   (ctx_wr.dat_data),
  .dat_nbytes (ctx_wr.dat_nbytes),
  .dat_last   (ctx_wr.dat_last),
  .sts_valid  (ctx_wr.sts_valid),
  .sts_ready  (ctx_wr.sts_ready),
  .sts_bytes  (ctx_wr.sts_bytes),
  .sts_err    (ctx_wr.sts_err)
);
