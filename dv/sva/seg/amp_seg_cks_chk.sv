// amp_seg_cks_chk: checker bound to amp_seg_cks. Beat grants are one-hot, go only to
// requesting lanes, never to the lane granted in the previous cycle, and some lane is granted
// whenever a lane not granted in the previous cycle requests.
module amp_seg_cks_chk #(
  parameter int unsigned NUM_CLANES = 4
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [NUM_CLANES-1:0] beat_req_i,
  input logic [NUM_CLANES-1:0] beat_gnt_o
);
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(beat_gnt_o));

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (beat_gnt_o & ~beat_req_i) == '0);

  a_gnt_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (beat_gnt_o != '0) |=> (beat_gnt_o & $past(
      beat_gnt_o
  )) == '0);

  a_gnt_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((beat_req_i & ~$past(
      beat_gnt_o
  )) != '0) |-> (beat_gnt_o != '0));
endmodule : amp_seg_cks_chk
