// amp_htb_cost_bind: binds the cost stage hand-over checker into every amp_htb
// (compilation-unit scope; compile after the checker).
bind amp_htb amp_htb_cost_chk u_amp_htb_cost_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .c_start_i    (c_start),
  .c_busy_i     (c_busy_q),
  .c_done_i     (c_done),
  .b_start_i    (b_start),
  .p_auto_i     (p_huff_q == HUFF_AUTO),
  .b_pre_ok_i   (b_pre_ok),
  .b_pre_done_i (b_pre_done),
  .b_busy_i     (b_busy),
  .b_done_i     (b_done),
  .b_hdr_start_i(u_back.hdr_start),
  .b_pre_have_i (u_back.pre_have_q)
);
