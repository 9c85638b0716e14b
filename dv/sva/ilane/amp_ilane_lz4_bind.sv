// amp_ilane_lz4_bind: binds the LZ4 parser's checker into every amp_ilane_lz4 (compilation-unit
// scope; compile after the checker).
bind amp_ilane_lz4 amp_ilane_lz4_chk u_amp_ilane_lz4_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .clr_i      (clr_i),
  .idle       (state_q == L_IDLE),
  .bcnt_i     (bcnt_i),
  .cons_o     (cons_o),
  .cons_lb_o  (cons_lb_o),
  .cons_late_o(cons_late_o),
  .cmd_level_i(cmd_level_i),
  .cmd_valid_o(cmd_valid_o),
  .cmd_o      (cmd_o),
  .pend_q     (pend_q),
  .pend_push  (pend_push),
  .mcpy       (state_q == L_MCPY),
  .tok        (state_q == L_TOK),
  .prod_q     (prod_q),
  .rec_set    (rec_set),
  .rec_err_d  (rec_err_d)
);
