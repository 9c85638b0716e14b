// amp_tokbuf_bind: binds the token buffer checker into every amp_tokbuf (compilation-unit
// scope; compile after the checker).
bind amp_tokbuf amp_tokbuf_chk #(
  .N_TOK(N_TOK),
  .DEPTH(DEPTH)
) u_amp_tokbuf_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .seg_valid    (seg.valid),
  .seg_ready    (seg.ready),
  .seg_cmd      (seg.cmd),
  .ti_valid     (tok_in.valid),
  .ti_ready     (tok_in.ready),
  .ti_tok       (tok_in.tok),
  .ti_count     (tok_in.count),
  .ti_last      (tok_in.last),
  .to_valid     (tok_out.valid),
  .to_ready     (tok_out.ready),
  .to_tok       (tok_out.tok),
  .to_count     (tok_out.count),
  .to_eob       (tok_out.eob),
  .to_last      (tok_out.last),
  .ram_we       (ram_we),
  .ram_waddr    (ram_waddr),
  .ram_re       (ram_re),
  .ram_raddr    (ram_raddr),
  .wq_pend      (u_pp.wq_pend),
  .full         (u_pp.full_q),
  .fill_half    (u_pp.fill_half_q),
  .drain_half   (u_pp.drain_half_q),
  .rd_valid     (u_pp.rd_valid_q),
  .dq_level     (u_pp.dq_level),
  .dq_push_ready(u_pp.dq_push_ready),
  .split        (u_cut.x_load && u_cut.split && !u_cut.part_q),
  .merge        (u_cut.merge)
);
