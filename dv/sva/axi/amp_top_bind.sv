// Binds the AXI4 manager and AXI4-Lite subordinate protocol checkers to amp_top's bus ports.
// Each checker is reset by its port's reset input; the widths and in-flight limits are amp_top's
// parameters, resolved in amp_top's scope.
bind amp_top amp_axi4_mgr_chk #(
  .DATA_W        (AXI_DATA_W),
  .ID_W          (6),
  .ADDR_W        (48),
  .RD_OUTSTANDING(RD_OUTSTANDING),
  .WR_OUTSTANDING(WR_OUTSTANDING)
) u_amp_axi4_mgr_chk (
  // Clock and reset
  .clk_i  (core_clk_i),
  .rst_ni (core_rst_ni),
  // Write address
  .awid   (m_axi_awid),
  .awaddr (m_axi_awaddr),
  .awlen  (m_axi_awlen),
  .awsize (m_axi_awsize),
  .awburst(m_axi_awburst),
  .awlock (m_axi_awlock),
  .awcache(m_axi_awcache),
  .awprot (m_axi_awprot),
  .awqos  (m_axi_awqos),
  .awvalid(m_axi_awvalid),
  .awready(m_axi_awready),
  // Write data
  .wdata  (m_axi_wdata),
  .wstrb  (m_axi_wstrb),
  .wlast  (m_axi_wlast),
  .wvalid (m_axi_wvalid),
  .wready (m_axi_wready),
  // Write response
  .bid    (m_axi_bid),
  .bresp  (m_axi_bresp),
  .bvalid (m_axi_bvalid),
  .bready (m_axi_bready),
  // Read address
  .arid   (m_axi_arid),
  .araddr (m_axi_araddr),
  .arlen  (m_axi_arlen),
  .arsize (m_axi_arsize),
  .arburst(m_axi_arburst),
  .arlock (m_axi_arlock),
  .arcache(m_axi_arcache),
  .arprot (m_axi_arprot),
  .arqos  (m_axi_arqos),
  .arvalid(m_axi_arvalid),
  .arready(m_axi_arready),
  // Read data
  .rid    (m_axi_rid),
  .rdata  (m_axi_rdata),
  .rresp  (m_axi_rresp),
  .rlast  (m_axi_rlast),
  .rvalid (m_axi_rvalid),
  .rready (m_axi_rready)
);

bind amp_top amp_axil_sub_chk #(
  .ADDR_W(16),
  .DATA_W(32)
) u_amp_axil_sub_chk (
  // Clock and reset
  .clk_i  (reg_clk_i),
  .rst_ni (reg_rst_ni),
  // Write address
  .awaddr (s_axil_awaddr),
  .awprot (s_axil_awprot),
  .awvalid(s_axil_awvalid),
  .awready(s_axil_awready),
  // Write data
  .wdata  (s_axil_wdata),
  .wstrb  (s_axil_wstrb),
  .wvalid (s_axil_wvalid),
  .wready (s_axil_wready),
  // Write response
  .bresp  (s_axil_bresp),
  .bvalid (s_axil_bvalid),
  .bready (s_axil_bready),
  // Read address
  .araddr (s_axil_araddr),
  .arprot (s_axil_arprot),
  .arvalid(s_axil_arvalid),
  .arready(s_axil_arready),
  // Read data
  .rdata  (s_axil_rdata),
  .rresp  (s_axil_rresp),
  .rvalid (s_axil_rvalid),
  .rready (s_axil_rready)
);
