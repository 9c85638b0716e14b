// amp_tokbuf: token buffer of one compression lane, N_TOK tokens per cycle in and out.
// Cuts the segment's tokens into blocks (at most DEPTH tokens and 65535 source bytes each, cut
// greedily before the token that would not fit) and sets eob on the beat that ends a block,
// splitting a beat at a block boundary. huff = fixed: the beats pass through (cut-through).
// Other modes: each block is written into one half of a ping-pong token RAM (one amp_ram_1r1w of
// 2 * DEPTH / N_TOK rows of N_TOK tokens) and drained from there, one half filling while the
// other drains; its literal/length and distance histograms are counted beside the fill, and
// the block is requested from the table builder on htb (histogram reads until hist_done).
// Table credit: a block is requested only while fewer than two of this lane's requested blocks
// are unreleased (a block is released by the first tok_out handshake after its eob beat's; the
// encoder takes that beat only after the block has given back its table half and type entry),
// so the encoder always has room for the results and the builder is never stalled by this lane.
// Debug reads (dbg_hist): the last closed block's counters, while the lane's encoder is stopped.
// Handshakes: valid/ready on seg, tok_in, tok_out and htb requests; a segment's tokens are
// taken only after its command; a segment's beats leave only after every beat of the previous
// segment.
// Latency (cut-through): a beat taken in cycle c leaves in cycle c + 5, or four cycles after the
// next beat of its segment is taken, whichever is later.
module amp_tokbuf
  import amp_pkg::*;
  import amp_tokbuf_pkg::*;
#(
  parameter int unsigned N_TOK = SRV_CLANE_BYTES,  // tokens per beat (CLANE_BYTES)
  parameter int unsigned DEPTH = SRV_TOKBUF_DEPTH  // tokens per ping-pong half (TOKBUF_DEPTH)
) (
  input logic    clk_i,
  input logic    rst_ni,
  // Segment command from the segment scheduler (huff is used)
  amp_seg_if.dst seg,
  // Tokens from the match selector
  amp_tok_if.dst tok_in,
  // Tokens with block ends to the encoder
  amp_tok_if.src tok_out,
  // Block requests and histogram reads of the table builder
  amp_htb_if.tb  htb,
  // The same lane port, observed (not used: the table credit is counted at tok_out)
  amp_htb_if.mon htb_res,
  // The lane encoder's halt port, observed: debug reads only while it is stopped
  amp_halt_if.mon halt_mon,
  // Debug reads of the histogram counters (target HIST)
  amp_dbgrd_if.unit dbg_hist
);
  localparam int unsigned CNT_W = $clog2(N_TOK + 1);
  localparam int unsigned ROWS = DEPTH / N_TOK;
  localparam int unsigned RAM_AW = $clog2(ROWS) + 1;
  localparam int unsigned IN_W = N_TOK * TOKEN_W + CNT_W + 1;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if ((N_TOK != 4) && (N_TOK != 8)) begin : g_check_ntok
    $error("amp_tokbuf: N_TOK must be 4 or 8");
  end
  if ((DEPTH < 256) || (DEPTH > 32768) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_check_depth
    $error("amp_tokbuf: DEPTH must be a power of two, 256 .. 32768");
  end

  // Segment command and input
  logic                     seg_open_q;  // a segment is open at the input
  logic                     seg_load;  // the segment command is taken
  logic                     zinit_ready;  // its first taper threshold is known
  taper_init_t              zinit;
  logic        [       1:0] seg_huff_q;  // its huff mode (fixed: cut-through)
  logic                     in_valid;
  logic                     in_ready;
  logic        [  IN_W-1:0] in_data;
  token_t      [ N_TOK-1:0] in_tok;
  logic        [ CNT_W-1:0] in_count;
  logic                     in_last;
  logic                     cut_ready;
  logic                     in_fire;
  // Look-ahead register
  logic                     h_valid;
  logic                     h_ready;
  token_t      [ N_TOK-1:0] h_tok;
  logic        [ CNT_W-1:0] h_count;
  logic                     h_eob;
  logic                     h_last;
  logic                     h_buf;
  logic        [       1:0] h_huff;
  // Ping-pong path
  logic                     f_ready;
  logic                     f_fire;
  logic                     f_close;
  logic                     f_half;
  logic        [       1:0] hist_held;
  logic                     ram_we;
  logic        [RAM_AW-1:0] ram_waddr;
  token_t      [ N_TOK-1:0] ram_wdata;
  logic                     ram_re;
  logic        [RAM_AW-1:0] ram_raddr;
  token_t      [ N_TOK-1:0] ram_rdata;
  logic                     dq_valid;
  token_t      [ N_TOK-1:0] dq_tok;
  logic        [ CNT_W-1:0] dq_count;
  logic                     dq_eob;
  logic                     dq_last;
  logic                     pp_idle;
  logic                     ct_valid;
  seg_cmd_t                 seg_cmd;
  logic                     in_eob;
  // Table credit
  localparam int unsigned TBL_CREDITS = 2;  // table halves of the encoder
  logic       out_fire;
  logic       req_fire;
  logic       rel_pend_q;  // a requested block's eob beat has been taken
  logic       rel;  // that block is released
  logic [1:0] blk_unrel_q;  // requested blocks not yet released, 0 .. 2
  logic       req_credit;

  // ---------------------------------------------------------------------------------------------
  // Segment command: opens a segment at the input; the input beat with last closes it.
  // ---------------------------------------------------------------------------------------------
  assign seg_cmd   = seg.cmd;
  assign seg.ready = !seg_open_q;
  assign seg_load  = seg.valid && !seg_open_q;
  assign in_fire   = in_valid && in_ready;
  // The segment's first taper threshold is ready a few cycles after its command, long before
  // its first token (the lane reads and searches first); the input waits for it.
  assign in_ready  = seg_open_q && cut_ready && zinit_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_open_q <= 1'b0;
    end else if (seg_load) begin
      seg_open_q <= 1'b1;
    end else if (in_fire && in_last) begin
      seg_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_load) begin
      seg_huff_q <= seg_cmd.huff;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Block-close taper: the segment's first threshold, from its length
  // ---------------------------------------------------------------------------------------------
  amp_tokbuf_taper u_taper (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .load_i (seg_load),
    .len_i  (seg_cmd.seg_len),
    .ready_o(zinit_ready),
    .init_o (zinit)
  );

  // ---------------------------------------------------------------------------------------------
  // Input skid buffer (registered ready towards the match selector)
  // ---------------------------------------------------------------------------------------------
  amp_skid_buffer #(
    .WIDTH(IN_W)
  ) u_in_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (tok_in.valid),
    .in_ready_o (tok_in.ready),
    .in_data_i  ({tok_in.last, tok_in.count, tok_in.tok}),
    .out_valid_o(in_valid),
    .out_ready_i(in_ready),
    .out_data_o (in_data)
  );

  assign {in_last, in_count, in_tok} = in_data;
  // The match selector never sets eob; block ends are decided here.
  assign in_eob = tok_in.eob;

  // ---------------------------------------------------------------------------------------------
  // Block cut and look-ahead
  // ---------------------------------------------------------------------------------------------
  amp_tokbuf_cut #(
    .N_TOK(N_TOK),
    .DEPTH(DEPTH)
  ) u_cut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid && seg_open_q && zinit_ready),
    .in_ready_o(cut_ready),
    .in_tok_i  (in_tok),
    .in_count_i(in_count),
    .in_last_i (in_last),
    .in_huff_i (seg_huff_q),
    .in_zinit_i(zinit),
    .h_valid_o (h_valid),
    .h_ready_i (h_ready),
    .h_tok_o   (h_tok),
    .h_count_o (h_count),
    .h_eob_o   (h_eob),
    .h_last_o  (h_last),
    .h_huff_o  (h_huff)
  );

  assign h_buf = (h_huff != HUFF_FIXED);

  // A cut-through beat leaves only when the buffered path holds nothing, so it never overtakes a
  // block of an earlier segment.
  assign ct_valid = h_valid && !h_buf && pp_idle;
  assign h_ready = h_buf ? f_ready : (tok_out.ready && pp_idle);

  // ---------------------------------------------------------------------------------------------
  // Ping-pong token RAMs
  // ---------------------------------------------------------------------------------------------
  amp_tokbuf_pp #(
    .N_TOK(N_TOK),
    .DEPTH(DEPTH)
  ) u_pp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .f_valid_i  (h_valid && h_buf),
    .f_ready_o  (f_ready),
    .f_tok_i    (h_tok),
    .f_count_i  (h_count),
    .f_eob_i    (h_eob),
    .f_last_i   (h_last),
    .hist_held_i(hist_held),
    .f_fire_o   (f_fire),
    .f_close_o  (f_close),
    .f_half_o   (f_half),
    .ram_we_o   (ram_we),
    .ram_waddr_o(ram_waddr),
    .ram_wdata_o(ram_wdata),
    .ram_re_o   (ram_re),
    .ram_raddr_o(ram_raddr),
    .ram_rdata_i(ram_rdata),
    .dq_valid_o (dq_valid),
    .dq_ready_i (tok_out.ready),
    .dq_tok_o   (dq_tok),
    .dq_count_o (dq_count),
    .dq_eob_o   (dq_eob),
    .dq_last_o  (dq_last),
    .idle_o     (pp_idle)
  );

  // One RAM of rows of N_TOK tokens (N_TOK x 24 bits: 192 on server, three full 64-bit
  // register-file columns), both halves.
  amp_ram_1r1w #(
    .DEPTH(2 * ROWS),
    .WIDTH(N_TOK * TOKEN_W)
  ) u_ram (
    .clk_i     (clk_i),
    .we_i      (ram_we),
    .waddr_i   (ram_waddr),
    .wdata_i   (ram_wdata),
    .re_i      (ram_re),
    .raddr_i   (ram_raddr),
    .rdata_o   (ram_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  // ---------------------------------------------------------------------------------------------
  // Histograms and table-builder requests of the buffered blocks
  // ---------------------------------------------------------------------------------------------
  amp_tokbuf_hist #(
    .N_TOK(N_TOK)
  ) u_hist (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .f_fire_i    (f_fire),
    .f_tok_i     (h_tok),
    .f_count_i   (h_count),
    .f_close_i   (f_close),
    .f_last_i    (h_last),
    .f_half_i    (f_half),
    .f_huff_i    (h_huff),
    .held_o      (hist_held),
    .req_credit_i(req_credit),
    .dbg_ok_i    (halt_mon.stopped),
    .dbg         (dbg_hist),
    .htb         (htb)
  );

  // ---------------------------------------------------------------------------------------------
  // Table credit (table builder page, "Table credit"). The builder delivers results in request
  // order over all lanes, so a result that this lane's encoder could not take at once would
  // stall every other lane. A requested block holds an encoder table half and a type-queue entry
  // from its res beat until the encoder has ended it; the encoder takes no token beat after a
  // beat with eob until that block has given both back, so the first tok_out handshake after
  // the handshake of a requested block's eob beat releases it. With at most two blocks between
  // request and release, a result always finds a free half and a free type entry.
  // Every buffered block with a request has exactly one eob beat, and it leaves on the drain
  // path; cut-through beats only release.
  // ---------------------------------------------------------------------------------------------
  assign out_fire = tok_out.valid && tok_out.ready;
  assign req_fire = htb.req_valid && htb.req_ready;
  assign rel = out_fire && rel_pend_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rel_pend_q <= 1'b0;
    end else if (out_fire) begin
      rel_pend_q <= dq_valid && dq_eob;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blk_unrel_q <= '0;
    end else begin
      blk_unrel_q <= blk_unrel_q + 2'(req_fire) - 2'(rel);
    end
  end

  // Once presented, the request stays presented: blk_unrel_q only falls until it is taken.
  assign req_credit = (32'(blk_unrel_q) < TBL_CREDITS);

  // ---------------------------------------------------------------------------------------------
  // Output: the drain queue or the cut-through beat (never both valid)
  // ---------------------------------------------------------------------------------------------
  assign tok_out.valid = dq_valid || ct_valid;
  assign tok_out.tok = dq_valid ? dq_tok : h_tok;
  assign tok_out.count = dq_valid ? dq_count : h_count;
  assign tok_out.eob = dq_valid ? dq_eob : h_eob;
  // Every block of the drain path requested a table; cut-through blocks (huff = fixed) did not.
  assign tok_out.cred = dq_valid;
  assign tok_out.last = dq_valid ? dq_last : h_last;
endmodule : amp_tokbuf
