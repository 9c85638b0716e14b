// amp_htb_pq_bind: binds the sort and tree array checker into every amp_htb_pq
// (compilation-unit scope; compile after the checker).
bind amp_htb_pq amp_htb_pq_chk #(
  .N    (N),
  .NSRC (NSRC),
  .WGT_W(WGT_W),
  .SYM_W(SYM_W)
) u_amp_htb_pq_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .cell_i   (cell_q),
  .sel_i    (sel),
  .cell_en_i(cell_en)
);
