// amp_mlane_tokout_chk: bound checker of the lane's token output (passive).
// Checks: the carry and the group merged into one beat never hold more than W+1 tokens (the
// bound the one-token carry relies on); a beat with the segment's last flag leaves no carry.
// Reset disables every property.
module amp_mlane_tokout_chk #(
  parameter  int unsigned W    = 8,
  localparam int unsigned SL_W = $clog2(W + 2)
) (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            take_cp,
  input logic [SL_W-1:0] total,
  input logic            tok_valid_o,
  input logic            tok_last_o,
  input logic            carry_v_q
);
  a_merge_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_cp |-> 32'(total) <= W + 1);

  a_last_no_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tok_valid_o && tok_last_o |-> !carry_v_q);
endmodule : amp_mlane_tokout_chk
