// amp_tokbuf_htb_chk: checker of a token buffer's table-builder port (amp_htb_if, modports tb
// and mon) and of the table credit of its lane, bound into every amp_tokbuf (passive). Written
// from the amp_htb_if contract, the token buffer page and the table builder page ("Table
// credit"). Request: held with a stable payload until taken, req_huff HUFF_DYNAMIC or HUFF_AUTO,
// req_src_bytes 1 .. 65535. Reads and hist_done only while a taken request waits for its
// hist_done, at most two such requests, reads at multiples of HIST_RD_N; read data in the next
// cycle as the page defines it; block sums checked when every index was read. Credit, counted
// at the ports: P requests taken without their res beat, H results taken whose block is not
// released (the first tok_out handshake after the handshake of that block's eob beat, blocks of
// dynamic and auto segments only); cred only on beats of dynamic and auto segments (the
// encoder's checker counts its releases from cred); P + H <= 2, req_valid only while
// P + H < 2; res only for a taken request, in request order (a HUFF_DYNAMIC request gets
// BT_DYNAMIC); no res, tbl or hdr beat waits (at the top level the encoder drives the readies).
// Covers: two requests waiting for hist_done, a request read in full, two requests in the
// builder, a request beside a result.
module amp_tokbuf_htb_chk
  import amp_pkg::*;
#(
  parameter  int unsigned DEPTH = 16384,
  localparam int unsigned NRD   = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned SUM_W = 32
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic                             req_valid,
  input logic                             req_ready,
  input logic [          1:0]             req_huff,
  input logic                             req_first,
  input logic [HTB_SRC_W-1:0]             req_src_bytes,
  input logic                             hist_rd_en,
  input logic [HTB_IDX_W-1:0]             hist_rd_idx,
  input logic [HIST_RD_N-1:0][HIST_W-1:0] hist_rd_data,
  input logic                             hist_done,
  // Segment commands (the segment's huff mode) and the encoder's token port
  input logic                             seg_valid,
  input logic                             seg_ready,
  input logic [          1:0]             seg_huff,
  input logic                             to_valid,
  input logic                             to_ready,
  input logic                             to_eob,
  input logic                             to_cred,
  input logic                             to_last,
  // Results on the lane's port (driven by the builder, taken by the encoder)
  input logic                             res_valid,
  input logic                             res_ready,
  input logic [          1:0]             res_btype,
  input logic                             tbl_valid,
  input logic                             tbl_ready,
  input logic                             hdr_valid,
  input logic                             hdr_ready
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  logic req_fire;
  assign req_fire = req_valid && req_ready;

  // Requests taken and waiting for hist_done, with their source bytes (oldest first)
  logic [1:0] open_q;
  logic [HTB_SRC_W-1:0] src_q[2];
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(req_fire) - 2'(hist_done);
      // Oldest first: hist_done releases entry 0, a new request goes behind the others.
      if (hist_done) src_q[0] <= src_q[1];
      if (req_fire) begin
        if (open_q == 2'd0 || (open_q == 2'd1 && hist_done)) src_q[0] <= req_src_bytes;
        else src_q[1] <= req_src_bytes;
      end
    end
  end

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    req_valid && !req_ready |=> req_valid && $stable(
      req_huff
  ) && $stable(
      req_first
  ) && $stable(
      req_src_bytes
  ));
  a_req_huff :
  assert property (@(posedge clk_i) disable iff (chk_off)
    req_valid |-> req_huff inside {HUFF_DYNAMIC, HUFF_AUTO});
  a_req_src :
  assert property (@(posedge clk_i) disable iff (chk_off)
    req_valid |-> req_src_bytes != '0 && 32'(req_src_bytes) <= STORED_MAX);
  a_open_max :
  assert property (@(posedge clk_i) disable iff (chk_off) open_q <= 2'd2);
  a_rd_open :
  assert property (@(posedge clk_i) disable iff (chk_off) hist_rd_en |-> open_q != 2'd0);
  a_done_open :
  assert property (@(posedge clk_i) disable iff (chk_off) hist_done |-> open_q != 2'd0);
  a_rd_aligned :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hist_rd_en |-> 32'(hist_rd_idx) % HIST_RD_N == 0);

  // Read data, one cycle after the read
  logic rd_q;
  logic [HTB_IDX_W-1:0] rd_idx_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) rd_q <= 1'b0;
    else rd_q <= hist_rd_en;
    if (hist_rd_en) rd_idx_q <= hist_rd_idx;
  end

  logic [HIST_RD_N-1:0] beyond;  // counter k of the word is at or past HTB_SYMS
  for (genvar k = 0; k < HIST_RD_N; k++) begin : g_beyond
    assign beyond[k] = 32'(rd_idx_q) + k >= HTB_SYMS;
    a_rd_zero :
    assert property (@(posedge clk_i) disable iff (chk_off)
      rd_q && beyond[k] |-> hist_rd_data[k] == '0);
  end
  a_eob_counted :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rd_q && 32'(rd_idx_q) == 256 |-> hist_rd_data[0] != '0);

  // Per request: first read of every index kept, sums when all were read
  logic [NRD-1:0] seen_q;
  logic [HIST_RD_N-1:0][HIST_W-1:0] word_q[NRD];
  logic [SUM_W-1:0] sum_lit_q;  // literals 0 .. 255
  logic [SUM_W-1:0] sum_len_q;  // length symbols 257 .. 285
  logic [SUM_W-1:0] sum_dist_q;  // distance symbols
  logic [SUM_W-1:0] sum_eob_q;
  logic [SUM_W-1:0] add_lit;
  logic [SUM_W-1:0] add_len;
  logic [SUM_W-1:0] add_dist;
  logic [SUM_W-1:0] add_eob;
  logic [$clog2(NRD)-1:0] rd_word;
  logic rd_again;

  assign rd_word  = ($clog2(NRD))'(rd_idx_q / HIST_RD_N);
  assign rd_again = rd_q && seen_q[rd_word];

  always_comb begin
    add_lit  = '0;
    add_len  = '0;
    add_dist = '0;
    add_eob  = '0;
    for (int unsigned k = 0; k < HIST_RD_N; k++) begin
      if (32'(rd_idx_q) + k < 256) add_lit += SUM_W'(hist_rd_data[k]);
      else if (32'(rd_idx_q) + k == 256) add_eob += SUM_W'(hist_rd_data[k]);
      else if (32'(rd_idx_q) + k < LITLEN_SYMS) add_len += SUM_W'(hist_rd_data[k]);
      else if (32'(rd_idx_q) + k < HTB_SYMS) add_dist += SUM_W'(hist_rd_data[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || hist_done) begin
      seen_q <= '0;
      sum_lit_q <= '0;
      sum_len_q <= '0;
      sum_dist_q <= '0;
      sum_eob_q <= '0;
    end else if (rd_q && !seen_q[rd_word]) begin
      seen_q[rd_word] <= 1'b1;
      word_q[rd_word] <= hist_rd_data;
      sum_lit_q <= sum_lit_q + add_lit;
      sum_len_q <= sum_len_q + add_len;
      sum_dist_q <= sum_dist_q + add_dist;
      sum_eob_q <= sum_eob_q + add_eob;
    end
  end

  a_rd_unchanged :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rd_again |-> hist_rd_data == word_q[rd_word]);

  logic all_read;
  logic [SUM_W-1:0] tokens;
  assign all_read = seen_q == '1;
  assign tokens   = sum_lit_q + sum_len_q;

  a_matches_paired :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hist_done && all_read |-> sum_len_q == sum_dist_q);
  a_block_tokens :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hist_done && all_read |-> tokens <= DEPTH && tokens != '0 && sum_eob_q == 1);
  a_block_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hist_done && all_read |-> SUM_W'(src_q[0]) >= sum_lit_q + MIN_MATCH * sum_len_q &&
      SUM_W'(src_q[0]) <= sum_lit_q + MAX_MATCH * sum_len_q);

  c_two_open :
  cover property (@(posedge clk_i) disable iff (chk_off) open_q == 2'd2);
  c_all_read :
  cover property (@(posedge clk_i) disable iff (chk_off) hist_done && all_read);

  // ---------------------------------------------------------------------------------------------
  // Table credit
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SEGQ = 8;  // segments between the seg port and tok_out at most
  localparam int unsigned REQQ = 4;  // requests without their res beat held for the order check

  logic to_fire;
  logic res_fire;
  assign to_fire  = to_valid && to_ready;
  assign res_fire = res_valid && res_ready;

  // Huff mode of every segment from its command to its last tok_out beat: the head is the mode
  // of the segment on tok_out.
  logic [1:0] segq_q[SEGQ];
  int unsigned segq_wr_q;
  int unsigned segq_rd_q;
  logic out_buffered;  // the segment on tok_out is dynamic or auto

  assign out_buffered = segq_wr_q != segq_rd_q &&
      segq_q[segq_rd_q%SEGQ] inside {HUFF_DYNAMIC, HUFF_AUTO};

  // Release: the first tok_out handshake after the eob handshake of a requested block.
  logic rel_pend_q;
  logic release_now;
  assign release_now = to_fire && rel_pend_q;

  // P: taken requests without their res beat (with their modes, oldest first); H: results
  // taken whose block is not released.
  int unsigned       p_q;
  int unsigned       h_q;
  logic        [1:0] reqq_q    [REQQ];
  int unsigned       reqq_rd_q;
  int unsigned       reqq_wr_q;
  int unsigned       u_now;
  assign u_now = p_q + h_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      segq_wr_q  <= 0;
      segq_rd_q  <= 0;
      rel_pend_q <= 1'b0;
      p_q        <= 0;
      h_q        <= 0;
      reqq_rd_q  <= 0;
      reqq_wr_q  <= 0;
    end else begin
      if (seg_valid && seg_ready) begin
        segq_q[segq_wr_q%SEGQ] <= seg_huff;
        segq_wr_q <= segq_wr_q + 1;
      end
      if (to_fire && to_last && segq_wr_q != segq_rd_q) segq_rd_q <= segq_rd_q + 1;
      if (to_fire) rel_pend_q <= to_eob && out_buffered;
      if (req_valid && req_ready) begin
        reqq_q[reqq_wr_q%REQQ] <= req_huff;
        reqq_wr_q <= reqq_wr_q + 1;
      end
      if (res_fire) reqq_rd_q <= reqq_rd_q + 1;
      p_q <= p_q + 32'(req_valid && req_ready) - 32'(res_fire && p_q != 0);
      h_q <= h_q + 32'(res_fire) - 32'(release_now && h_q != 0);
    end
  end

  a_segq_room :
  assert property (@(posedge clk_i) disable iff (chk_off) segq_wr_q - segq_rd_q <= SEGQ);
  // A beat of a huff = fixed segment (cut-through) holds no credit.
  a_cred_mode :
  assert property (@(posedge clk_i) disable iff (chk_off) to_valid && to_cred |-> out_buffered);
  a_credit_max :
  assert property (@(posedge clk_i) disable iff (chk_off) u_now <= 2);
  a_req_credit :
  assert property (@(posedge clk_i) disable iff (chk_off) req_valid |-> u_now < 2);
  a_res_of_request :
  assert property (@(posedge clk_i) disable iff (chk_off) res_valid |-> p_q != 0);
  a_res_order :
  assert property (@(posedge clk_i) disable iff (chk_off)
    res_valid && p_q != 0 && reqq_q[reqq_rd_q%REQQ] == HUFF_DYNAMIC |-> res_btype == BT_DYNAMIC);
  a_release_of_result :
  assert property (@(posedge clk_i) disable iff (chk_off) release_now |-> h_q != 0);
  a_res_taken :
  assert property (@(posedge clk_i) disable iff (chk_off) res_valid |-> res_ready);
  a_tbl_taken :
  assert property (@(posedge clk_i) disable iff (chk_off) tbl_valid |-> tbl_ready);
  a_hdr_taken :
  assert property (@(posedge clk_i) disable iff (chk_off) hdr_valid |-> hdr_ready);

  c_two_requests :
  cover property (@(posedge clk_i) disable iff (chk_off) p_q == 2);
  c_request_beside_result :
  cover property (@(posedge clk_i) disable iff (chk_off) p_q == 1 && h_q == 1);
endmodule : amp_tokbuf_htb_chk
