// amp_mlane_chk: bound checker of amp_mlane's ports (passive, no outputs).
// Checks: the seg, bytes_in and tok handshakes hold valid with a stable payload until ready;
// a taken byte beat carries 2W bytes (or the prime's rest) while prime bytes are due, then W
// (fewer only on the last beat);
// a token beat has 1 .. W tokens (0 only on the last beat) and eob low; every emitted match has
// a distance of 1 .. CWIN_BYTES (its length 3 .. 258 is the token encoding's range, and the
// selector checker checks the length before it is encoded). Reset disables every property.
module amp_mlane_chk
  import amp_pkg::*;
#(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned CNT_W  = $clog2(W + 1),
  localparam int unsigned BCNT_W = $clog2(2 * W + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  // Segment command
  input logic                  seg_valid,
  input logic                  seg_ready,
  input seg_cmd_t              seg_cmd,
  // Byte stream
  input logic                  bs_valid,
  input logic                  bs_ready,
  input logic     [ 2*W*8-1:0] bs_data,
  input logic     [BCNT_W-1:0] bs_nbytes,
  input logic                  bs_last,
  // Token stream
  input logic                  tok_valid,
  input logic                  tok_ready,
  input token_t   [     W-1:0] tok_tok,
  input logic     [ CNT_W-1:0] tok_count,
  input logic                  tok_eob,
  input logic                  tok_last
);
  a_seg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_cmd
  ));

  a_bs_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bs_valid && !bs_ready |=> bs_valid && $stable(
      bs_data
  ) && $stable(
      bs_nbytes
  ) && $stable(
      bs_last
  ));

  // Full count of the next beat: 2W (or the rest of the prime) while prime bytes are due, W
  // after them.
  logic [31:0] pleft_q;
  logic [31:0] full;

  assign full = (pleft_q == '0) ? 32'(W) : ((pleft_q < 32'(2 * W)) ? pleft_q : 32'(2 * W));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pleft_q <= '0;
    end else if (seg_valid && seg_ready) begin
      pleft_q <= seg_cmd.prime_len;
    end else if (bs_valid && bs_ready) begin
      pleft_q <= (pleft_q > 32'(bs_nbytes)) ? pleft_q - 32'(bs_nbytes) : '0;
    end
  end

  // Checked on the taken beat: the next segment's first beat may be offered before the lane
  // takes that segment's command, and its size is defined by that command.
  a_bs_nbytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bs_valid && bs_ready |-> (32'(bs_nbytes) <= full) && (bs_last || (32'(bs_nbytes) == full)));

  a_tok_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_valid && !tok_ready |=> tok_valid && $stable(
      tok_tok
  ) && $stable(
      tok_count
  ) && $stable(
      tok_last
  ) && $stable(
      tok_eob
  ));

  a_tok_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_valid |-> (tok_count <= CNT_W'(W)) && ((tok_count != '0) || tok_last));

  a_tok_eob :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tok_valid |-> !tok_eob);

  for (genvar k = 0; k < W; k++) begin : g_slot
    a_match_dist :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tok_valid && (tok_count > CNT_W'(k)) && tok_tok[k].is_match
      |-> 32'(tok_tok[k].dist_m1) < WIN);
  end
endmodule : amp_mlane_chk
