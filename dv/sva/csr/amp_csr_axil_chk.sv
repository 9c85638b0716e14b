// amp_csr_axil_chk: checker bound to amp_csr_axil, on the subordinate's own handshakes. B and R
// stay valid with stable response and data until ready, never together, only for an accepted
// access, with at most one access in flight and one more held per channel; no EXOKAY.
module amp_csr_axil_chk
  import amp_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  // AXI4-Lite subordinate
  input logic                  s_axil_awvalid,
  input logic                  s_axil_awready,
  input logic                  s_axil_wvalid,
  input logic                  s_axil_wready,
  input logic [           1:0] s_axil_bresp,
  input logic                  s_axil_bvalid,
  input logic                  s_axil_bready,
  input logic                  s_axil_arvalid,
  input logic                  s_axil_arready,
  input logic [CSR_DATA_W-1:0] s_axil_rdata,
  input logic [           1:0] s_axil_rresp,
  input logic                  s_axil_rvalid,
  input logic                  s_axil_rready
);
  // Accepted and not yet answered, per channel (0, 1 or 2).
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic       aw_fire;
  logic       w_fire;
  logic       ar_fire;
  logic       b_fire;
  logic       r_fire;

  assign aw_fire = s_axil_awvalid & s_axil_awready;
  assign w_fire  = s_axil_wvalid & s_axil_wready;
  assign ar_fire = s_axil_arvalid & s_axil_arready;
  assign b_fire  = s_axil_bvalid & s_axil_bready;
  assign r_fire  = s_axil_rvalid & s_axil_rready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_fire) - 2'(b_fire);
      w_open_q  <= w_open_q + 2'(w_fire) - 2'(b_fire);
      ar_open_q <= ar_open_q + 2'(ar_fire) - 2'(r_fire);
    end
  end

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s_axil_bvalid && s_axil_rvalid));

  a_b_for_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_bvalid |-> (aw_open_q != '0) && (w_open_q != '0));

  a_r_for_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_rvalid |-> (ar_open_q != '0));

  a_open_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_open_q <= 2'd2) && (w_open_q <= 2'd2) && (ar_open_q <= 2'd2));

  a_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_bvalid |-> s_axil_bresp != AXI_RESP_EXOKAY);

  a_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axil_rvalid |-> s_axil_rresp != AXI_RESP_EXOKAY);
endmodule : amp_csr_axil_chk
