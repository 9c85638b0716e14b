// amp_ilane_rdord_bind: binds the read-order checker into every amp_ilane (compilation-unit
// scope; compile after the checker).
bind amp_ilane amp_ilane_rdord_chk u_amp_ilane_rdord_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .src_cmd_valid(rd.cmd_valid),
  .src_idle     (rd.idle),
  .ctx_cmd_valid(ctx_rd.cmd_valid),
  .ctx_idle     (ctx_rd.idle),
  .ld_start     (ld_start),
  .ld_after_peek(fdict_q),
  .rs_start     (rs_start)
);
