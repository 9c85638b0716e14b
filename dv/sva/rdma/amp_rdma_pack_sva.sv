// amp_rdma_pack_sva: checker of a read DMA port's merge stage and return stream (bound to
// amp_rdma_pack). No item arrives while the second beat of a command end is written; the
// return stream holds its beat while it waits (an abort may withdraw it); a beat with
// rsp_err is a last beat of zero bytes with an error response; only a last beat is short.
module amp_rdma_pack_sva #(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    flush_i,
  input logic                    pend_q,
  input logic                    in_valid_i,
  input logic                    rsp_valid_o,
  input logic                    rsp_ready_i,
  input logic [DATA_BYTES*8-1:0] rsp_data_o,
  input logic [       CNT_W-1:0] rsp_nbytes_o,
  input logic                    rsp_last_o,
  input logic                    rsp_err_o,
  input logic [             1:0] rsp_resp_o
);
  a_pend_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_q |-> !in_valid_i);
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i && !flush_i |=> rsp_valid_o &&
      $stable(
      {rsp_data_o, rsp_nbytes_o, rsp_last_o, rsp_err_o, rsp_resp_o}
  ));
  a_err_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && rsp_err_o |-> rsp_last_o && rsp_nbytes_o == '0 && rsp_resp_o[1]);
  a_ok_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_err_o |-> rsp_resp_o == 2'b00 &&
      (rsp_last_o || rsp_nbytes_o == CNT_W'(DATA_BYTES)));
  c_two_outputs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pend_q);
  c_rsp_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && !rsp_ready_i);
endmodule : amp_rdma_pack_sva
