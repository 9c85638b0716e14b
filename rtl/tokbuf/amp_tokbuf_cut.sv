// amp_tokbuf_cut: block cutting of a token stream, N_TOK tokens per beat.
// S1: bytes covered per slot. S2: inclusive prefix and suffix sums of those bytes (parallel
// prefix). X: the block cut: a block closes before a token that would make it hold more than
// DEPTH tokens or cover more than 65535 bytes (size cut), and before a token that starts in
// another taper zone (counted back from the segment's end) than the block's tokens (zone cut).
// A beat has at most one size cut and one zone cut (zones are wider than a beat), so it leaves
// S2 in up to three parts; sob marks a part whose first token
// starts a block. H: the beat that leaves next; it waits for the next beat of its segment in X
// to learn whether its last token ends a block, except for the segment's final beat.
// Handshakes: in_valid/in_ready; h_valid_o/h_ready_i (H leaves when both are high). Every
// stage loads when empty or when its content moves on. Latency: a beat taken in cycle c can
// leave from H in cycle c + 4, once the next beat of the segment is in X.
module amp_tokbuf_cut
  import amp_pkg::*;
  import amp_tokbuf_pkg::*;
#(
  parameter  int unsigned N_TOK = SRV_CLANE_BYTES,
  parameter  int unsigned DEPTH = SRV_TOKBUF_DEPTH,
  localparam int unsigned CNT_W = $clog2(N_TOK + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // Input beats (from the input skid buffer; huff_i: the segment's huff mode)
  input  logic                    in_valid_i,
  output logic                    in_ready_o,
  input  token_t      [N_TOK-1:0] in_tok_i,
  input  logic        [CNT_W-1:0] in_count_i,
  input  logic                    in_last_i,
  input  logic        [      1:0] in_huff_i,
  // The segment's first taper threshold (amp_tokbuf_taper), held for the whole segment
  input  taper_init_t             in_zinit_i,
  // Output beats with block ends (from H)
  output logic                    h_valid_o,
  input  logic                    h_ready_i,
  output token_t      [N_TOK-1:0] h_tok_o,
  output logic        [CNT_W-1:0] h_count_o,
  output logic                    h_eob_o,
  output logic                    h_last_o,
  output logic        [      1:0] h_huff_o
);
  localparam int unsigned LN = $clog2(N_TOK);  // prefix levels
  localparam int unsigned SB_W = 9;  // bytes of one token, 1 .. 258
  localparam int unsigned SUM_W = 12;  // bytes of one beat, at most 8 * 258
  localparam int unsigned REM_W = 16;  // bytes a block may still take, 0 .. 65535
  localparam int unsigned RT_W = $clog2(DEPTH + 1);  // tokens a block may still take
  localparam int unsigned K_W = (LN > 0) ? LN : 1;
  localparam logic [REM_W-1:0] REM_INIT = REM_W'(STORED_MAX);
  localparam logic [RT_W-1:0] RT_INIT = RT_W'(DEPTH);
  localparam int unsigned BEAT_MAX = N_TOK * (MIN_MATCH + 255);  // bytes of one beat

  // ---------------------------------------------------------------------------------------------
  // S1: bytes per slot
  // ---------------------------------------------------------------------------------------------
  logic s1_valid_q;
  token_t [N_TOK-1:0] s1_tok_q;
  logic [CNT_W-1:0] s1_count_q;
  logic s1_last_q;
  logic [1:0] s1_huff_q;
  taper_init_t s1_zinit_q;
  logic [N_TOK-1:0][SB_W-1:0] s1_bytes_q;
  logic [N_TOK-1:0][SB_W-1:0] in_bytes;
  logic s1_en;

  // S2: sums
  logic s2_valid_q;
  token_t [N_TOK-1:0] s2_tok_q;
  logic [CNT_W-1:0] s2_count_q;
  logic s2_last_q;
  logic [1:0] s2_huff_q;
  taper_init_t s2_zinit_q;
  logic [N_TOK-1:0][SUM_W-1:0] s2_pre_q;  // bytes of slots 0 .. i
  logic [N_TOK-1:0][SUM_W-1:0] s2_suf_q;  // bytes of slots i .. N_TOK-1
  logic [N_TOK-1:0][SUM_W-1:0] pre_d;
  logic [N_TOK-1:0][SUM_W-1:0] suf_d;
  logic s2_en;
  logic s2_done;

  // Block state and split
  logic [REM_W-1:0] rem_bytes_q;
  logic [RT_W-1:0] rem_tok_q;
  logic part_q;  // a later part of a split beat is next
  logic [K_W-1:0] ps_q;  // its first slot
  logic [CNT_W-1:0] pe_q;  // the slot after its last
  logic more_q;  // another part follows it, from slot pe_q
  logic [N_TOK-1:0] cut;
  logic has_cut;
  logic [K_W-1:0] cut_k;
  logic split;  // the beat's first part ends before its count
  logic state_upd;
  logic [REM_W-1:0] rem_bytes_d;
  logic [RT_W-1:0] rem_tok_d;
  // Taper zone state: the zone of the next beat's start and the signed distance to the next
  // zone's first byte
  logic zpend_q;  // the next beat starts a segment: use its s2_zinit
  logic zhas_q;  // a zone boundary lies ahead (zone above 0)
  logic [TAPER_ZW-1:0] zone_q;
  logic [TAPER_DW-1:0] zdist_q;
  logic z_has;  // the same for the beat in S2 (segment start or state)
  logic [TAPER_ZW-1:0] z_zone;
  logic [TAPER_DW-1:0] z_dist;
  logic [TAPER_DW-1:0] z_width;  // width of the zone after the boundary
  logic [N_TOK-1:0] zcross;  // slot starts in the next zone
  logic z_hit;  // some slot of the beat does
  logic [K_W-1:0] z_k;  // the first such slot
  logic z_cut;  // a zone cut at z_k (the block holds a token there)
  logic blk_empty;  // the open block holds no token
  logic cut_a;  // first cut of the beat, at slot cut_a_k
  logic [K_W-1:0] cut_a_k;
  logic cut_b;  // second cut (a zone cut after a size cut)
  logic last_cut;  // any cut; the last at slot last_k
  logic [K_W-1:0] last_k;
  logic zhas_d;
  logic [TAPER_ZW-1:0] zone_d;
  logic [TAPER_DW-1:0] zdist_d;

  // X: beat after the cut
  logic x_valid_q;
  token_t [N_TOK-1:0] x_tok_q;
  logic [CNT_W-1:0] x_count_q;
  logic x_last_q;
  logic x_sob_q;
  logic [1:0] x_huff_q;
  logic x_load;
  logic x_valid_d;
  token_t [N_TOK-1:0] x_tok_d;
  logic [CNT_W-1:0] x_count_d;
  logic x_last_d;
  logic x_sob_d;
  logic x_en;
  logic x_take;

  // H: look-ahead register
  logic h_valid_q;
  token_t [N_TOK-1:0] h_tok_q;
  logic [CNT_W-1:0] h_count_q;
  logic h_last_q;
  logic [1:0] h_huff_q;
  logic h_rel;
  logic merge;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if ((N_TOK != 4) && (N_TOK != 8)) begin : g_check_ntok
    $error("amp_tokbuf_cut: N_TOK must be 4 or 8");
  end
  if ((DEPTH < 256) || (DEPTH > 32768) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_check_depth
    $error("amp_tokbuf_cut: DEPTH must be a power of two, 256 .. 32768");
  end
  // One zone boundary per beat: zones wider than a beat's bytes.
  if (taper_min_width() <= BEAT_MAX) begin : g_check_taper
    $error("amp_tokbuf_cut: taper zones must be wider than N_TOK * 258 bytes");
  end

  // ---------------------------------------------------------------------------------------------
  // S1
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < N_TOK; i++) begin
      if (CNT_W'(i) >= in_count_i) begin
        in_bytes[i] = '0;
      end else if (in_tok_i[i].is_match) begin
        in_bytes[i] = SB_W'(in_tok_i[i].lit_or_len) + SB_W'(MIN_MATCH);
      end else begin
        in_bytes[i] = SB_W'(1);
      end
    end
  end

  assign s1_en = !s1_valid_q || s2_en;
  assign in_ready_o = s1_en;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_en) begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_en && in_valid_i) begin
      s1_tok_q   <= in_tok_i;
      s1_count_q <= in_count_i;
      s1_last_q  <= in_last_i;
      s1_huff_q  <= in_huff_i;
      s1_zinit_q <= in_zinit_i;
      s1_bytes_q <= in_bytes;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S2: parallel prefix (Kogge-Stone) from both ends, LN levels of SUM_W-bit adds
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic [N_TOK-1:0][SUM_W-1:0] pa;
    logic [N_TOK-1:0][SUM_W-1:0] pb;
    logic [N_TOK-1:0][SUM_W-1:0] sa;
    logic [N_TOK-1:0][SUM_W-1:0] sb;
    for (int unsigned i = 0; i < N_TOK; i++) begin
      pa[i] = SUM_W'(s1_bytes_q[i]);
      sa[i] = SUM_W'(s1_bytes_q[i]);
    end
    for (int unsigned d = 0; d < LN; d++) begin
      for (int unsigned i = 0; i < N_TOK; i++) begin
        pb[i] = pa[i];
        sb[i] = sa[i];
        if (i >= (1 << d)) begin
          pb[i] = pa[i] + pa[i-(1<<d)];
        end
        if (i + (1 << d) < N_TOK) begin
          sb[i] = sa[i] + sa[i+(1<<d)];
        end
      end
      pa = pb;
      sa = sb;
    end
    pre_d = pa;
    suf_d = sa;
  end

  assign s2_en = !s2_valid_q || s2_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_en) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_en && s1_valid_q) begin
      s2_tok_q   <= s1_tok_q;
      s2_count_q <= s1_count_q;
      s2_last_q  <= s1_last_q;
      s2_huff_q  <= s1_huff_q;
      s2_zinit_q <= s1_zinit_q;
      s2_pre_q   <= pre_d;
      s2_suf_q   <= suf_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Size cut: slot i < count starts a new block when its prefix exceeds the bytes the block may
  // still take, or when the block already holds DEPTH tokens before it (rem_tok <= i). Only a
  // beat's first part can have one: a block started inside the beat holds fewer than N_TOK
  // tokens of it.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < N_TOK; i++) begin
      cut[i] = (CNT_W'(i) < s2_count_q) &&
               ((REM_W'(s2_pre_q[i]) > rem_bytes_q) || (rem_tok_q <= RT_W'(i)));
    end
  end

  always_comb begin
    cut_k = '0;
    for (int i = N_TOK - 1; i >= 0; i--) begin
      if (cut[i]) begin
        cut_k = K_W'(i);
      end
    end
  end

  assign has_cut   = |cut;
  assign blk_empty = (rem_tok_q == RT_INIT);

  // ---------------------------------------------------------------------------------------------
  // Zone cut: the beat's zone state is the segment's first one (amp_tokbuf_taper) on its first
  // beat, else the registers. Slot i starts E[i] = P[i-1] bytes after the beat's start; it is in
  // the next zone when E[i] >= distance (a distance of 0 or less: every slot). Zones are wider
  // than a beat (elaboration check), so a beat passes at most one boundary; the next state is
  // the distance to the boundary after it (the width of the zone entered, a mux of three
  // constants by the zone number), both candidates formed from registers beside the compares.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (zpend_q) begin
      z_has  = s2_zinit_q.has;
      z_zone = s2_zinit_q.zone;
      z_dist = s2_zinit_q.offset;
    end else begin
      z_has  = zhas_q;
      z_zone = zone_q;
      z_dist = zdist_q;
    end
    z_width = taper_width(z_zone - TAPER_ZW'(1));
  end

  always_comb begin
    for (int unsigned i = 0; i < N_TOK; i++) begin
      logic [TAPER_DW-1:0] start;
      start = (i == 0) ? '0 : TAPER_DW'(s2_pre_q[(i>0)?(i-1) : 0]);
      zcross[i] = z_has && (CNT_W'(i) < s2_count_q) && ($signed(start) >= $signed(z_dist));
    end
  end

  always_comb begin
    z_k = '0;
    for (int i = N_TOK - 1; i >= 0; i--) begin
      if (zcross[i]) begin
        z_k = K_W'(i);
      end
    end
  end

  assign z_hit = |zcross;
  assign z_cut = z_hit && ((z_k != '0) || !blk_empty);

  // Cuts of the beat: a zone cut at or before the size cut replaces it (the block it starts
  // holds fewer than N_TOK tokens of the beat); a zone cut after it is a second cut.
  always_comb begin
    cut_b = 1'b0;
    if (z_cut && (!has_cut || (z_k <= cut_k))) begin
      cut_a   = 1'b1;
      cut_a_k = z_k;
    end else begin
      cut_a   = has_cut;
      cut_a_k = cut_k;
      cut_b   = has_cut && z_cut;
    end
    last_cut = cut_a;
    last_k   = cut_b ? z_k : cut_a_k;
  end

  assign split = (cut_a && (cut_a_k != '0)) || cut_b;

  // Next block state after the whole beat (updated with the beat's first part).
  always_comb begin
    if (s2_last_q) begin
      rem_bytes_d = REM_INIT;
      rem_tok_d   = RT_INIT;
    end else if (last_cut) begin
      rem_bytes_d = ~REM_W'(s2_suf_q[last_k]);
      rem_tok_d   = RT_INIT - RT_W'(s2_count_q - CNT_W'(last_k));
    end else begin
      rem_bytes_d = rem_bytes_q - REM_W'(s2_pre_q[N_TOK-1]);
      rem_tok_d   = rem_tok_q - RT_W'(s2_count_q);
    end
  end

  always_comb begin
    if (z_hit) begin
      zhas_d  = (z_zone > TAPER_ZW'(1));
      zone_d  = z_zone - TAPER_ZW'(1);
      zdist_d = z_dist + z_width - TAPER_DW'(s2_pre_q[N_TOK-1]);
    end else begin
      zhas_d  = z_has;
      zone_d  = z_zone;
      zdist_d = z_dist - TAPER_DW'(s2_pre_q[N_TOK-1]);
    end
  end

  // X contents: the whole beat, its first part, or a later part moved down to slot 0.
  always_comb begin
    x_tok_d   = s2_tok_q;
    x_count_d = s2_count_q;
    x_last_d  = s2_last_q;
    x_sob_d   = cut_a && (cut_a_k == '0);
    x_valid_d = (s2_count_q != '0) || s2_last_q;
    if (part_q) begin
      for (int unsigned j = 0; j < N_TOK; j++) begin
        x_tok_d[j] = '0;
        if (j + 32'(ps_q) < N_TOK) begin
          x_tok_d[j] = s2_tok_q[j+32'(ps_q)];
        end
      end
      x_count_d = pe_q - CNT_W'(ps_q);
      x_last_d  = s2_last_q && !more_q;
      x_sob_d   = 1'b1;
      x_valid_d = 1'b1;
    end else if (split) begin
      x_count_d = (cut_a && (cut_a_k != '0)) ? CNT_W'(cut_a_k) : CNT_W'(z_k);
      x_last_d  = 1'b0;
    end
  end

  assign x_load = s2_valid_q && x_en;
  assign s2_done = x_load && (part_q ? !more_q : !split);
  assign state_upd = x_load && !part_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rem_bytes_q <= REM_INIT;
      rem_tok_q   <= RT_INIT;
      part_q      <= 1'b0;
      more_q      <= 1'b0;
      zpend_q     <= 1'b1;
      zhas_q      <= 1'b0;
    end else begin
      if (state_upd) begin
        rem_bytes_q <= rem_bytes_d;
        rem_tok_q   <= rem_tok_d;
        zpend_q     <= s2_last_q;
        zhas_q      <= zhas_d;
      end
      if (x_load) begin
        if (part_q) begin
          part_q <= more_q;
          more_q <= 1'b0;
        end else begin
          part_q <= split;
          // Two split points: a size cut inside the beat followed by a zone cut.
          more_q <= cut_a && (cut_a_k != '0) && cut_b;
        end
      end
    end
  end

  // Parts after the first: from the first split point to the second (or the count), then from
  // the second to the count.
  always_ff @(posedge clk_i) begin
    if (x_load) begin
      if (part_q) begin
        ps_q <= K_W'(pe_q);
        pe_q <= s2_count_q;
      end else if (cut_a && (cut_a_k != '0)) begin
        ps_q <= cut_a_k;
        pe_q <= cut_b ? CNT_W'(z_k) : s2_count_q;
      end else begin
        ps_q <= z_k;
        pe_q <= s2_count_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_upd) begin
      zone_q  <= zone_d;
      zdist_q <= zdist_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // X and H
  // ---------------------------------------------------------------------------------------------
  // H leaves alone when it is the segment's final beat; otherwise it waits for the next beat in
  // X. A final beat with no token in X is merged into H (H gets last and eob) and dropped.
  assign h_valid_o = h_valid_q && (h_last_q || x_valid_q);
  assign h_rel = h_valid_o && h_ready_i;
  assign merge = h_valid_q && !h_last_q && x_valid_q && x_last_q && (x_count_q == '0);
  assign x_take = x_valid_q && (!h_valid_q || h_rel);
  assign x_en = !x_valid_q || x_take;

  assign h_tok_o = h_tok_q;
  assign h_count_o = h_count_q;
  assign h_eob_o = h_last_q ? (h_count_q != '0) : (x_sob_q || merge);
  assign h_last_o = h_last_q || merge;
  assign h_huff_o = h_huff_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
      h_valid_q <= 1'b0;
    end else begin
      if (x_en) begin
        x_valid_q <= x_load && x_valid_d;
      end
      if (x_take && !merge) begin
        h_valid_q <= 1'b1;
      end else if (h_rel) begin
        h_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_load) begin
      x_tok_q   <= x_tok_d;
      x_count_q <= x_count_d;
      x_last_q  <= x_last_d;
      x_sob_q   <= x_sob_d;
      x_huff_q  <= s2_huff_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_take && !merge) begin
      h_tok_q   <= x_tok_q;
      h_count_q <= x_count_q;
      h_last_q  <= x_last_q;
      h_huff_q  <= x_huff_q;
    end
  end
endmodule : amp_tokbuf_cut
