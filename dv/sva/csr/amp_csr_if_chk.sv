// amp_csr_if_chk: checker of an amp_csr_if between the register file and a register window.
// The request stays valid and stable until ready, at most one request is outstanding, and a
// response comes only while one is outstanding (at the earliest in the cycle of acceptance).
module amp_csr_if_chk
  import amp_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  // amp_csr_if
  input logic                  req_valid,
  input logic                  req_ready,
  input logic                  req_we,
  input logic [CSR_ADDR_W-1:0] req_addr,
  input logic [CSR_DATA_W-1:0] req_wdata,
  input logic [CSR_STRB_W-1:0] req_wstrb,
  input logic                  rsp_valid
);
  logic outstanding_q;
  logic req_fire;

  assign req_fire = req_valid & req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else if (rsp_valid) begin
      outstanding_q <= 1'b0;
    end else if (req_fire) begin
      outstanding_q <= 1'b1;
    end
  end

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid && !req_ready |=> req_valid && $stable(
      req_we
  ) && $stable(
      req_addr
  ) && $stable(
      req_wdata
  ) && $stable(
      req_wstrb
  ));

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> !outstanding_q);

  a_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> outstanding_q || req_fire);
endmodule : amp_csr_if_chk
