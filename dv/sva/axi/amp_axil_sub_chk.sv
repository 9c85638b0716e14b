// amp_axil_sub_chk: protocol checker for the AXI4-Lite subordinate port of amp_top (bound,
// passive). Checks, with the port's reset disabling them: the manager's AW, W and AR VALID held
// with a stable payload until READY; BVALID and RVALID held with stable BRESP, RRESP and RDATA
// until BREADY and RREADY; no EXOKAY response; one response per request (a B only while an
// accepted address and an accepted data beat are unanswered, an R only while an accepted read
// address is unanswered); every accepted request answered within RSP_TIMEOUT cycles of the
// port clock; no BVALID or RVALID in the cycle after a sampled reset.
// No outputs; no latency.
module amp_axil_sub_chk #(
  parameter int unsigned ADDR_W      = 16,
  parameter int unsigned DATA_W      = 32,
  parameter int unsigned RSP_TIMEOUT = 1024
) (
  // Clock and the port's reset (active low)
  input logic                clk_i,
  input logic                rst_ni,
  // Write address
  input logic [  ADDR_W-1:0] awaddr,
  input logic [         2:0] awprot,
  input logic                awvalid,
  input logic                awready,
  // Write data
  input logic [  DATA_W-1:0] wdata,
  input logic [DATA_W/8-1:0] wstrb,
  input logic                wvalid,
  input logic                wready,
  // Write response
  input logic [         1:0] bresp,
  input logic                bvalid,
  input logic                bready,
  // Read address
  input logic [  ADDR_W-1:0] araddr,
  input logic [         2:0] arprot,
  input logic                arvalid,
  input logic                arready,
  // Read data
  input logic [  DATA_W-1:0] rdata,
  input logic [         1:0] rresp,
  input logic                rvalid,
  input logic                rready
);
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam int unsigned PEND_W = 4;
  localparam int unsigned WAIT_W = $clog2(RSP_TIMEOUT + 1);
  localparam logic [PEND_W-1:0] PEND_MAX = '1;

  initial begin
    if (DATA_W != 32) $error("amp_axil_sub_chk: DATA_W must be 32");
    if (RSP_TIMEOUT < 16) $error("amp_axil_sub_chk: RSP_TIMEOUT below 16");
  end

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  assign aw_hs = awvalid && awready;
  assign w_hs  = wvalid && wready;
  assign b_hs  = bvalid && bready;
  assign ar_hs = arvalid && arready;
  assign r_hs  = rvalid && rready;

  // Accepted requests not yet answered
  logic [PEND_W-1:0] aw_pend_q;
  logic [PEND_W-1:0] w_pend_q;
  logic [PEND_W-1:0] ar_pend_q;
  logic              wr_pending;
  logic              rd_pending;
  assign wr_pending = (aw_pend_q != 0) && (w_pend_q != 0);
  assign rd_pending = ar_pend_q != 0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_pend_q <= '0;
      w_pend_q  <= '0;
      ar_pend_q <= '0;
    end else begin
      aw_pend_q <= aw_pend_q + PEND_W'(aw_hs) - PEND_W'(b_hs);
      w_pend_q  <= w_pend_q + PEND_W'(w_hs) - PEND_W'(b_hs);
      ar_pend_q <= ar_pend_q + PEND_W'(ar_hs) - PEND_W'(r_hs);
    end
  end

  // Cycles the oldest pending request of each kind has waited without a response
  logic [WAIT_W-1:0] wr_wait_q;
  logic [WAIT_W-1:0] rd_wait_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_wait_q <= '0;
      rd_wait_q <= '0;
    end else begin
      wr_wait_q <= (wr_pending && !bvalid) ? wr_wait_q + 1'b1 : '0;
      rd_wait_q <= (rd_pending && !rvalid) ? rd_wait_q + 1'b1 : '0;
    end
  end

  // Manager side: requests held until accepted
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && !awready |=> awvalid && $stable(
      {awaddr, awprot}
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid && !arready |=> arvalid && $stable(
      {araddr, arprot}
  ));

  // Subordinate side: responses held until accepted
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ));
  a_b_no_exokay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid |-> bresp != RESP_EXOKAY);
  a_r_no_exokay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> rresp != RESP_EXOKAY);

  // One response per request
  a_b_for_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid |-> wr_pending);
  a_r_for_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> rd_pending);
  a_wr_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_wait_q < WAIT_W'(RSP_TIMEOUT));
  a_rd_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_wait_q < WAIT_W'(RSP_TIMEOUT));
  a_pend_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_pend_q != PEND_MAX && w_pend_q != PEND_MAX && ar_pend_q != PEND_MAX);

  // Reset values
  a_reset_rsp :
  assert property (@(posedge clk_i) !rst_ni |=> !bvalid && !rvalid);

  // Cover points
  c_b_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready);
  c_r_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready);
  c_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_hs && !aw_hs && aw_pend_q == 0);
  c_two_writes_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_pend_q > 1);
endmodule : amp_axil_sub_chk
