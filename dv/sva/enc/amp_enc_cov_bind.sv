// Binds the encoder's token coverage (amp_enc_cov) into every amp_enc; signals resolve in the
// scope bound to.
bind amp_enc amp_enc_cov #(
  .N_TOK(N_TOK)
) u_amp_enc_cov (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .tok_valid(tok.valid),
  .tok_ready(tok.ready),
  .tok_tok  (tok.tok),
  .tok_count(tok.count)
);
