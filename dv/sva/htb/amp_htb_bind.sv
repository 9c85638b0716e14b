// amp_htb_bind: binds the table builder checker into every amp_htb (compilation-unit scope;
// compile after the checker).
bind amp_htb amp_htb_chk #(
  .NUM_CLANES(NUM_CLANES)
) u_amp_htb_chk (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .lane  (lane)
);
