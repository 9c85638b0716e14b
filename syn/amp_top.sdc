# Amphora-CDE timing constraints (ASAP7; time unit ps).
# core_clk_i: core and AXI4 manager, 500 MHz. reg_clk_i: AXI4-Lite, 200 MHz, asynchronous.
set core_period 2000
set reg_period  5000

create_clock -name core_clk -period $core_period [get_ports core_clk_i]
create_clock -name reg_clk  -period $reg_period  [get_ports reg_clk_i]

# The domains meet only in amp_cdc_sync / amp_cdc_handshake (bundled data held stable from the
# toggle until its acknowledge) and amp_cdc_rst_sync.
set_clock_groups -asynchronous -group {core_clk} -group {reg_clk}

# I/O delays: 40% of the period on each side of the block boundary.
set core_io [expr {0.4 * $core_period}]
set reg_io  [expr {0.4 * $reg_period}]
set core_in  [get_ports {m_axi_awready m_axi_wready m_axi_arready m_axi_bid m_axi_bresp
  m_axi_bvalid m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid test_en_i}]
set core_out [get_ports {m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize m_axi_awburst
  m_axi_awlock m_axi_awcache m_axi_awprot m_axi_awqos m_axi_awvalid m_axi_wdata m_axi_wstrb
  m_axi_wlast m_axi_wvalid m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize
  m_axi_arburst m_axi_arlock m_axi_arcache m_axi_arprot m_axi_arqos m_axi_arvalid
  m_axi_rready irq_o}]
set reg_in   [get_ports {s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb
  s_axil_wvalid s_axil_bready s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_rready}]
set reg_out  [get_ports {s_axil_awready s_axil_wready s_axil_bresp s_axil_bvalid
  s_axil_arready s_axil_rdata s_axil_rresp s_axil_rvalid}]
set_input_delay  $core_io -clock core_clk $core_in
set_output_delay $core_io -clock core_clk $core_out
set_input_delay  $reg_io  -clock reg_clk  $reg_in
set_output_delay $reg_io  -clock reg_clk  $reg_out

# Reset inputs are asserted asynchronously and released through amp_cdc_rst_sync.
set_input_delay $core_io -clock core_clk [get_ports core_rst_ni]
set_input_delay $reg_io  -clock reg_clk  [get_ports reg_rst_ni]
