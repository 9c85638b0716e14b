// amp_ilane_dhdr_bind: binds the dynamic header decoder's checker into every amp_ilane_dhdr
// (compilation-unit scope; compile after the checker).
bind amp_ilane_dhdr amp_ilane_dhdr_chk u_amp_ilane_dhdr_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .bits_i    (bits_i),
  .bcnt_i    (bcnt_i),
  .cons_o    (cons_o),
  .done_o    (done_o),
  .fail_o    (fail_o),
  .susp_o    (susp_o),
  .in_match  (state_q == H_LENS),
  .in_take   (state_q == H_LTAKE),
  .in_rep    (state_q == H_REP),
  .take_rep  (tk_rep_q),
  .take_zeros(tk_go_q && !tk_we_q && !tk_rep_q)
);
