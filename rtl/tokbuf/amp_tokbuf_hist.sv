// amp_tokbuf_hist: literal/length and distance histograms of the token buffer's buffered path,
// block requests and histogram reads of the table builder (amp_htb_if, modport tb).
// C1: per slot the symbols and covered bytes of each beat written into the token RAM. C2: per
// bin the number of the beat's slots with that symbol (same-bin hits merged into one
// increment), and the beat's byte sum. C3: every bin of the filling half's set adds its
// increment; on the block's close a request is queued. Two counter sets, one per ping-pong
// half; a set's first update after its release writes the increment alone (no clearing pass),
// the end-of-block count included. A half's set is held from the block's close to hist_done;
// held_o stops the fill from entering it.
// Handshakes: req valid/ready (two-entry queue; the head is presented only with req_credit_i,
// which stays high until the request is taken); hist_rd_en returns 8 counters the next cycle,
// from the set of the oldest taken request without hist_done. Latency: a block's request is
// valid 3 cycles after its closing beat is written.
// Debug reads (amp_dbgrd_if, target HIST): counter i of the most recently closed block through
// the same row register, while dbg_ok_i and no taken request awaits its hist_done (the builder
// may read then); answered the next cycle; rsp_err otherwise or for i > 315.
module amp_tokbuf_hist
  import amp_pkg::*;
#(
  parameter  int unsigned N_TOK = SRV_CLANE_BYTES,
  localparam int unsigned CNT_W = $clog2(N_TOK + 1)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // Beats written into the token RAM (close: the beat closes its half)
  input  logic                         f_fire_i,
  input  token_t           [N_TOK-1:0] f_tok_i,
  input  logic             [CNT_W-1:0] f_count_i,
  input  logic                         f_close_i,
  input  logic                         f_last_i,
  input  logic                         f_half_i,
  input  logic             [      1:0] f_huff_i,
  // Half holds a histogram not yet released by hist_done
  output logic             [      1:0] held_o,
  // Table credit: the lane's encoder can take the next result at once
  input  logic                         req_credit_i,
  // Debug reads of the counters (served only while dbg_ok_i)
  input  logic                         dbg_ok_i,
         amp_dbgrd_if.unit             dbg,
  // Table builder: requests and histogram reads
         amp_htb_if.tb                 htb
);
  localparam int unsigned INC_W = $clog2(N_TOK + 1);  // merged increment of one bin
  localparam int unsigned BSUM_W = 12;  // bytes of one beat, at most 8 * 258
  localparam int unsigned ROWS = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N;  // read rows: 40
  localparam int unsigned ALL_BINS = ROWS * HIST_RD_N;  // 320: 286 + 30 + 4 always zero
  localparam int unsigned ROW_W = HTB_IDX_W - $clog2(HIST_RD_N);
  localparam int unsigned EOB_SYM = 256;
  localparam int unsigned REQ_W = 1 + 1 + HTB_SRC_W + 2;  // half, first, bytes, huff

  // Parameter checks
  if ((N_TOK != 4) && (N_TOK != 8)) begin : g_check_ntok
    $error("amp_tokbuf_hist: N_TOK must be 4 or 8");
  end
  if ((HIST_RD_N != 8) || (HTB_SYMS != LITLEN_SYMS + DIST_SYMS)) begin : g_check_rd
    $error("amp_tokbuf_hist: histogram reads are rows of 8 counters of the 316 symbols");
  end

  // Input
  logic                                                blk_any_q;  // the open block has tokens
  logic                                                close_blk;  // a block with tokens closes
  logic [      N_TOK-1:0][            8:0]             in_ll;
  logic [      N_TOK-1:0][            4:0]             in_d;
  logic [      N_TOK-1:0][            8:0]             in_bytes;
  // C1
  logic                                                c1_valid_q;
  logic [      N_TOK-1:0]                              c1_sv_q;  // slot holds a token
  logic [      N_TOK-1:0]                              c1_ism_q;
  logic [      N_TOK-1:0][            8:0]             c1_ll_q;
  logic [      N_TOK-1:0][            4:0]             c1_d_q;
  logic [      N_TOK-1:0][            8:0]             c1_bytes_q;
  logic                                                c1_close_q;
  logic                                                c1_last_q;
  logic                                                c1_half_q;
  logic [            1:0]                              c1_huff_q;
  // C2
  logic                                                c2_valid_q;
  logic [LITLEN_SYMS-1:0][      INC_W-1:0]             c2_inc_ll_q;
  logic [  DIST_SYMS-1:0][      INC_W-1:0]             c2_inc_d_q;
  logic [     BSUM_W-1:0]                              c2_bytes_q;
  logic                                                c2_close_q;
  logic                                                c2_last_q;
  logic                                                c2_half_q;
  logic [            1:0]                              c2_huff_q;
  logic [LITLEN_SYMS-1:0][      INC_W-1:0]             inc_ll;
  logic [  DIST_SYMS-1:0][      INC_W-1:0]             inc_d;
  logic [     BSUM_W-1:0]                              beat_bytes;
  // C3: counter sets and block state
  logic [            1:0][LITLEN_SYMS-1:0][HIST_W-1:0] ll_cnt_q;
  logic [            1:0][  DIST_SYMS-1:0][HIST_W-1:0] d_cnt_q;
  logic [            1:0]                              fresh_q;
  logic [            1:0]                              held_q;
  logic [  HTB_SRC_W-1:0]                              blk_bytes_q;
  logic                                                blk_cont_q;  // C3 is inside a block
  logic                                                first_q;  // next block is a first
  logic [  HTB_SRC_W-1:0]                              blk_bytes_d;
  // Requests and reads
  logic [      REQ_W-1:0]                              rq_push_data;
  logic [      REQ_W-1:0]                              rq_pop_data;
  logic                                                rq_push_ready;
  logic [            1:0]                              rq_level;
  logic                                                rq_half;
  logic                                                req_fire;
  logic                                                rq_valid;
  logic                                                pd_valid;
  logic                                                pd_half;
  logic                                                pd_push_ready;
  logic [            1:0]                              pd_level;
  logic [   ALL_BINS-1:0][     HIST_W-1:0]             rd_bins;
  logic [      ROW_W-1:0]                              rd_row;
  logic [            2:0]                              unused_idx_lo;
  logic [  HIST_RD_N-1:0][     HIST_W-1:0]             rd_data_d;
  logic [  HIST_RD_N-1:0][     HIST_W-1:0]             rd_data_q;

  // ---------------------------------------------------------------------------------------------
  // Input: symbols per slot
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < N_TOK; i++) begin : g_sym
    amp_tokbuf_sym u_sym (
      .tok_i   (f_tok_i[i]),
      .ll_sym_o(in_ll[i]),
      .d_sym_o (in_d[i]),
      .bytes_o (in_bytes[i])
    );
  end

  // A zero-token beat occurs only as the single beat of a zero-byte segment: no block.
  assign close_blk = f_fire_i && f_close_i && (blk_any_q || (f_count_i != '0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blk_any_q <= 1'b0;
    end else if (f_fire_i) begin
      blk_any_q <= !f_close_i && (blk_any_q || (f_count_i != '0));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // C1
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= f_fire_i && (f_count_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_fire_i) begin
      for (int unsigned i = 0; i < N_TOK; i++) begin
        c1_sv_q[i]  <= (CNT_W'(i) < f_count_i);
        c1_ism_q[i] <= f_tok_i[i].is_match;
      end
      c1_ll_q    <= in_ll;
      c1_d_q     <= in_d;
      c1_bytes_q <= in_bytes;
      c1_close_q <= close_blk;
      c1_last_q  <= f_last_i;
      c1_half_q  <= f_half_i;
      c1_huff_q  <= f_huff_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // C2: merged increments (one-hot decode per slot, population count per bin) and byte sum
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < LITLEN_SYMS; b++) begin
      inc_ll[b] = '0;
      for (int unsigned i = 0; i < N_TOK; i++) begin
        inc_ll[b] = inc_ll[b] + INC_W'(c1_sv_q[i] && (c1_ll_q[i] == 9'(b)));
      end
    end
    for (int unsigned b = 0; b < DIST_SYMS; b++) begin
      inc_d[b] = '0;
      for (int unsigned i = 0; i < N_TOK; i++) begin
        inc_d[b] = inc_d[b] + INC_W'(c1_sv_q[i] && c1_ism_q[i] && (c1_d_q[i] == 5'(b)));
      end
    end
  end

  always_comb begin
    beat_bytes = '0;
    for (int unsigned i = 0; i < N_TOK; i++) begin
      beat_bytes = beat_bytes + (c1_sv_q[i] ? BSUM_W'(c1_bytes_q[i]) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_inc_ll_q <= inc_ll;
      c2_inc_d_q  <= inc_d;
      c2_bytes_q  <= beat_bytes;
      c2_close_q  <= c1_close_q;
      c2_last_q   <= c1_last_q;
      c2_half_q   <= c1_half_q;
      c2_huff_q   <= c1_huff_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // C3: counters of the filling half. A fresh set takes the increment alone; bin 256 also
  // takes the block's one end-of-block.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      if (c2_valid_q && (c2_half_q == h[0])) begin
        for (int unsigned b = 0; b < LITLEN_SYMS; b++) begin
          ll_cnt_q[h][b] <= (fresh_q[h] ? HIST_W'(b == EOB_SYM) : ll_cnt_q[h][b]) +
                            HIST_W'(c2_inc_ll_q[b]);
        end
        for (int unsigned b = 0; b < DIST_SYMS; b++) begin
          d_cnt_q[h][b] <= (fresh_q[h] ? '0 : d_cnt_q[h][b]) + HIST_W'(c2_inc_d_q[b]);
        end
      end
    end
  end

  // Hold and release. A half is held from its block's close at the fill (so the fill cannot
  // come back into it) until hist_done; it is released while no update for it is in flight,
  // since the fill has not entered it since the close.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q <= 2'b11;
      held_q  <= 2'b00;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (htb.hist_done && pd_valid && (pd_half == h[0])) begin
          fresh_q[h] <= 1'b1;
          held_q[h]  <= 1'b0;
        end else begin
          if (c2_valid_q && (c2_half_q == h[0])) begin
            fresh_q[h] <= 1'b0;
          end
          if (close_blk && (f_half_i == h[0])) begin
            held_q[h] <= 1'b1;
          end
        end
      end
    end
  end

  assign held_o = held_q;

  // Block byte count and first-block flag
  assign blk_bytes_d = (blk_cont_q ? blk_bytes_q : '0) + HTB_SRC_W'(c2_bytes_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blk_cont_q <= 1'b0;
      first_q    <= 1'b1;
    end else if (c2_valid_q) begin
      blk_cont_q <= !c2_close_q;
      if (c2_close_q) begin
        first_q <= c2_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      blk_bytes_q <= blk_bytes_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Requests: closed blocks wait in rq, taken requests in pd until hist_done. At most two blocks
  // are closed and not released (one per half), so neither queue is ever pushed while full.
  // ---------------------------------------------------------------------------------------------
  assign rq_push_data = {c2_half_q, first_q, blk_bytes_d, c2_huff_q};

  amp_fifo_sync #(
    .WIDTH(REQ_W),
    .DEPTH(2)
  ) u_rq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(c2_valid_q && c2_close_q),
    .push_ready_o(rq_push_ready),
    .push_data_i (rq_push_data),
    .pop_valid_o (rq_valid),
    .pop_ready_i (htb.req_ready && req_credit_i),
    .pop_data_o  (rq_pop_data),
    .level_o     (rq_level)
  );

  assign htb.req_valid = rq_valid && req_credit_i;

  assign {rq_half, htb.req_first, htb.req_src_bytes, htb.req_huff} = rq_pop_data;
  assign req_fire = htb.req_valid && htb.req_ready;

  amp_fifo_sync #(
    .WIDTH(1),
    .DEPTH(2)
  ) u_pd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(req_fire),
    .push_ready_o(pd_push_ready),
    .push_data_i (rq_half),
    .pop_valid_o (pd_valid),
    .pop_ready_i (htb.hist_done),
    .pop_data_o  (pd_half),
    .level_o     (pd_level)
  );

  // ---------------------------------------------------------------------------------------------
  // Debug reads: the most recently closed block's set (a set keeps its counts after hist_done
  // until the next block that fills its half makes its first update, and that block closes
  // after the other half's, so the last closed set is always intact).
  // ---------------------------------------------------------------------------------------------
  logic       closed_q;  // a block has closed since reset
  logic       closed_half_q;  // half of the most recently closed block
  logic       dbg_fire;
  logic       dbg_serve;
  logic       rd_half;
  logic       rsp_valid_q;
  logic       rsp_err_q;
  logic       rsp_zero_q;
  logic [2:0] rsp_col_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      closed_q      <= 1'b0;
      closed_half_q <= 1'b0;
    end else if (c2_valid_q && c2_close_q) begin
      closed_q      <= 1'b1;
      closed_half_q <= c2_half_q;
    end
  end

  assign dbg.req_ready = 1'b1;
  assign dbg_fire = dbg.req_valid;
  assign dbg_serve = dbg_fire && dbg_ok_i && !pd_valid && (dbg.req_addr < DBG_ADDR_W'(HTB_SYMS));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= dbg_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_fire) begin
      rsp_err_q  <= !dbg_serve;
      rsp_zero_q <= !closed_q;
      rsp_col_q  <= dbg.req_addr[2:0];
    end
  end

  assign dbg.rsp_valid = rsp_valid_q;
  assign dbg.rsp_err = rsp_err_q;
  assign dbg.rsp_data = (rsp_err_q || rsp_zero_q) ? '0 : DBG_DATA_W'(rd_data_q[rsp_col_q]);

  // ---------------------------------------------------------------------------------------------
  // Histogram read: a row of 8 counters of the set of the oldest taken request, or of the last
  // closed block for a debug read (never both: a debug read is served only without a request)
  // ---------------------------------------------------------------------------------------------
  assign rd_half = dbg_serve ? closed_half_q : pd_half;

  always_comb begin
    rd_bins = '0;
    for (int unsigned b = 0; b < LITLEN_SYMS; b++) begin
      rd_bins[b] = ll_cnt_q[rd_half][b];
    end
    for (int unsigned b = 0; b < DIST_SYMS; b++) begin
      rd_bins[LITLEN_SYMS+b] = d_cnt_q[rd_half][b];
    end
  end

  // Reads are whole rows: hist_rd_idx is a multiple of 8 by the interface contract.
  assign rd_row = dbg_serve ? dbg.req_addr[HTB_IDX_W-1-:ROW_W] :
      htb.hist_rd_idx[HTB_IDX_W-1-:ROW_W];
  assign unused_idx_lo = htb.hist_rd_idx[2:0];

  always_comb begin
    rd_data_d = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (rd_row == ROW_W'(r)) begin
        rd_data_d = rd_bins[r*HIST_RD_N+:HIST_RD_N];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (htb.hist_rd_en || dbg_serve) begin
      rd_data_q <= rd_data_d;
    end
  end

  assign htb.hist_rd_data = rd_data_q;
endmodule : amp_tokbuf_hist
