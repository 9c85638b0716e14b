// amp_fv_tokbuf_credit: formal harness of the token buffer's side of the per-lane table credit
// (amp_tokbuf; SymbiYosys, tokbuf_credit.sby). Written from the table builder page ("Table
// credit"): with U the lane's requests from their request handshake until their block is
// released (the first tok_out handshake after the handshake of a tok_out beat with eob and
// cred), U is at most 2, a request is presented only while U < 2, and once presented it stays
// presented with its payload until taken. The whole token buffer is in the proof with its
// inputs free (segment commands, tokens, the builder's readies, reads and results, the
// encoder's ready), except that a release comes only with U > 0 (the encoder releases a block
// only after its result). N_TOK 4, DEPTH 256.
// Properties (SVA twins in amp_tokbuf_htb_chk): f_credit_max (a_credit_max), f_req_credit
// (a_req_credit), f_req_stable (a_req_stable).
module amp_fv_tokbuf_credit
  import amp_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     seg_valid_i,
  input seg_cmd_t                 seg_cmd_i,
  input logic                     tin_valid_i,
  input token_t   [          3:0] tin_tok_i,
  input logic     [          2:0] tin_count_i,
  input logic                     tin_eob_i,
  input logic                     tin_cred_i,
  input logic                     tin_last_i,
  input logic                     tout_ready_i,
  input logic                     req_ready_i,
  input logic                     hist_rd_en_i,
  input logic     [HTB_IDX_W-1:0] hist_rd_idx_i,
  input logic                     hist_done_i,
  input logic                     res_valid_i,
  input logic                     res_ready_i,
  input logic                     stopped_i
);
  amp_seg_if seg (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(4)) tok_in (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(4)) tok_out (.clk_i(clk_i));
  amp_htb_if htb (.clk_i(clk_i));
  amp_halt_if halt (.clk_i(clk_i));
  amp_dbgrd_if dbg (.clk_i(clk_i));

  assign seg.valid = seg_valid_i;
  assign seg.cmd = seg_cmd_i;
  assign tok_in.valid = tin_valid_i;
  assign tok_in.tok = tin_tok_i;
  assign tok_in.count = tin_count_i;
  assign tok_in.eob = tin_eob_i;
  assign tok_in.cred = tin_cred_i;
  assign tok_in.last = tin_last_i;
  assign tok_out.ready = tout_ready_i;
  assign htb.req_ready = req_ready_i;
  assign htb.hist_rd_en = hist_rd_en_i;
  assign htb.hist_rd_idx = hist_rd_idx_i;
  assign htb.hist_done = hist_done_i;
  assign htb.res_valid = res_valid_i;
  assign htb.res_ready = res_ready_i;
  assign htb.res_btype = BT_DYNAMIC;
  assign htb.tbl_valid = 1'b0;
  assign htb.tbl_ready = 1'b0;
  assign htb.tbl_sym = '0;
  assign htb.tbl_code = '0;
  assign htb.tbl_len = '0;
  assign htb.hdr_valid = 1'b0;
  assign htb.hdr_ready = 1'b0;
  assign htb.hdr_bits = '0;
  assign htb.hdr_nbits = '0;
  assign htb.hdr_last = 1'b0;
  assign halt.halt = 1'b0;
  assign halt.step = 1'b0;
  assign halt.stopped = stopped_i;
  assign dbg.req_valid = 1'b0;
  assign dbg.req_addr = '0;

  amp_tokbuf #(
    .N_TOK(4),
    .DEPTH(256)
  ) u_dut (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .seg     (seg),
    .tok_in  (tok_in),
    .tok_out (tok_out),
    .htb     (htb),
    .htb_res (htb),
    .halt_mon(halt),
    .dbg_hist(dbg)
  );

  logic f_init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
  end
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
  end

  // U counted at the ports, and the request seen waiting in the previous cycle.
  logic [2:0] u_q;
  logic rel_pend_q;
  logic wait_q;
  logic [HTB_SRC_W+2:0] wait_pl_q;
  logic req_fire;
  logic out_fire;
  assign req_fire = htb.req_valid && htb.req_ready;
  assign out_fire = tok_out.valid && tok_out.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      u_q <= '0;
      rel_pend_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      u_q <= u_q + 3'(req_fire) - 3'(out_fire && rel_pend_q);
      if (out_fire) begin
        rel_pend_q <= tok_out.eob && tok_out.cred;
      end
      wait_q <= htb.req_valid && !htb.req_ready;
    end
    wait_pl_q <= {htb.req_huff, htb.req_first, htb.req_src_bytes};
  end

  // Encoder side (assumed; SVA twin a_release_of_result of amp_tokbuf_htb_chk): a block is
  // released only after its result was taken, so never with U = 0.
  always_comb begin
    if (rst_ni && !f_init_q && out_fire && rel_pend_q) begin
      assume (u_q != '0);
    end
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_state_counter :
      assert (u_dut.blk_unrel_q == u_q[1:0] && !u_q[2] && u_dut.rel_pend_q == rel_pend_q);
      // The request queue's level and pointers agree (two entries).
      f_state_rq :
      assert (u_dut.u_hist.u_rq.level_q <= 2'd2 &&
                           ((u_dut.u_hist.u_rq.level_q == 2'd1) ==
                            (u_dut.u_hist.u_rq.wr_ptr_q != u_dut.u_hist.u_rq.rd_ptr_q)));
      f_credit_max : assert (u_q <= 3'd2);
      f_req_credit : assert (!htb.req_valid || u_q < 3'd2);
      f_req_stable :
      assert (!wait_q || (htb.req_valid &&
                             {htb.req_huff, htb.req_first, htb.req_src_bytes} == wait_pl_q));
    end
  end
endmodule : amp_fv_tokbuf_credit
