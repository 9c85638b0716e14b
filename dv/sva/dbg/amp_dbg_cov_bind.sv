// Binds the debug unit's functional coverage (amp_dbg_cov) into amp_dbg; signals resolve in the
// scope bound to.
bind amp_dbg amp_dbg_cov u_amp_dbg_cov (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .mode     (mode),
  .halted   (halted),
  .step     (step),
  .rd_start (rd_start),
  .rd_target(rd_target),
  .trig_fire(u_trace.head_trig),
  .trig_kind(tr_kind),
  .ovf_evt  (ovf_evt_o),
  .jt_drops (jt_drops)
);
