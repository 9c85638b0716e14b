// amp_mlane_tokout: token output of the match-search lane (stages P2, CP, OUT).
// P2: slot of every token of a window's group (the closed match in slot 0, then the chain
// tokens by a prefix count of the mask). CP: compaction into slots 0 .. W (one-hot select per
// slot). OUT: merge with the one-token carry: a beat takes the carry and the group, at most W
// tokens; a (W+1)-th token becomes the new carry (carry plus group never exceeds W+1). A carry
// with no group behind it leaves alone. last goes on the beat that empties group and carry.
// Handshakes: group valid/ready in; tok valid/ready out; P2 and the compaction register move
// when the output register can load. Latency 3 cycles (group to tok beat).
module amp_mlane_tokout
  import amp_pkg::*;
#(
  parameter  int unsigned W     = 8,
  localparam int unsigned GRP_W = 2 + TOKEN_W + W + W * TOKEN_W,
  localparam int unsigned CNT_W = $clog2(W + 1),
  localparam int unsigned SL_W  = $clog2(W + 2)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // Token groups (from the selector)
  input  logic               grp_valid_i,
  output logic               grp_ready_o,
  input  logic   [GRP_W-1:0] grp_i,
  // Token stream (amp_tok_if.src fields)
  output logic               tok_valid_o,
  input  logic               tok_ready_i,
  output token_t [    W-1:0] tok_o,
  output logic   [CNT_W-1:0] tok_count_o,
  output logic               tok_last_o,
  // Events and segment end
  output logic   [      7:0] evt_lit_o,
  output logic   [      7:0] evt_match_o,
  output logic               seg_done_o    // the segment's last beat is taken
);
  typedef struct packed {
    logic           last;
    logic           close_v;
    token_t         close_tok;
    logic [W-1:0]   mask;
    token_t [W-1:0] tok;
  } grp_t;

  grp_t                         grp;
  // P2
  logic                         p2_valid_q;
  grp_t                         p2_grp_q;
  logic   [    W-1:0][SL_W-1:0] p2_slot_q;
  logic   [ SL_W-1:0]           p2_n_q;
  // Compaction register
  logic                         cp_valid_q;
  token_t [      W:0]           cp_tok_q;
  logic   [ SL_W-1:0]           cp_n_q;
  logic                         cp_last_q;
  // Carry and output register
  logic                         carry_v_q;
  token_t                       carry_tok_q;
  logic                         carry_last_q;
  logic                         o_valid_q;
  token_t [    W-1:0]           o_tok_q;
  logic   [CNT_W-1:0]           o_count_q;
  logic                         o_last_q;
  logic   [CNT_W-1:0]           o_nlit_q;
  logic   [CNT_W-1:0]           o_nmatch_q;

  logic   [    W-1:0][SL_W-1:0] slot;
  logic   [ SL_W-1:0]           ntok;
  token_t [      W:0]           comp;
  logic                         o_free;
  logic                         take_cp;
  logic                         carry_only;
  logic                         en_p;
  token_t [    W+1:0]           merged;
  logic   [ SL_W-1:0]           total;
  logic                         o_load;
  token_t [    W-1:0]           o_tok_d;
  logic   [CNT_W-1:0]           o_count_d;
  logic                         o_last_d;
  logic   [CNT_W-1:0]           o_nlit_d;
  logic   [CNT_W-1:0]           o_nmatch_d;

  assign grp         = grp_t'(grp_i);

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  assign o_free      = ~o_valid_q | tok_ready_i;
  assign take_cp     = cp_valid_q & o_free;
  assign carry_only  = ~cp_valid_q & carry_v_q & o_free;
  assign en_p        = ~cp_valid_q | take_cp;
  assign grp_ready_o = en_p;

  // -----------------------------------------------------------------------------------------
  // P2: token slots
  // -----------------------------------------------------------------------------------------
  always_comb begin
    logic [SL_W-1:0] acc;
    acc = SL_W'(grp.close_v);
    for (int unsigned x = 0; x < W; x++) begin
      slot[x] = acc;
      acc = acc + SL_W'(grp.mask[x]);
    end
    ntok = acc;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else if (en_p) begin
      p2_valid_q <= grp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_p) begin
      p2_grp_q  <= grp;
      p2_slot_q <= slot;
      p2_n_q    <= ntok;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Compaction: slot k takes the token whose slot is k (one-hot)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k <= W; k++) begin
      comp[k] = '0;
      if ((k == 0) && p2_grp_q.close_v) begin
        comp[k] = p2_grp_q.close_tok;
      end
      for (int unsigned x = 0; x < W; x++) begin
        if (p2_grp_q.mask[x] && (p2_slot_q[x] == SL_W'(k))) begin
          comp[k] = comp[k] | p2_grp_q.tok[x];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cp_valid_q <= 1'b0;
    end else if (en_p) begin
      cp_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_p) begin
      cp_tok_q  <= comp;
      cp_n_q    <= p2_n_q;
      cp_last_q <= p2_grp_q.last;
    end
  end

  // -----------------------------------------------------------------------------------------
  // OUT: merge with the carry
  // -----------------------------------------------------------------------------------------
  always_comb begin
    merged[0] = carry_v_q ? carry_tok_q : cp_tok_q[0];
    for (int unsigned k = 1; k <= W + 1; k++) begin
      merged[k] = carry_v_q ? cp_tok_q[k-1] : ((k <= W) ? cp_tok_q[k%(W+1)] : '0);
    end
    total = cp_n_q + SL_W'(carry_v_q);
  end

  always_comb begin
    o_load    = 1'b0;
    o_tok_d   = '0;
    o_count_d = '0;
    o_last_d  = 1'b0;
    if (take_cp) begin
      o_load    = (total != '0) | cp_last_q;
      o_tok_d   = merged[W-1:0];
      o_count_d = (total > SL_W'(W)) ? CNT_W'(W) : CNT_W'(total);
      o_last_d  = cp_last_q & (total <= SL_W'(W));
    end else if (carry_only) begin
      o_load     = 1'b1;
      o_tok_d[0] = carry_tok_q;
      o_count_d  = CNT_W'(1);
      o_last_d   = carry_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      carry_v_q <= 1'b0;
      o_valid_q <= 1'b0;
    end else begin
      if (take_cp) begin
        carry_v_q <= (total > SL_W'(W));
      end else if (carry_only) begin
        carry_v_q <= 1'b0;
      end
      if (o_free) begin
        o_valid_q <= o_load;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_cp && (total > SL_W'(W))) begin
      carry_tok_q  <= merged[W];
      carry_last_q <= cp_last_q;
    end
  end

  // Literal and match count of the loaded beat (event counters).
  always_comb begin
    o_nmatch_d = '0;
    for (int unsigned k = 0; k < W; k++) begin
      o_nmatch_d = o_nmatch_d + CNT_W'((CNT_W'(k) < o_count_d) & o_tok_d[k].is_match);
    end
    o_nlit_d = o_count_d - o_nmatch_d;
  end

  always_ff @(posedge clk_i) begin
    if (o_free && o_load) begin
      o_tok_q    <= o_tok_d;
      o_count_q  <= o_count_d;
      o_last_q   <= o_last_d;
      o_nmatch_q <= o_nmatch_d;
      o_nlit_q   <= o_nlit_d;
    end
  end

  assign tok_valid_o = o_valid_q;
  assign tok_o       = o_tok_q;
  assign tok_count_o = o_count_q;
  assign tok_last_o  = o_last_q;
  assign seg_done_o  = o_valid_q & tok_ready_i & o_last_q;
  assign evt_lit_o   = (o_valid_q & tok_ready_i) ? 8'(o_nlit_q) : 8'h00;
  assign evt_match_o = (o_valid_q & tok_ready_i) ? 8'(o_nmatch_q) : 8'h00;
endmodule : amp_mlane_tokout
