// amp_tokbuf_htb_bind: binds the table-builder port checker into every amp_tokbuf
// (compilation-unit scope; compile after the checker).
bind amp_tokbuf amp_tokbuf_htb_chk #(
  .DEPTH(DEPTH)
) u_amp_tokbuf_htb_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .req_valid    (htb.req_valid),
  .req_ready    (htb.req_ready),
  .req_huff     (htb.req_huff),
  .req_first    (htb.req_first),
  .req_src_bytes(htb.req_src_bytes),
  .hist_rd_en   (htb.hist_rd_en),
  .hist_rd_idx  (htb.hist_rd_idx),
  .hist_rd_data (htb.hist_rd_data),
  .hist_done    (htb.hist_done),
  .seg_valid    (seg.valid),
  .seg_ready    (seg.ready),
  .seg_huff     (seg.cmd.huff),
  .to_valid     (tok_out.valid),
  .to_ready     (tok_out.ready),
  .to_eob       (tok_out.eob),
  .to_cred      (tok_out.cred),
  .to_last      (tok_out.last),
  .res_valid    (htb_res.res_valid),
  .res_ready    (htb_res.res_ready),
  .res_btype    (htb_res.res_btype),
  .tbl_valid    (htb_res.tbl_valid),
  .tbl_ready    (htb_res.tbl_ready),
  .hdr_valid    (htb_res.hdr_valid),
  .hdr_ready    (htb_res.hdr_ready)
);
