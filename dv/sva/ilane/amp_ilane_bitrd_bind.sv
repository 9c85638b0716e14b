// amp_ilane_bitrd_bind: binds the bit reader's checker into every amp_ilane_bitrd
// (compilation-unit scope; compile after the checker).
bind amp_ilane_bitrd amp_ilane_bitrd_chk u_amp_ilane_bitrd_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .clr_i       (clr_i),
  .ld_i        (ld_i),
  .ld_cnt_i    (ld_cnt_i),
  .ck_append   (append),
  .ck_nbytes_i (ck_nbytes_i),
  .cons_i      (cons_i),
  .cons_lb_i   (cons_lb_i),
  .cons_late_i (cons_late_i),
  .cons_late1_i(cons_late1_i),
  .cons_late2_i(cons_late2_i),
  .bcnt_o      (bcnt_o),
  .ge_loop_o   (ge_loop_o),
  .ge_step_o   (ge_step_o),
  .bb_q        (bb_q),
  .fine_q      (fine_q),
  .head_q      (head_q)
);
