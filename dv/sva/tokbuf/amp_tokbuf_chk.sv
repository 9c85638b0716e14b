// amp_tokbuf_chk: checker of the token buffer, bound into every amp_tokbuf (passive).
// Ports: seg, tok_in and tok_out hold valid and payload until ready; count at most N_TOK;
// tok_in count 0 only with last; tok_out count 0 only with last and without eob. Blocks on
// tok_out, from the stream and the segment lengths: at most DEPTH tokens and 65535 bytes each,
// the tokens of a block start in one taper zone, and a block that ends before its segment does
// was closed because the next token would not fit or starts in the next zone. Tokens
// conserved per segment. RAM port use: writes into the fill half, or into a full half whose
// last rows wait in the write queue; reads from the full drain half only once none of its rows
// waits; a read and a write in one cycle never in the same half.
// Ping-pong state: fill and drain on the same half exactly when both or no halves are full; the
// drain queue never overflows (queue level plus the read in flight at most three).
// Covers: a block boundary inside a segment, a beat split at a block boundary, both halves
// full, a final empty beat merged.
module amp_tokbuf_chk
  import amp_pkg::*;
  import amp_tokbuf_pkg::*;
#(
  parameter  int unsigned N_TOK  = 8,
  parameter  int unsigned DEPTH  = 16384,
  localparam int unsigned CNT_W  = $clog2(N_TOK + 1),
  localparam int unsigned RAM_AW = $clog2(DEPTH / N_TOK) + 1
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  // seg
  input logic                  seg_valid,
  input logic                  seg_ready,
  input seg_cmd_t              seg_cmd,
  // tok_in
  input logic                  ti_valid,
  input logic                  ti_ready,
  input token_t   [ N_TOK-1:0] ti_tok,
  input logic     [ CNT_W-1:0] ti_count,
  input logic                  ti_last,
  // tok_out
  input logic                  to_valid,
  input logic                  to_ready,
  input token_t   [ N_TOK-1:0] to_tok,
  input logic     [ CNT_W-1:0] to_count,
  input logic                  to_eob,
  input logic                  to_last,
  // Ping-pong internals
  input logic                  ram_we,
  input logic     [RAM_AW-1:0] ram_waddr,
  input logic     [       1:0] wq_pend,
  input logic                  ram_re,
  input logic     [RAM_AW-1:0] ram_raddr,
  input logic     [       1:0] full,
  input logic                  fill_half,
  input logic                  drain_half,
  input logic                  rd_valid,
  input logic     [       1:0] dq_level,
  input logic                  dq_push_ready,
  input logic                  split,
  input logic                  merge
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  localparam int unsigned SEGQ = 8;  // segments between tok_in and tok_out at most

  logic ti_fire;
  logic to_fire;
  assign ti_fire = ti_valid && ti_ready;
  assign to_fire = to_valid && to_ready;

  // ---------------------------------------------------------------------------------------------
  // Handshakes and beat format
  // ---------------------------------------------------------------------------------------------
  a_seg_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_cmd
  ));
  a_ti_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ti_valid && !ti_ready |=> ti_valid && $stable(
      ti_count
  ) && $stable(
      ti_last
  ) && $stable(
      ti_tok
  ));
  a_to_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    to_valid && !to_ready |=> to_valid && $stable(
      to_count
  ) && $stable(
      to_last
  ) && $stable(
      to_eob
  ) && $stable(
      to_tok
  ));
  a_ti_count :
  assert property (@(posedge clk_i) disable iff (chk_off) ti_valid |-> 32'(ti_count) <= N_TOK);
  a_ti_empty_last :
  assert property (@(posedge clk_i) disable iff (chk_off) ti_valid && ti_count == '0 |-> ti_last);
  a_to_count :
  assert property (@(posedge clk_i) disable iff (chk_off) to_valid |-> 32'(to_count) <= N_TOK);
  a_to_empty :
  assert property (@(posedge clk_i) disable iff (chk_off)
    to_valid && to_count == '0 |-> to_last && !to_eob);
  a_to_last_eob :
  assert property (@(posedge clk_i) disable iff (chk_off)
    to_valid && to_last && to_count != '0 |-> to_eob);

  // ---------------------------------------------------------------------------------------------
  // Block rule on tok_out
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned tok_bytes(input logic is_match, input logic [7:0] lit_or_len);
    return is_match ? 32'(lit_or_len) + MIN_MATCH : 1;
  endfunction

  int unsigned blk_tok_q;
  int unsigned blk_bytes_q;
  logic        closed_q;  // the previous beat closed a block of a segment that goes on
  int unsigned closed_tok_q;
  int unsigned closed_bytes_q;
  int unsigned beat_bytes;
  int unsigned new_tok;
  int unsigned new_bytes;
  int unsigned first_bytes;

  always_comb begin
    beat_bytes = 0;
    for (int unsigned i = 0; i < N_TOK; i++) begin
      if (i < 32'(to_count)) begin
        beat_bytes += tok_bytes(to_tok[i].is_match, to_tok[i].lit_or_len);
      end
    end
    first_bytes = tok_bytes(to_tok[0].is_match, to_tok[0].lit_or_len);
    new_tok = blk_tok_q + 32'(to_count);
    new_bytes = blk_bytes_q + beat_bytes;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blk_tok_q <= 0;
      blk_bytes_q <= 0;
      closed_q <= 1'b0;
    end else if (to_fire) begin
      if (to_eob || to_last) begin
        blk_tok_q   <= 0;
        blk_bytes_q <= 0;
      end else begin
        blk_tok_q   <= new_tok;
        blk_bytes_q <= new_bytes;
      end
      closed_q <= to_eob && !to_last;
      closed_tok_q <= new_tok;
      closed_bytes_q <= new_bytes;
    end
  end

  a_blk_tokens :
  assert property (@(posedge clk_i) disable iff (chk_off) to_fire |-> new_tok <= DEPTH);
  a_blk_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off) to_fire |-> new_bytes <= STORED_MAX);
  // ---------------------------------------------------------------------------------------------
  // Taper zones on tok_out: the zone of a token from the distance u of its first byte from the
  // segment's last byte (compression algorithm page, "Blocks"). The segment lengths come from
  // the commands, in order.
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned zone_of(input int unsigned len, input int unsigned pos);
    int unsigned u;
    u = len - 1 - pos;
    if (u < TAPER_Z0) return 0;
    if (u < TAPER_Z1) return 1;
    if (u < TAPER_Z2) return 2;
    return 3 + ((u - TAPER_Z2) >> TAPER_SHIFT);
  endfunction

  int unsigned slen_q[SEGQ];  // lengths of the commands not yet ended on tok_out
  int unsigned slen_wr_q;
  int unsigned slen_rd_q;
  int unsigned out_len;  // length of the segment on tok_out
  int unsigned out_pos_q;  // its bytes before the current beat
  int unsigned blk_zone_q;  // zone of the open block's tokens
  int unsigned first_zone;  // zone of the beat's first and last tokens
  int unsigned last_zone;
  int unsigned last_start;

  assign out_len = slen_q[slen_rd_q&(SEGQ-1)];

  always_comb begin
    int unsigned b;
    last_start = out_pos_q;
    b = 0;
    for (int unsigned i = 0; i < N_TOK; i++) begin
      if (i < 32'(to_count)) begin
        last_start = out_pos_q + b;
        b += tok_bytes(to_tok[i].is_match, to_tok[i].lit_or_len);
      end
    end
    first_zone = zone_of(out_len, out_pos_q);
    last_zone  = zone_of(out_len, last_start);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slen_wr_q  <= 0;
      slen_rd_q  <= 0;
      out_pos_q  <= 0;
      blk_zone_q <= 0;
    end else begin
      if (seg_valid && seg_ready) begin
        slen_q[slen_wr_q&(SEGQ-1)] <= 32'(seg_cmd.seg_len);
        slen_wr_q <= slen_wr_q + 1;
      end
      if (to_fire) begin
        out_pos_q  <= to_last ? 0 : out_pos_q + beat_bytes;
        blk_zone_q <= last_zone;
        if (to_last) begin
          slen_rd_q <= slen_rd_q + 1;
        end
      end
    end
  end

  // A block's tokens start in one zone: the beat's first and last tokens in the zone of the
  // block (a beat that starts a block sets it).
  a_blk_one_zone :
  assert property (@(posedge clk_i) disable iff (chk_off)
    to_fire && to_count != '0 |-> first_zone == last_zone &&
      (closed_q || blk_tok_q == 0 || first_zone == blk_zone_q));
  // A block that closed before its segment's end could not take the next token, or the next
  // token starts in the next zone.
  a_blk_greedy :
  assert property (@(posedge clk_i) disable iff (chk_off)
    to_fire && closed_q |-> to_count != '0 &&
      (closed_tok_q == DEPTH || closed_bytes_q + first_bytes > STORED_MAX ||
       first_zone != blk_zone_q));

  // ---------------------------------------------------------------------------------------------
  // Tokens conserved per segment
  // ---------------------------------------------------------------------------------------------
  int unsigned in_cnt_q;
  int unsigned out_cnt_q;
  int unsigned segq_q    [SEGQ];
  int unsigned segq_wr_q;
  int unsigned segq_rd_q;
  int unsigned segq_n;

  assign segq_n = segq_wr_q - segq_rd_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_cnt_q  <= 0;
      out_cnt_q <= 0;
      segq_wr_q <= 0;
      segq_rd_q <= 0;
    end else begin
      if (ti_fire) begin
        if (ti_last) begin
          in_cnt_q <= 0;
          segq_q[segq_wr_q&(SEGQ-1)] <= in_cnt_q + 32'(ti_count);
          segq_wr_q <= segq_wr_q + 1;
        end else begin
          in_cnt_q <= in_cnt_q + 32'(ti_count);
        end
      end
      if (to_fire) begin
        if (to_last) begin
          out_cnt_q <= 0;
          segq_rd_q <= segq_rd_q + 1;
        end else begin
          out_cnt_q <= out_cnt_q + 32'(to_count);
        end
      end
    end
  end

  a_segq_room :
  assert property (@(posedge clk_i) disable iff (chk_off) segq_n <= SEGQ);
  a_out_after_in :
  assert property (@(posedge clk_i) disable iff (chk_off) to_fire && to_last |-> segq_n != 0);
  a_tokens_conserved :
  assert property (@(posedge clk_i) disable iff (chk_off)
    to_fire && to_last && segq_n != 0 |->
      out_cnt_q + 32'(to_count) == segq_q[segq_rd_q&(SEGQ-1)]);

  // ---------------------------------------------------------------------------------------------
  // RAM port use and ping-pong state
  // ---------------------------------------------------------------------------------------------
  // A row is written into the fill half, or into a full half whose rows still wait in the
  // write queue (the block's last rows, written after its close); never into the half read in
  // the same cycle, and a half is read only once none of its rows waits.
  a_wr_half :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ram_we |-> (ram_waddr[RAM_AW-1] == fill_half && !full[fill_half]) ||
      (full[ram_waddr[RAM_AW-1]] && wq_pend[ram_waddr[RAM_AW-1]]));
  a_rd_wr_halves :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ram_we && ram_re |-> ram_waddr[RAM_AW-1] != ram_raddr[RAM_AW-1]);
  a_rd_no_pending :
  assert property (@(posedge clk_i) disable iff (chk_off) ram_re |-> !wq_pend[ram_raddr[RAM_AW-1]]);

  a_rd_drain_half :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ram_re |-> ram_raddr[RAM_AW-1] == drain_half && full[drain_half]);
  a_pp_one_full :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (full[0] != full[1]) |-> fill_half != drain_half && full[drain_half]);
  a_pp_same_half :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (full[0] == full[1]) |-> fill_half == drain_half);
  a_dq_credit :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(dq_level) + 32'(rd_valid) <= 3);
  a_dq_no_overflow :
  assert property (@(posedge clk_i) disable iff (chk_off) rd_valid |-> dq_push_ready);

  // ---------------------------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------------------------
  c_block_boundary :
  cover property (@(posedge clk_i) disable iff (chk_off) to_fire && closed_q);
  c_split :
  cover property (@(posedge clk_i) disable iff (chk_off) split);
  c_both_full :
  cover property (@(posedge clk_i) disable iff (chk_off) full == 2'b11);
  c_merge :
  cover property (@(posedge clk_i) disable iff (chk_off) merge && to_fire);
endmodule : amp_tokbuf_chk
