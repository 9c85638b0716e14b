// amp_syn_csr: flat-port top of the register unit (amp_csr, server parameters; bring-up
// parameters where AMP_BRINGUP is defined) with both of its clocks, for unit-by-unit synthesis
// and layout (syn/config.mk with AMP_UNIT=csr): the synthesis front end cannot take interface
// ports at the top. For timing only, never simulated: every port is
// registered once in its own clock domain (the AXI4-Lite port and reg_rst_ni on reg_clk_i, the
// rest on core_clk_i; each reset included, as the top's reset registers are), so that the
// unit's own paths, and its clock-domain crossings, are timed from and to flops as at the top.
// Each register window's inputs and outputs are one flat vector each, in the order of modport
// host. The boundary registers add one cycle each way.
module amp_syn_csr
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  localparam int unsigned CSR_IN_W = 1 + 1 + CSR_DATA_W + 1,
  localparam int unsigned CSR_OUT_W = 1 + 1 + CSR_ADDR_W + CSR_DATA_W + CSR_STRB_W
) (
  // Register clock domain
  input  logic                  reg_clk_i,
  input  logic                  reg_rst_ni,
  // Core clock domain
  input  logic                  core_clk_i,
  input  logic                  core_rst_ni,
  // AXI4-Lite subordinate (reg_clk)
  input  logic [          15:0] s_axil_awaddr,
  input  logic [           2:0] s_axil_awprot,
  input  logic                  s_axil_awvalid,
  output logic                  s_axil_awready,
  input  logic [          31:0] s_axil_wdata,
  input  logic [           3:0] s_axil_wstrb,
  input  logic                  s_axil_wvalid,
  output logic                  s_axil_wready,
  output logic [           1:0] s_axil_bresp,
  output logic                  s_axil_bvalid,
  input  logic                  s_axil_bready,
  input  logic [          15:0] s_axil_araddr,
  input  logic [           2:0] s_axil_arprot,
  input  logic                  s_axil_arvalid,
  output logic                  s_axil_arready,
  output logic [          31:0] s_axil_rdata,
  output logic [           1:0] s_axil_rresp,
  output logic                  s_axil_rvalid,
  input  logic                  s_axil_rready,
  // Queue and debug register windows (core_clk): {req_ready, rsp_valid, rsp_rdata, rsp_err}
  // in, {req_valid, req_we, req_addr, req_wdata, req_wstrb} out
  input  logic [  CSR_IN_W-1:0] qm_csr_in_i,
  output logic [ CSR_OUT_W-1:0] qm_csr_out_o,
  input  logic [  CSR_IN_W-1:0] dbg_csr_in_i,
  output logic [ CSR_OUT_W-1:0] dbg_csr_out_o,
  // Status from the units and control to them (core_clk)
  input  logic [     IRQ_W-1:0] irq_evt_i,
  input  logic [MAX_QUEUES-1:0] qerr_i,
  input  logic                  idle_i,
  output logic                  enable_o,
  output logic [          63:0] cycle_o,
  output logic                  irq_o
);
  amp_csr_if qm_csr_if (.clk_i(core_clk_i));
  amp_csr_if dbg_csr_if (.clk_i(core_clk_i));

  // reg_clk boundary registers
  logic                  reg_rst_q;
  logic [          15:0] awaddr_q;
  logic [           2:0] awprot_q;
  logic                  awvalid_q;
  logic [          31:0] wdata_q;
  logic [           3:0] wstrb_q;
  logic                  wvalid_q;
  logic                  bready_q;
  logic [          15:0] araddr_q;
  logic [           2:0] arprot_q;
  logic                  arvalid_q;
  logic                  rready_q;
  logic                  awready;
  logic                  wready;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  arready;
  logic [          31:0] rdata;
  logic [           1:0] rresp;
  logic                  rvalid;
  // core_clk boundary registers
  logic                  core_rst_q;
  logic [  CSR_IN_W-1:0] qm_csr_in_q;
  logic [  CSR_IN_W-1:0] dbg_csr_in_q;
  logic [     IRQ_W-1:0] irq_evt_q;
  logic [MAX_QUEUES-1:0] qerr_q;
  logic                  idle_q;
  logic                  enable;
  logic [          63:0] cycle;
  logic                  irq;

  always_ff @(posedge reg_clk_i) begin
    reg_rst_q <= reg_rst_ni;
    awaddr_q  <= s_axil_awaddr;
    awprot_q  <= s_axil_awprot;
    awvalid_q <= s_axil_awvalid;
    wdata_q   <= s_axil_wdata;
    wstrb_q   <= s_axil_wstrb;
    wvalid_q  <= s_axil_wvalid;
    bready_q  <= s_axil_bready;
    araddr_q  <= s_axil_araddr;
    arprot_q  <= s_axil_arprot;
    arvalid_q <= s_axil_arvalid;
    rready_q  <= s_axil_rready;
  end

  always_ff @(posedge reg_clk_i) begin
    s_axil_awready <= awready;
    s_axil_wready  <= wready;
    s_axil_bresp   <= bresp;
    s_axil_bvalid  <= bvalid;
    s_axil_arready <= arready;
    s_axil_rdata   <= rdata;
    s_axil_rresp   <= rresp;
    s_axil_rvalid  <= rvalid;
  end

  always_ff @(posedge core_clk_i) begin
    core_rst_q   <= core_rst_ni;
    qm_csr_in_q  <= qm_csr_in_i;
    dbg_csr_in_q <= dbg_csr_in_i;
    irq_evt_q    <= irq_evt_i;
    qerr_q       <= qerr_i;
    idle_q       <= idle_i;
  end

  assign {qm_csr_if.req_ready, qm_csr_if.rsp_valid, qm_csr_if.rsp_rdata, qm_csr_if.rsp_err} =
      qm_csr_in_q;
  assign {dbg_csr_if.req_ready, dbg_csr_if.rsp_valid, dbg_csr_if.rsp_rdata,
          dbg_csr_if.rsp_err} = dbg_csr_in_q;

  always_ff @(posedge core_clk_i) begin
    qm_csr_out_o <= {
      qm_csr_if.req_valid,
      qm_csr_if.req_we,
      qm_csr_if.req_addr,
      qm_csr_if.req_wdata,
      qm_csr_if.req_wstrb
    };
    dbg_csr_out_o <= {
      dbg_csr_if.req_valid,
      dbg_csr_if.req_we,
      dbg_csr_if.req_addr,
      dbg_csr_if.req_wdata,
      dbg_csr_if.req_wstrb
    };
    enable_o <= enable;
    cycle_o <= cycle;
    irq_o <= irq;
  end

  amp_csr #(
    .NUM_CLANES    (BRINGUP ? BU_NUM_CLANES : SRV_NUM_CLANES),
    .CLANE_BYTES   (BRINGUP ? BU_CLANE_BYTES : SRV_CLANE_BYTES),
    .NUM_ILANES    (BRINGUP ? BU_NUM_ILANES : SRV_NUM_ILANES),
    .NUM_QUEUES    (BRINGUP ? BU_NUM_QUEUES : SRV_NUM_QUEUES),
    .AXI_DATA_W    (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W),
    .HASH_BANKS    (BRINGUP ? BU_HASH_BANKS : SRV_HASH_BANKS),
    .HASH_BUCKETS  (BRINGUP ? BU_HASH_BUCKETS : SRV_HASH_BUCKETS),
    .CWIN_BYTES    (BRINGUP ? BU_CWIN_BYTES : SRV_CWIN_BYTES),
    .TOKBUF_DEPTH  (BRINGUP ? BU_TOKBUF_DEPTH : SRV_TOKBUF_DEPTH),
    .RD_OUTSTANDING(BRINGUP ? BU_RD_OUTSTANDING : SRV_RD_OUTSTANDING),
    .WR_OUTSTANDING(BRINGUP ? BU_WR_OUTSTANDING : SRV_WR_OUTSTANDING),
    .NUM_COUNTERS  (BRINGUP ? BU_NUM_COUNTERS : SRV_NUM_COUNTERS)
  ) u_csr (
    .reg_clk_i     (reg_clk_i),
    .reg_rst_ni    (reg_rst_q),
    .core_clk_i    (core_clk_i),
    .core_rst_ni   (core_rst_q),
    .s_axil_awaddr (awaddr_q),
    .s_axil_awprot (awprot_q),
    .s_axil_awvalid(awvalid_q),
    .s_axil_awready(awready),
    .s_axil_wdata  (wdata_q),
    .s_axil_wstrb  (wstrb_q),
    .s_axil_wvalid (wvalid_q),
    .s_axil_wready (wready),
    .s_axil_bresp  (bresp),
    .s_axil_bvalid (bvalid),
    .s_axil_bready (bready_q),
    .s_axil_araddr (araddr_q),
    .s_axil_arprot (arprot_q),
    .s_axil_arvalid(arvalid_q),
    .s_axil_arready(arready),
    .s_axil_rdata  (rdata),
    .s_axil_rresp  (rresp),
    .s_axil_rvalid (rvalid),
    .s_axil_rready (rready_q),
    .qm_csr        (qm_csr_if),
    .dbg_csr       (dbg_csr_if),
    .irq_evt_i     (irq_evt_q),
    .qerr_i        (qerr_q),
    .idle_i        (idle_q),
    .enable_o      (enable),
    .cycle_o       (cycle),
    .irq_o         (irq)
  );
endmodule : amp_syn_csr
