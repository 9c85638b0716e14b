// amp_mlane_chain: chain precompute of the selector (stages PR, T0, T1, T2, T3).
// PR holds window y until window y+1's matches are in C2 (or y is the last window), so that the
// lazy rule of the last positions can be evaluated. T0: per position take (greedy: has a match;
// lazy: has a match and not "next position has a match with larger decision length lc"; level
// best: has a match and (lc >= good or not "position +1 or +2 has a match with larger lc")),
// advance,
// open (taken, LS = SB and R > SB: the length needs the history), the token word, the fields of
// an open match and the first part of its history read address, and the short-distance
// compare table of window y+1. T1/T2: for every start offset, from the last position down,
// the chain mask (token positions) and the exit (next start offset, or the open match's
// position); T1 resolves offsets W/2..W-1, T2 offsets 0..W/2-1. T3: per start offset the fields
// of the open match it exits with. Handshake: PR..T3 move on en_b (downstream ready or T3
// empty); fe_en_o is the enable of every stage before PR. Latency 5 cycles (PR to T3).
module amp_mlane_chain
  import amp_pkg::*;
#(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
  localparam int unsigned SB     = 2 * W,
  localparam int unsigned LAW    = (SB + W - 1) / W,
  localparam int unsigned RB     = W * (LAW + 1),
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HWI_W  = $clog2(HWORDS),
  localparam int unsigned HROWS  = HWORDS / 4,
  localparam int unsigned ROW_W  = $clog2(HROWS),
  localparam int unsigned REC_W  = RB * 8 + 9 + 3 + LW + 32 + HWI_W,
  localparam int unsigned EX_W   = W + 1 + (LW + 1) + 16 + 1 + 9 + 4 + 9 + 2 + 2 * ROW_W + LW,
  localparam int unsigned SREC_W = RB * 8 + 3 + LW + W + W * TOKEN_W + (W - 1) * W + W * EX_W
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    lazy_i,      // lazy evaluation (level default and best)
  input  logic                    best_i,      // level best: two-position lazy evaluation
  input  logic [       4:0]       good_i,      // level best: lazy test skipped from this lc
  // C2 stage register
  input  logic                    c2_valid_i,
  input  logic [ REC_W-1:0]       c2_rec_i,
  input  logic [     W-1:0]       c2_hm_i,
  input  logic [     W-1:0][ 4:0] c2_lc_i,
  input  logic [     W-1:0][ 4:0] c2_ls_i,
  input  logic [     W-1:0][15:0] c2_dist_i,
  output logic                    fe_en_o,     // front enable (stages up to C2)
  // Selector record (T3 stage register)
  output logic                    t3_valid_o,
  input  logic                    t3_ready_i,
  output logic [SREC_W-1:0]       t3_srec_o
);
  typedef struct packed {
    logic [RB-1:0][7:0] bytes;
    logic [8:0]         rem;
    logic               last;
    logic               prime_all;
    logic               has_start;
    logic [LW-1:0]      start_off;
    logic [31:0]        gpos;
    logic [HWI_W-1:0]   wy;
  } rec_t;

  // Exit of the chain from one start offset, with the open match it leaves (if any).
  typedef struct packed {
    logic [W-1:0]     mask;    // positions that emit a token
    logic             open;    // exits with an open match
    logic [LW:0]      off;     // else: start offset into the next window (may be >= W)
    logic [15:0]      d;       // open match: distance
    logic             dsmall;  // distance < W: compares from the record bytes
    logic [8:0]       lws;     // bytes of the match before the next window
    logic [3:0]       j0;      // first offset of the next window still to compare
    logic [8:0]       cap;     // offset in the next window where the length limit ends it
    logic [1:0]       abank;   // history read: bank of the first word
    logic [ROW_W-1:0] row0;    // history read: row of banks >= abank
    logic [ROW_W-1:0] row1;    // history read: row of banks < abank
    logic [LW-1:0]    o;       // history read: byte offset in the first word
  } ex_t;

  typedef struct packed {
    logic [RB-1:0][7:0]  bytes;
    logic                last;
    logic                prime_all;
    logic                has_start;
    logic [LW-1:0]       start_off;
    logic [W-1:0]        vpos;       // position below seg_end (exact in the last window)
    token_t [W-1:0]      tok;        // token of each position (literal or known-length match)
    logic [W-2:0][W-1:0] eqd;        // eqd[dd-1][j]: S[P'+j] == S[P'+j-dd], P' = next window
    ex_t [W-1:0]         ex;         // per start offset
  } srec_t;

  localparam int unsigned T_W = HWI_W + 2;  // signed word index before the wrap

  initial begin
    if ($bits(ex_t) != EX_W) $error("amp_mlane_chain: exit width mismatch");
    if ($bits(srec_t) != SREC_W) $error("amp_mlane_chain: selector record width mismatch");
  end

  // ---- PR ----
  logic                       pr_valid_q;
  logic  [REC_W-1:0]          pr_rec_q;
  logic  [    W-1:0]          pr_hm_q;
  logic  [    W-1:0][    4:0] pr_lc_q;
  logic  [    W-1:0][    4:0] pr_ls_q;
  logic  [    W-1:0][   15:0] pr_dist_q;
  rec_t                       pr_rec;
  logic                       pairable;
  logic                       pr_leave;
  logic                       pr_load;
  logic                       en_b;
  // ---- T0 ----
  logic                       t0_valid_q;
  srec_t                      t0_srec_q;
  logic  [    W-1:0]          t0_vpos_q;  // position below seg_end
  logic  [    W-1:0]          t0_open_q;
  logic  [    W-1:0][    4:0] t0_nxt_q;  // position after the token
  ex_t   [    W-1:0]          t0_oinfo_q;  // open-match fields per position (rows not yet)
  logic  [    W-1:0][T_W-1:0] t0_t_q;  // history word index of the read, before the wrap
  // ---- T1 ----
  logic                       t1_valid_q;
  srec_t                      t1_srec_q;
  logic  [    W-1:0]          t1_vpos_q;
  logic  [    W-1:0]          t1_open_q;
  logic  [    W-1:0][    4:0] t1_nxt_q;
  ex_t   [    W-1:0]          t1_oinfo_q;
  logic  [    W-1:0][  W-1:0] t1_cm_q;  // chain mask from each position (upper half valid)
  logic  [    W-1:0]          t1_co_q;  // chain exits open
  logic  [    W-1:0][   LW:0] t1_coff_q;  // chain exit offset
  logic  [    W-1:0][ LW-1:0] t1_cpos_q;  // chain exit open position
  // ---- T2 ----
  logic                       t2_valid_q;
  srec_t                      t2_srec_q;
  ex_t   [    W-1:0]          t2_oinfo_q;
  logic  [    W-1:0][  W-1:0] t2_cm_q;
  logic  [    W-1:0]          t2_co_q;
  logic  [    W-1:0][   LW:0] t2_coff_q;
  logic  [    W-1:0][ LW-1:0] t2_cpos_q;
  // ---- T3 ----
  logic                       t3_valid_q;
  srec_t                      t3_srec_q;

  assign pr_rec   = rec_t'(pr_rec_q);

  // -----------------------------------------------------------------------------------------
  // PR: pair window y with window y+1's position-0 match
  // -----------------------------------------------------------------------------------------
  assign en_b     = ~t3_valid_q | t3_ready_i;
  assign pairable = pr_valid_q & (c2_valid_i | pr_rec.last);
  assign pr_leave = en_b & pairable;
  assign pr_load  = c2_valid_i & (~pr_valid_q | pr_leave);
  assign fe_en_o  = ~c2_valid_i | pr_load;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pr_valid_q <= 1'b0;
    end else if (pr_load) begin
      pr_valid_q <= 1'b1;
    end else if (pr_leave) begin
      pr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pr_load) begin
      pr_rec_q  <= c2_rec_i;
      pr_hm_q   <= c2_hm_i;
      pr_lc_q   <= c2_lc_i;
      pr_ls_q   <= c2_ls_i;
      pr_dist_q <= c2_dist_i;
    end
  end

  // -----------------------------------------------------------------------------------------
  // T0: per position decisions, tokens, open-match fields, short-distance compare table
  // -----------------------------------------------------------------------------------------
  srec_t                  t0_srec;
  logic  [W-1:0]          vpos;
  logic  [W-1:0]          take;
  logic  [W-1:0]          open;
  logic  [W-1:0][    4:0] nxt;
  ex_t   [W-1:0]          oinfo;
  logic  [W-1:0][T_W-1:0] tidx;

  // Matches of this window and the next one's first two positions (none after the last window).
  logic  [W+1:0]          ahead_hm;
  logic  [W+1:0][    4:0] ahead_lc;

  always_comb begin
    for (int unsigned x = 0; x < W + 2; x++) begin
      if (x < W) begin
        ahead_hm[x] = pr_hm_q[x%W];
        ahead_lc[x] = pr_lc_q[x%W];
      end else begin
        ahead_hm[x] = c2_hm_i[(x-W)%W] & ~pr_rec.last;
        ahead_lc[x] = c2_lc_i[(x-W)%W];
      end
    end
  end

  always_comb begin
    for (int unsigned x = 0; x < W; x++) begin
      logic [8:0] rx;
      logic [8:0] rcap;
      logic       defer1;
      logic       defer2;
      rx = pr_rec.rem - 9'(x);
      vpos[x] = (pr_rec.rem > 9'(x));
      defer1 = ahead_hm[x+1] & (ahead_lc[x+1] > pr_lc_q[x]);
      defer2 = ahead_hm[x+2] & (ahead_lc[x+2] > pr_lc_q[x]);
      if (best_i) begin
        take[x] = vpos[x] & pr_hm_q[x] & ((pr_lc_q[x] >= good_i) | ~(defer1 | defer2));
      end else begin
        take[x] = vpos[x] & pr_hm_q[x] & ~(lazy_i & defer1);
      end
      open[x] = take[x] & (pr_ls_q[x] == 5'(SB)) & (rx > 9'(SB));
      nxt[x]  = 5'(x) + (take[x] ? pr_ls_q[x] : 5'd1);
      // Token of the position: a known-length match, or a literal.
      if (take[x] && !open[x]) begin
        t0_srec.tok[x].is_match   = 1'b1;
        t0_srec.tok[x].lit_or_len = 8'(pr_ls_q[x] - 5'd3);
        t0_srec.tok[x].dist_m1    = 15'(pr_dist_q[x] - 16'd1);
      end else begin
        t0_srec.tok[x].is_match   = 1'b0;
        t0_srec.tok[x].lit_or_len = pr_rec.bytes[x];
        t0_srec.tok[x].dist_m1    = '0;
      end
      // Fields of the match if it opens here; the next window is y+1.
      rcap = (rx > 9'd258) ? 9'd258 : rx;
      oinfo[x].mask = '0;
      oinfo[x].open = 1'b1;
      oinfo[x].off = '0;
      oinfo[x].d = pr_dist_q[x];
      oinfo[x].dsmall = (pr_dist_q[x] < 16'(W));
      oinfo[x].lws = 9'(W - x);
      oinfo[x].j0 = 4'(x + SB - W);
      oinfo[x].cap = rcap - 9'(W - x);
      oinfo[x].abank = '0;
      oinfo[x].row0 = '0;
      oinfo[x].row1 = '0;
      oinfo[x].o = LW'(16'd0 - pr_dist_q[x]);
      // History read at P_{y+1} - d: word y + 1 - ceil(d / W).
      // y + 1 - ceil(d / W) = y - floor(d / W) + (d is a multiple of W)
      tidx[x] = T_W'(pr_rec.wy) - T_W'(pr_dist_q[x] >> LW) + T_W'(pr_dist_q[x][LW-1:0] == '0);
    end
  end

  always_comb begin
    t0_srec.bytes     = pr_rec.bytes;
    t0_srec.last      = pr_rec.last;
    t0_srec.prime_all = pr_rec.prime_all;
    t0_srec.has_start = pr_rec.has_start;
    t0_srec.start_off = pr_rec.start_off;
    t0_srec.vpos      = vpos;
    t0_srec.ex        = '0;
    for (int unsigned dd = 1; dd < W; dd++) begin
      for (int unsigned j = 0; j < W; j++) begin
        t0_srec.eqd[dd-1][j] = (pr_rec.bytes[W+j] == pr_rec.bytes[W+j-dd]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t0_valid_q <= 1'b0;
    end else if (en_b) begin
      t0_valid_q <= pairable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_b) begin
      t0_srec_q  <= t0_srec;
      t0_vpos_q  <= vpos;
      t0_open_q  <= open;
      t0_nxt_q   <= nxt;
      t0_oinfo_q <= oinfo;
      t0_t_q     <= tidx;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Chain step: the chain from position x, given the chains from every later position
  // -----------------------------------------------------------------------------------------
  function automatic void chain_step(
      input logic [LW-1:0] x, input logic vp, input logic op, input logic [4:0] nx,
      input logic [W-1:0][W-1:0] cm, input logic [W-1:0] co, input logic [W-1:0][LW:0] coff,
      input logic [W-1:0][LW-1:0] cpos, output logic [W-1:0] m_o, output logic o_o,
      output logic [LW:0] off_o, output logic [LW-1:0] pos_o);
    m_o   = '0;
    o_o   = 1'b0;
    off_o = '0;
    pos_o = x;
    if (!vp) begin
      // Past seg_end: no token, nothing after.
    end else if (op) begin
      o_o = 1'b1;
    end else if (nx >= 5'(W)) begin
      m_o[x] = 1'b1;
      off_o  = (LW + 1)'(nx - 5'(W));
    end else begin
      m_o    = cm[nx[LW-1:0]];
      m_o[x] = 1'b1;
      o_o    = co[nx[LW-1:0]];
      off_o  = coff[nx[LW-1:0]];
      pos_o  = cpos[nx[LW-1:0]];
    end
  endfunction

  // T1: upper half of the start offsets; first history row of every open-match read.
  logic [W-1:0][ W-1:0] cm1;
  logic [W-1:0]         co1;
  logic [W-1:0][  LW:0] coff1;
  logic [W-1:0][LW-1:0] cpos1;
  ex_t  [W-1:0]         oinfo1;

  always_comb begin
    cm1   = '0;
    co1   = '0;
    coff1 = '0;
    cpos1 = '0;
    for (int x = int'(W) - 1; x >= int'(W / 2); x--) begin
      chain_step(LW'(x), t0_vpos_q[x], t0_open_q[x], t0_nxt_q[x], cm1, co1, coff1, cpos1, cm1[x],
                 co1[x], coff1[x], cpos1[x]);
    end
  end

  always_comb begin
    oinfo1 = t0_oinfo_q;
    for (int unsigned x = 0; x < W; x++) begin
      logic [HWI_W-1:0] aw;
      if (t0_t_q[x][T_W-1]) begin
        aw = HWI_W'(t0_t_q[x] + T_W'(HWORDS));
      end else if (t0_t_q[x] >= T_W'(HWORDS)) begin
        aw = HWI_W'(t0_t_q[x] - T_W'(HWORDS));
      end else begin
        aw = HWI_W'(t0_t_q[x]);
      end
      oinfo1[x].abank = aw[1:0];
      oinfo1[x].row0  = ROW_W'(aw >> 2);
      oinfo1[x].row1  = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else if (en_b) begin
      t1_valid_q <= t0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_b) begin
      t1_srec_q  <= t0_srec_q;
      t1_vpos_q  <= t0_vpos_q;
      t1_open_q  <= t0_open_q;
      t1_nxt_q   <= t0_nxt_q;
      t1_oinfo_q <= oinfo1;
      t1_cm_q    <= cm1;
      t1_co_q    <= co1;
      t1_coff_q  <= coff1;
      t1_cpos_q  <= cpos1;
    end
  end

  // T2: lower half of the start offsets.
  logic [W-1:0][ W-1:0] cm2;
  logic [W-1:0]         co2;
  logic [W-1:0][  LW:0] coff2;
  logic [W-1:0][LW-1:0] cpos2;

  always_comb begin
    cm2   = t1_cm_q;
    co2   = t1_co_q;
    coff2 = t1_coff_q;
    cpos2 = t1_cpos_q;
    for (int x = int'(W / 2) - 1; x >= 0; x--) begin
      chain_step(LW'(x), t1_vpos_q[x], t1_open_q[x], t1_nxt_q[x], cm2, co2, coff2, cpos2, cm2[x],
                 co2[x], coff2[x], cpos2[x]);
    end
  end

  // Second row of every open-match read (banks below abank read the next row).
  ex_t [W-1:0] oinfo2;

  always_comb begin
    oinfo2 = t1_oinfo_q;
    for (int unsigned x = 0; x < W; x++) begin
      oinfo2[x].row1 = (t1_oinfo_q[x].row0 == ROW_W'(HROWS - 1)) ? '0 : t1_oinfo_q[x].row0 + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else if (en_b) begin
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_b) begin
      t2_srec_q  <= t1_srec_q;
      t2_oinfo_q <= oinfo2;
      t2_cm_q    <= cm2;
      t2_co_q    <= co2;
      t2_coff_q  <= coff2;
      t2_cpos_q  <= cpos2;
    end
  end

  // T3: per start offset, the exit with the fields of its open match.
  srec_t t3_srec;

  always_comb begin
    t3_srec = t2_srec_q;
    for (int unsigned s = 0; s < W; s++) begin
      ex_t e;
      e             = t2_oinfo_q[t2_cpos_q[s]];
      e.mask        = t2_cm_q[s];
      e.open        = t2_co_q[s];
      e.off         = t2_coff_q[s];
      t3_srec.ex[s] = e;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
    end else if (en_b) begin
      t3_valid_q <= t2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_b) begin
      t3_srec_q <= t3_srec;
    end
  end

  assign t3_valid_o = t3_valid_q;
  assign t3_srec_o  = t3_srec_q;
endmodule : amp_mlane_chain
