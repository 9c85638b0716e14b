// amp_csr_bind: binds the csr checkers by module name: the AXI4-Lite subordinate's handshakes,
// the queue-register window (amp_csr_if) at the register file, and the crossing under resets of
// either domain at the unit top. Bind directives only, at compilation-unit scope; compile this
// file after the csr unit and the checkers.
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

bind amp_csr amp_csr_xing_chk u_csr_xing_chk (
  .reg_clk_i    (reg_clk_i),
  .reg_rst_ni   (reg_rst_ni),
  .issue        (xreq_valid && xreq_ready),
  .issue_we     (xreq_we),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bresp (s_axil_bresp),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rresp (s_axil_rresp),
  .s_axil_rdata (s_axil_rdata),
  .core_clk_i   (core_clk_i),
  .core_rst_ni  (core_rst_ni),
  .take         (u_regfile.take),
  .answer       (dst_rsp_valid),
  .answer_rdata (core_rsp_rdata),
  .answer_resp  (core_rsp_resp)
);
