// amp_enc_htb_bind: binds the table-builder and source re-read port checker into every amp_enc
// (compilation-unit scope; compile after the checker).
bind amp_enc amp_enc_htb_chk #(
  .DATA_BYTES(DATA_BYTES)
) u_amp_enc_htb_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .seg_valid     (seg.valid),
  .seg_ready     (seg.ready),
  .seg_cmd       (seg.cmd),
  .res_valid     (htb.res_valid),
  .res_ready     (htb.res_ready),
  .res_btype     (htb.res_btype),
  .tbl_valid     (htb.tbl_valid),
  .tbl_ready     (htb.tbl_ready),
  .tbl_sym       (htb.tbl_sym),
  .tbl_code      (htb.tbl_code),
  .tbl_len       (htb.tbl_len),
  .hdr_valid     (htb.hdr_valid),
  .hdr_ready     (htb.hdr_ready),
  .hdr_bits      (htb.hdr_bits),
  .hdr_nbits     (htb.hdr_nbits),
  .hdr_last      (htb.hdr_last),
  .cmd_valid     (src_rd.cmd_valid),
  .cmd_ready     (src_rd.cmd_ready),
  .cmd_addr      (src_rd.cmd_addr),
  .cmd_len       (src_rd.cmd_len),
  .cmd_tag       (src_rd.cmd_tag),
  .cmd_gather    (src_rd.cmd_gather),
  .cmd_gather_cnt(src_rd.cmd_gather_cnt),
  .cmd_skip      (src_rd.cmd_skip),
  .rsp_valid     (src_rd.rsp_valid),
  .rsp_ready     (src_rd.rsp_ready),
  .rsp_nbytes    (src_rd.rsp_nbytes),
  .rsp_last      (src_rd.rsp_last),
  .rsp_err       (src_rd.rsp_err)
);
