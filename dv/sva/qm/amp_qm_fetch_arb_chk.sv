// amp_qm_fetch_arb_chk: bound checker of the fetch arbiter (amp_qm_fetch_arb), passive.
// Checks: the grant is one-hot when valid and zero otherwise, goes to a requesting queue, and
// its index names the same queue.
module amp_qm_fetch_arb_chk #(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [NUM_QUEUES-1:0] req,
  input logic [NUM_QUEUES-1:0] gnt_onehot,
  input logic                  gnt_valid,
  input logic [    QIDX_W-1:0] gnt_q
);
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid ? $onehot(
      gnt_onehot
  ) : (gnt_onehot == '0));
  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_onehot & ~req) == '0);
  a_gnt_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid |-> gnt_onehot[gnt_q]);
endmodule : amp_qm_fetch_arb_chk
