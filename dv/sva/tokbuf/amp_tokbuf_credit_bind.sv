// amp_tokbuf_credit_bind: binds the table-credit checker into amp_top, where each lane's token
// buffer, encoder and the builder meet (compilation-unit scope; compile after the checker).
bind amp_top amp_tokbuf_credit_chk #(
  .NUM_CLANES(NUM_CLANES)
) u_amp_tokbuf_credit_chk (
  .clk_i        (core_clk_i),
  .htb_rst_ni   (htb_rst_n),
  .tokbuf_rst_ni(tokbuf_rst_n),
  .enc_rst_ni   (enc_rst_n)
);
