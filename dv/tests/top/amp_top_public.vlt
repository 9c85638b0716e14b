`verilator_config
// Simulation builds of the top-level tests (dv/tests/top/test_top.py): the signals that cocotb
// reaches through VPI, in place of cocotb's --public-flat-rw. The tests drive the inputs of
// amp_top and sample its ports and nets and the signals of the interface instances (for example
// htb_lane[l].req_valid); a test that reaches deeper needs its signals named here. Only the
// inputs are writable: a writable signal counts as an input to the simulator's scheduler, so
// the logic that reads it would be evaluated again on every input change. No other signal of
// the design is kept, so the compiler may optimize it.
public_flat_rd -module "amp_top" -var "*"
public_flat_rd -module "amp_*_if" -var "*"
public_flat_rw -module "amp_top" -var "core_clk_i"
public_flat_rw -module "amp_top" -var "core_rst_ni"
public_flat_rw -module "amp_top" -var "reg_clk_i"
public_flat_rw -module "amp_top" -var "reg_rst_ni"
public_flat_rw -module "amp_top" -var "test_en_i"
public_flat_rw -module "amp_top" -var "m_axi_awready"
public_flat_rw -module "amp_top" -var "m_axi_wready"
public_flat_rw -module "amp_top" -var "m_axi_bid"
public_flat_rw -module "amp_top" -var "m_axi_bresp"
public_flat_rw -module "amp_top" -var "m_axi_bvalid"
public_flat_rw -module "amp_top" -var "m_axi_arready"
public_flat_rw -module "amp_top" -var "m_axi_rid"
public_flat_rw -module "amp_top" -var "m_axi_rdata"
public_flat_rw -module "amp_top" -var "m_axi_rresp"
public_flat_rw -module "amp_top" -var "m_axi_rlast"
public_flat_rw -module "amp_top" -var "m_axi_rvalid"
public_flat_rw -module "amp_top" -var "s_axil_awaddr"
public_flat_rw -module "amp_top" -var "s_axil_awprot"
public_flat_rw -module "amp_top" -var "s_axil_awvalid"
public_flat_rw -module "amp_top" -var "s_axil_wdata"
public_flat_rw -module "amp_top" -var "s_axil_wstrb"
public_flat_rw -module "amp_top" -var "s_axil_wvalid"
public_flat_rw -module "amp_top" -var "s_axil_bready"
public_flat_rw -module "amp_top" -var "s_axil_araddr"
public_flat_rw -module "amp_top" -var "s_axil_arprot"
public_flat_rw -module "amp_top" -var "s_axil_arvalid"
public_flat_rw -module "amp_top" -var "s_axil_rready"
