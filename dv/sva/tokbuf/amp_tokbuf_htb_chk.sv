// amp_tokbuf_htb_chk: checker of a token buffer's table-builder port (amp_htb_if, modport tb),
// bound into every amp_tokbuf (passive). Written from the amp_htb_if contract and the token
// buffer page. Request: held with a stable payload until taken, req_huff HUFF_DYNAMIC or
// HUFF_AUTO, req_src_bytes 1 .. 65535. Reads and hist_done only while a taken request waits for
// its hist_done, at most two such requests (one per ping-pong half), reads at multiples of
// HIST_RD_N. Read data in the next cycle: indices from HTB_SYMS up read zero, the end-of-block
// counter is at least 1, a counter read twice for one request reads the same. When every index
// of a request was read before its hist_done: length symbols and distance symbols add up to the
// same count, the block holds at most DEPTH tokens, and its source bytes lie between the
// tokens' least (3 per match) and largest (258 per match) byte counts.
// Covers: two requests waiting, a request whose histogram was read in full.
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
  input logic                             hist_done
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
endmodule : amp_tokbuf_htb_chk
