// amp_dbg_rd_chk: bound checker of one debug read port (amp_dbgrd_if) between the debug and
// performance unit and a lane unit, passive.
// Checks: control signals known; a request holds valid and index until accepted; at most one
// request outstanding (a new request is accepted only when none is outstanding or its response
// comes in the same cycle); exactly one response per accepted request, never in the cycle of
// the acceptance and never without an outstanding request; the error flag known with every
// response; a new request only while every lane is stopped (halt_ok, the debug unit's HALTED
// condition seen at the lanes' halt ports).
module amp_dbg_rd_chk
  import amp_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  req_valid,
  input logic                  req_ready,
  input logic [DBG_ADDR_W-1:0] req_addr,
  input logic                  rsp_valid,
  input logic                  rsp_err,
  input logic                  halt_ok
);
  logic outstanding_q;  // a request was accepted and its response has not come
  logic held_q;  // the previous cycle had a request that was not accepted
  logic accept;
  logic new_req;

  assign accept  = req_valid && req_ready;
  assign new_req = req_valid && !held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      held_q        <= 1'b0;
    end else begin
      held_q <= req_valid && !req_ready;
      if (accept) begin
        outstanding_q <= 1'b1;
      end else if (rsp_valid) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid, req_ready, rsp_valid}
  ));
  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> !$isunknown(req_addr));
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ));
  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !outstanding_q || rsp_valid);
  a_rsp_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> outstanding_q);
  a_rsp_err_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> !$isunknown(rsp_err));
  a_req_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_req |-> halt_ok);
endmodule : amp_dbg_rd_chk
