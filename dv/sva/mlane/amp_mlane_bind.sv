// amp_mlane_bind: binds the match-search lane's checkers. Ports, hash arbitration, hash table
// and token output by module; the selector and history checker at amp_mlane, where it sees
// both the assembler's writes and the selector's reads; the level-best pass checker at
// amp_mlane, where it sees the assembler, the compare stages and the hash table writes.
// Parameters and signals resolve in the scope bound to.
bind amp_mlane amp_mlane_chk #(
  .W  (CLANE_BYTES),
  .WIN(CWIN_BYTES)
) u_amp_mlane_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .seg_valid(seg.valid),
  .seg_ready(seg.ready),
  .seg_cmd  (seg.cmd),
  .bs_valid (bytes_in.valid),
  .bs_ready (bytes_in.ready),
  .bs_data  (bytes_in.data),
  .bs_nbytes(bytes_in.nbytes),
  .bs_last  (bytes_in.last),
  .tok_valid(tok.valid),
  .tok_ready(tok.ready),
  .tok_tok  (tok.tok),
  .tok_count(tok.count),
  .tok_eob  (tok.eob),
  .tok_last (tok.last)
);

bind amp_mlane amp_mlane_sel_chk #(
  .W  (CLANE_BYTES),
  .WIN(CWIN_BYTES)
) u_amp_mlane_sel_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .start_i    (u_asm.start_i),
  .words      ({u_asm.add_pair, u_asm.add_one}),
  .last_seen_q(u_asm.last_seen_q),
  .adv        (u_sel.adv),
  .rec_words  (u_sel.rec.prime_all ? 2'd2 : 2'd1),
  .new_rd     (u_sel.new_rd),
  .cont_rd    (u_sel.cont_rd),
  .ex_d       (u_sel.ex.d),
  .hr_re      (u_sel.hr_re_o),
  .hr_abank   (u_sel.hr_abank_o),
  .hr_row0    (u_sel.hr_row0_o),
  .hr_row1    (u_sel.hr_row1_o),
  .rec_last   (u_sel.rec.last),
  .st_open_q  (u_sel.st_open_q),
  .m_d_q      (u_sel.m_d_q),
  .covered    (u_sel.covered),
  .ends       (u_sel.ends),
  .e          (u_sel.e),
  .m_lws_q    (u_sel.m_lws_q)
);

bind amp_mlane_asm amp_mlane_asm_chk #(
  .W  (W),
  .WIN(WIN)
) u_amp_mlane_asm_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .start_i    (start_i),
  .span_i     (span_i),
  .accept     (accept),
  .in_nbytes_i(in_nbytes_i),
  .in_last_i  (in_last_i),
  .inflight_q (inflight_q),
  .wr_idx_q   (wr_idx_q)
);

bind amp_mlane_hash amp_mlane_hash_chk #(
  .W(2 * W),
  .B(B)
) u_amp_mlane_hash_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ar_valid_o   (ar_valid_o),
  .ar_hashable_o(ar_hashable_o),
  .ar_bank_o    (ar_bank_o),
  .ar_win_v_o   (ar_win_v_o),
  .ar_win_oh_o  (ar_win_oh_o)
);

bind amp_mlane_htab amp_mlane_htab_chk #(
  .B(B)
) u_amp_mlane_htab_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .en_i      (en_i),
  .rd_has    (rd_has),
  .wr_has    (wr_has),
  .rcopy     (rcopy),
  .wcopy     (wcopy),
  .ram_req   (ram_req),
  .ram_we    (ram_we),
  .ra_fwd1_q (ra_fwd1_q),
  .ra_fwd2_q (ra_fwd2_q),
  .ra_valid_q(ra_valid_q),
  .ra_win_v_q(ra_win_v_q)
);

bind amp_mlane_tokout amp_mlane_tokout_chk #(
  .W(W)
) u_amp_mlane_tokout_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .take_cp    (take_cp),
  .total      (total),
  .tok_valid_o(tok_valid_o),
  .tok_last_o (tok_last_o),
  .carry_v_q  (carry_v_q)
);

bind amp_mlane amp_mlane_best_chk #(
  .W(CLANE_BYTES),
  .B(HASH_BANKS)
) u_amp_mlane_best_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .en_i     (fe_en),
  .start_i  (u_asm.start_i),
  .best_i   (best),
  .asm_valid(u_asm.rec_valid_o),
  .asm_pass (u_asm.pass_o),
  .asm_gpos (u_asm.rec.gpos),
  .asm_prime(u_asm.rec.prime_all),
  .asm_last (u_asm.rec.last),
  .c1_valid (u_cmp.c1_valid_q),
  .c1_pass  (u_cmp.c1_pass_q),
  .c2_valid (u_cmp.c2_valid_o),
  .wr_has   (u_htab.wr_has),
  .rd_pass  (u_htab.rd_pass_o),
  .evt_chain(evt_chain_o)
);
