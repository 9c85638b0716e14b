// amp_ilane_hload_bind: binds the history-load checker into every amp_ilane
// (compilation-unit scope; compile after the checker).
bind amp_ilane amp_ilane_hload_chk u_amp_ilane_hload_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .job_fire  (job_fire),
  .job_desc  (job.desc),
  .in_load   (state_q == J_LOAD),
  .dec_start (start_q),
  .cmd_valid (ctx_rd.cmd_valid),
  .cmd_ready (ctx_rd.cmd_ready),
  .cmd_addr  (ctx_rd.cmd_addr),
  .cmd_len   (ctx_rd.cmd_len),
  .cmd_gather(ctx_rd.cmd_gather),
  .dec_push  (dec_push),
  .ctx_push  (ctx_push),
  .ctx_cmd   (ctx_cmd),
  .ld_start  (ld_start),
  .ld_done   (ld_done),
  .ld_err    (ld_err),
  .ad_done   (u_ctx.ad_done),
  .ad_adler  (u_ctx.ld_adler_o)
);
