// amp_cdc_handshake_chk: checker bound to every amp_cdc_handshake. One transaction in flight
// (the destination never sees a new request while one is pending, the source gets a response
// only while a transaction is in flight, the destination answers only a pending request), and
// the request data stable at the destination while the request is pending. Properties of each
// side are clocked and reset in that side's domain.
module amp_cdc_handshake_chk #(
  parameter int unsigned REQ_W = 32
) (
  // Source domain
  input logic             src_clk_i,
  input logic             src_rst_ni,
  input logic             src_busy_q,
  input logic             src_rsp_valid_o,
  // Destination domain
  input logic             dst_clk_i,
  input logic             dst_rst_ni,
  input logic             dst_pending_q,
  input logic             dst_req_tgl_sync,
  input logic             dst_req_tgl_seen_q,
  input logic [REQ_W-1:0] dst_req_data_o,
  input logic             dst_rsp_valid_i
);
  a_src_rsp_in_flight :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_rsp_valid_o |-> src_busy_q);

  a_dst_one_in_flight :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (dst_req_tgl_sync != dst_req_tgl_seen_q) |-> !dst_pending_q);

  a_dst_rsp_pending :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_rsp_valid_i |-> dst_pending_q);

  a_dst_data_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_pending_q && !dst_rsp_valid_i |=> $stable(
      dst_req_data_o
  ));
endmodule : amp_cdc_handshake_chk
