// Binds the inflate lane's functional coverage (amp_ilane_cov) into every amp_ilane; signals
// resolve in the scope bound to.
bind amp_ilane amp_ilane_cov u_amp_ilane_cov (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .bhdr_take(u_dec.state_q == u_dec.D_BHDR && !u_dec.held_o && u_dec.bcnt_i >= 3),
  .bhdr_type(u_dec.bb_i[2:1]),
  .in_gflg  (u_dec.u_frame.state_q == u_dec.u_frame.R_GFLG),
  .gz_flg   (u_dec.u_frame.flg_q),
  .gen_copy (u_copy.gen && (u_copy.g_kind == u_copy.B_COPY)),
  .gen_dist (u_copy.g_d)
);
