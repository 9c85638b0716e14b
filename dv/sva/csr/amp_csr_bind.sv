// amp_csr_bind: binds the csr checkers by module name: the AXI4-Lite subordinate's handshakes and
// the queue-register window (amp_csr_if) at the register file. Bind directives only, at
// compilation-unit scope; compile this file after the csr unit and the checkers.
bind amp_csr_axil amp_csr_axil_chk u_csr_axil_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .s_axil_awvalid(s_axil_awvalid),
  .s_axil_awready(s_axil_awready),
  .s_axil_wvalid (s_axil_wvalid),
  .s_axil_wready (s_axil_wready),
  .s_axil_bresp  (s_axil_bresp),
  .s_axil_bvalid (s_axil_bvalid),
  .s_axil_bready (s_axil_bready),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_rdata  (s_axil_rdata),
  .s_axil_rresp  (s_axil_rresp),
  .s_axil_rvalid (s_axil_rvalid),
  .s_axil_rready (s_axil_rready)
);

bind amp_csr_regfile amp_csr_if_chk u_qm_csr_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .req_valid(qm_csr.req_valid),
  .req_ready(qm_csr.req_ready),
  .req_we   (qm_csr.req_we),
  .req_addr (qm_csr.req_addr),
  .req_wdata(qm_csr.req_wdata),
  .req_wstrb(qm_csr.req_wstrb),
  .rsp_valid(qm_csr.rsp_valid)
);
