// amp_mlane_cmp: candidate compare stages of the match-search lane (CS, C1, C2).
// CS: every served position takes its bank's bucket (B:1 multiplexer per position); others get
// no candidate. C1: per candidate (2 per position) usable = valid and position >= the lowest
// usable position, the SB = 2W byte equalities against the stored bytes, the distance.
// C2: per candidate the stored-byte length LS (leading equal bytes, limited to min(SB, R)) and
// L8 = min(LS, 8); the best candidate (larger decision length lc, slot 0 on a tie), has-a-match
// (lc >= 3), its lc, LS and distance (LS is the match length when LS < SB, or when R <= SB).
// lc is L8 at fast and default, LS at level best.
// Level best (four passes per window, one chain part each): slot 0 of part k >= 1 is usable only
// after a usable slot 1 of part k-1 with a smaller distance (the C1 register holds that pass);
// the pass's candidate stops at the nice length, and C2 merges it with the previous pass's
// candidate held in the C2 register. C2 offers a record (c2_valid_o) at its last pass only.
// evt_chain_o: usable candidates of the pass in C2 (level best, search windows).
// All registers load on en_i (front enable). Latency 3 cycles (plus 3 passes at level best).
module amp_mlane_cmp #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned B      = 16,
  parameter  int unsigned H      = 4096,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
  localparam int unsigned SB     = 2 * W,
  localparam int unsigned LAW    = (SB + W - 1) / W,
  localparam int unsigned RB     = W * (LAW + 1),
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HWI_W  = $clog2(HWORDS),
  localparam int unsigned REC_W  = RB * 8 + 9 + 3 + LW + 32 + HWI_W,
  localparam int unsigned BANK_W = $clog2(B),
  localparam int unsigned HASH_W = $clog2(H),
  localparam int unsigned LWIN   = $clog2(WIN),
  localparam int unsigned POS_W  = LWIN + 2,
  localparam bit          IMPL2  = (HASH_W >= 10),
  localparam int unsigned SD_W   = 8 * (IMPL2 ? SB - 1 : SB),
  localparam int unsigned BKT_W  = 2 * (1 + POS_W + SD_W)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         en_i,         // front enable
  input  logic                         best_i,       // level best: merge the four passes
  input  logic [      4:0]             nice_i,       // chain stop length (31: never)
  // RD stage register
  input  logic                         rd_valid_i,
  input  logic [REC_W-1:0]             rd_rec_i,
  input  logic [    W-1:0][BANK_W-1:0] rd_bank_i,
  input  logic [    W-1:0]             rd_served_i,
  input  logic [    B-1:0][   BKT_W:0] rd_bucket_i,  // {live, bucket}
  input  logic [      1:0]             rd_pass_i,    // chain part of the record
  // C2 stage register
  output logic                         c2_valid_o,   // a record's last pass is in C2
  output logic [REC_W-1:0]             c2_rec_o,
  output logic [    W-1:0]             c2_hm_o,      // has a match
  output logic [    W-1:0][       4:0] c2_lc_o,      // decision length of the match (3..SB)
  output logic [    W-1:0][       4:0] c2_ls_o,      // stored-byte length of the match (3..SB)
  output logic [    W-1:0][      15:0] c2_dist_o,    // distance of the match
  // Event
  output logic [      7:0]             evt_chain_o   // usable candidates of the pass in C2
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

  // Bucket layout as in amp_mlane_htab, with the live bit of its flops.
  typedef struct packed {
    logic             valid;
    logic [POS_W-1:0] pos;
    logic [SD_W-1:0]  data;
  } slot_t;

  typedef struct packed {
    logic  live;
    slot_t s1;
    slot_t s0;
  } rbucket_t;

  localparam logic [1:0] LAST_PASS = 2'd3;

  // CS stage
  logic                               cs_valid_q;
  logic     [REC_W-1:0]               cs_rec_q;
  rbucket_t [    W-1:0]               cs_cand_q;
  logic     [      1:0]               cs_pass_q;
  // C1 stage
  logic                               c1_valid_q;
  logic     [REC_W-1:0]               c1_rec_q;
  logic     [    W-1:0][ 1:0]         c1_use_q;
  logic     [    W-1:0][ 1:0][SB-1:0] c1_eq_q;
  logic     [    W-1:0][ 1:0][  15:0] c1_dist_q;
  logic     [      1:0]               c1_pass_q;
  // C2 stage
  logic                               c2_valid_q;
  logic                               c2_last_q;

  rbucket_t [    W-1:0]               cand;
  logic     [    W-1:0][ 1:0]         use_c;
  logic     [    W-1:0][ 1:0][SB-1:0] eq_c;
  logic     [    W-1:0][ 1:0][  15:0] dist_c;
  logic     [    W-1:0]               hm;
  logic     [    W-1:0][ 4:0]         lc;
  logic     [    W-1:0][ 4:0]         ls;
  logic     [    W-1:0][15:0]         best_dist;
  logic     [    W-1:0]               m_hm;
  logic     [    W-1:0][ 4:0]         m_lc;
  logic     [    W-1:0][ 4:0]         m_ls;
  logic     [    W-1:0][15:0]         m_dist;
  logic                               cs_first;
  logic                               c1_first;
  logic     [      4:0]               use_cnt;
  rec_t                               cs_rec;
  rec_t                               c1_rec;

  assign cs_rec = rec_t'(cs_rec_q);
  assign c1_rec = rec_t'(c1_rec_q);

  // -----------------------------------------------------------------------------------------
  // CS: bank bucket per served position
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      cand[i] = rd_served_i[i] ? rbucket_t'(rd_bucket_i[rd_bank_i[i]]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cs_valid_q <= 1'b0;
    end else if (en_i) begin
      cs_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      cs_rec_q  <= rd_rec_i;
      cs_cand_q <= cand;
      cs_pass_q <= rd_pass_i;
    end
  end

  // -----------------------------------------------------------------------------------------
  // C1: usable, byte equalities, distance
  // -----------------------------------------------------------------------------------------
  // Distance d = p - c modulo 2^POS_W. For a live bucket slot 0 is less than 3*WIN + 6*W old
  // (amp_mlane_htab), so d0 is exact, and slot 1 less than 3*WIN + 6*W older than slot 0, so
  // the gap is exact. A candidate is usable when 1 <= d <= WIN (it always comes from an
  // earlier window, so d >= 1). Slot 1 is older than slot 0: it is tested only when slot 0 is
  // within WIN and the gap is at most WIN, which makes d1 < 2*WIN and exact.
  function automatic logic in_win(logic [POS_W-1:0] d);
    return (d[POS_W-1:LWIN] == '0) || (d == POS_W'(WIN));
  endfunction

  // Level best, part k >= 1: slot 0 continues the chain from part k-1's slot 1 (the pass in
  // C1, one stage ahead). The two were neighbours when the newer was inserted, less than
  // 3*WIN + 6*W apart, so with the newer one usable the older one's modular distance is exact
  // below 4*WIN and otherwise not larger than the newer one's: "larger distance" keeps it exact.
  assign cs_first = ~best_i | (cs_pass_q == 2'd0);

  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      logic [POS_W-1:0] gp;
      logic [POS_W-1:0] d0;
      logic [POS_W-1:0] d1;
      logic [POS_W-1:0] gap;
      logic [SB-1:0][7:0] sd0;
      logic [SB-1:0][7:0] sd1;
      gp = {cs_rec.gpos[POS_W-1:LW], LW'(i)};
      d0 = gp - cs_cand_q[i].s0.pos;
      d1 = gp - cs_cand_q[i].s1.pos;
      gap = cs_cand_q[i].s0.pos - cs_cand_q[i].s1.pos;
      use_c[i][0] = cs_cand_q[i].live & cs_cand_q[i].s0.valid & in_win(d0) &
          (cs_first | (c1_use_q[i][1] & (32'(d0) > 32'(c1_dist_q[i][1]))));
      use_c[i][1] = use_c[i][0] & cs_cand_q[i].s1.valid & in_win(gap) & in_win(d1);
      dist_c[i][0] = 16'(d0);
      dist_c[i][1] = 16'(d1);
      // Stored bytes back at their offsets; byte 2 is not compared when it is implied.
      if (IMPL2) begin
        sd0 = (8 * SB)'({cs_cand_q[i].s0.data[SD_W-1:16], 8'h00, cs_cand_q[i].s0.data[15:0]});
        sd1 = (8 * SB)'({cs_cand_q[i].s1.data[SD_W-1:16], 8'h00, cs_cand_q[i].s1.data[15:0]});
      end else begin
        sd0 = (8 * SB)'(cs_cand_q[i].s0.data);
        sd1 = (8 * SB)'(cs_cand_q[i].s1.data);
      end
      for (int unsigned j = 0; j < SB; j++) begin
        eq_c[i][0][j] = (IMPL2 && (j == 2)) || (sd0[j] == cs_rec.bytes[i+j]);
        eq_c[i][1][j] = (IMPL2 && (j == 2)) || (sd1[j] == cs_rec.bytes[i+j]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else if (en_i) begin
      c1_valid_q <= cs_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      c1_rec_q  <= cs_rec_q;
      c1_use_q  <= use_c;
      c1_eq_q   <= eq_c;
      c1_dist_q <= dist_c;
      c1_pass_q <= cs_pass_q;
    end
  end

  // -----------------------------------------------------------------------------------------
  // C2: compare length, the pass's candidate, merge with the previous pass (level best)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      logic [   1:0][4:0] len;
      logic [   1:0][4:0] dlen;
      logic [SB-1:0]      lim;
      logic               pick1;
      // Byte j may count only when j < R = rem - i (bytes left from the position).
      for (int unsigned j = 0; j < SB; j++) begin
        lim[j] = (c1_rec.rem > 9'(i + j));
      end
      // LS = offset of the first byte that fails (or SB): one-hot of the first failure, encoded.
      for (int unsigned k = 0; k < 2; k++) begin
        logic [SB-1:0] ok;
        logic [  SB:0] run;  // run[j]: bytes 0 .. j-1 all equal
        ok = c1_eq_q[i][k] & lim;
        for (int unsigned j = 0; j <= SB; j++) begin
          run[j] = ((ok | ~SB'((33'h1 << j) - 33'h1)) == {SB{1'b1}});
        end
        len[k] = run[SB] ? 5'(SB) : 5'd0;
        for (int unsigned j = 0; j < SB; j++) begin
          len[k] = len[k] | ((run[j] && !ok[j]) ? 5'(j) : 5'd0);
        end
        // Decision length: L8 = min(LS, 8) at fast and default, LS at level best.
        dlen[k] = (!best_i && (len[k] > 5'd8)) ? 5'd8 : len[k];
      end
      // Slot 1 is usable only with slot 0; slot 0 wins a tie and stops the scan at nice.
      pick1 = c1_use_q[i][1] & (dlen[1] > dlen[0]) & (dlen[0] < nice_i);
      lc[i] = pick1 ? dlen[1] : dlen[0];
      ls[i] = pick1 ? len[1] : len[0];
      best_dist[i] = pick1 ? c1_dist_q[i][1] : c1_dist_q[i][0];
      hm[i] = c1_use_q[i][0] & (lc[i] >= 5'd3);
    end
  end

  // Merge: the earlier (newer) passes' candidate in the C2 register stays unless this pass has a
  // match and that one has none, or this one is longer and that one is below nice.
  assign c1_first = ~best_i | (c1_pass_q == 2'd0);

  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      logic take_new;
      take_new = c1_first |
          (hm[i] & (~c2_hm_o[i] | ((lc[i] > c2_lc_o[i]) & (c2_lc_o[i] < nice_i))));
      m_hm[i] = take_new ? hm[i] : c2_hm_o[i];
      m_lc[i] = take_new ? lc[i] : c2_lc_o[i];
      m_ls[i] = take_new ? ls[i] : c2_ls_o[i];
      m_dist[i] = take_new ? best_dist[i] : c2_dist_o[i];
    end
  end

  // Usable candidates of the pass (level best, search windows only).
  always_comb begin
    use_cnt = '0;
    for (int unsigned i = 0; i < W; i++) begin
      use_cnt = use_cnt + 5'(c1_use_q[i][0]) + 5'(c1_use_q[i][1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_chain_o <= '0;
    end else begin
      evt_chain_o <= (en_i && c1_valid_q && best_i && !c1_rec.prime_all) ? 8'(use_cnt) : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
      c2_last_q  <= 1'b0;
    end else if (en_i) begin
      c2_valid_q <= c1_valid_q;
      c2_last_q  <= ~best_i | (c1_pass_q == LAST_PASS);
    end
  end

  assign c2_valid_o = c2_valid_q & c2_last_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      c2_rec_o  <= c1_rec_q;
      c2_hm_o   <= m_hm;
      c2_lc_o   <= m_lc;
      c2_ls_o   <= m_ls;
      c2_dist_o <= m_dist;
    end
  end
endmodule : amp_mlane_cmp
