// amp_syn_wdma: flat-port top of the write DMA (amp_wdma, server parameters, the port map of
// amp_top) for unit-by-unit synthesis (syn/config.mk with AMP_UNIT=wdma): the synthesis front
// end cannot take interface ports at the top. For timing only, never simulated: every port is
// registered once (reset included, as the top's reset register per unit does), so that the
// unit's own paths are timed from and to flops, as they are at the top, and not against the
// I/O budget. Each writer port's inputs and outputs are one flat vector each, in the order of
// modport dma. The boundary registers add one cycle each way; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_wdma
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned NUM_CLANES = BRINGUP ? BU_NUM_CLANES : SRV_NUM_CLANES,
  parameter int unsigned NUM_ILANES = BRINGUP ? BU_NUM_ILANES : SRV_NUM_ILANES,
  parameter int unsigned DATA_BYTES = (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W) / 8,
  parameter int unsigned WR_OUTSTANDING = BRINGUP ? BU_WR_OUTSTANDING : SRV_WR_OUTSTANDING,
  // Port map of amp_top: records, MSI (both served ahead of data), encoders, inflate lanes,
  // context saves, compaction, job trace
  localparam int unsigned NUM_WR = 2 + NUM_CLANES + 2 * NUM_ILANES + 2,
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1),
  localparam int unsigned WR_IN_W        = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + DATA_BYTES * 8 +
      CNT_W + 1 + 1,
  localparam int unsigned WR_OUT_W = 1 + 1 + 1 + 1 + LEN_W + 1 + 1 + 2
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // Writer ports: modport dma inputs and outputs, per port
  input  logic [      NUM_WR-1:0][ WR_IN_W-1:0] port_in_i,
  output logic [      NUM_WR-1:0][WR_OUT_W-1:0] port_out_o,
  // AXI4 manager: write address
  output logic [    AXI_ID_W-1:0]               m_axi_awid,
  output logic [  AXI_ADDR_W-1:0]               m_axi_awaddr,
  output logic [   AXI_LEN_W-1:0]               m_axi_awlen,
  output logic [             2:0]               m_axi_awsize,
  output logic [             1:0]               m_axi_awburst,
  output logic                                  m_axi_awlock,
  output logic [             3:0]               m_axi_awcache,
  output logic [             2:0]               m_axi_awprot,
  output logic [             3:0]               m_axi_awqos,
  output logic                                  m_axi_awvalid,
  input  logic                                  m_axi_awready,
  // AXI4 manager: write data
  output logic [DATA_BYTES*8-1:0]               m_axi_wdata,
  output logic [  DATA_BYTES-1:0]               m_axi_wstrb,
  output logic                                  m_axi_wlast,
  output logic                                  m_axi_wvalid,
  input  logic                                  m_axi_wready,
  // AXI4 manager: write response
  input  logic [    AXI_ID_W-1:0]               m_axi_bid,
  input  logic [             1:0]               m_axi_bresp,
  input  logic                                  m_axi_bvalid,
  output logic                                  m_axi_bready,
  // Events
  output logic [      NUM_WR-1:0]               evt_burst_o
);
  localparam logic [NUM_WR-1:0] WR_PRIORITY = NUM_WR'(3);

  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr_if[NUM_WR] (.clk_i(clk_i));

  logic                    rst_q;
  logic                    awready_q;
  logic                    wready_q;
  logic [    AXI_ID_W-1:0] bid_q;
  logic [             1:0] bresp_q;
  logic                    bvalid_q;
  logic [    AXI_ID_W-1:0] awid;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [   AXI_LEN_W-1:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awlock;
  logic [             3:0] awcache;
  logic [             2:0] awprot;
  logic [             3:0] awqos;
  logic                    awvalid;
  logic [DATA_BYTES*8-1:0] wdata;
  logic [  DATA_BYTES-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    bready;
  logic [      NUM_WR-1:0] evt_burst;

  always_ff @(posedge clk_i) begin
    rst_q     <= rst_ni;
    awready_q <= m_axi_awready;
    wready_q  <= m_axi_wready;
    bid_q     <= m_axi_bid;
    bresp_q   <= m_axi_bresp;
    bvalid_q  <= m_axi_bvalid;
  end

  for (genvar p = 0; p < NUM_WR; p++) begin : g_port
    logic [WR_IN_W-1:0] in_q;

    always_ff @(posedge clk_i) begin
      in_q <= port_in_i[p];
    end

    assign {wr_if[p].open_valid, wr_if[p].open_addr, wr_if[p].open_cap, wr_if[p].open_tag,
            wr_if[p].dat_valid, wr_if[p].dat_data, wr_if[p].dat_nbytes, wr_if[p].dat_last,
            wr_if[p].sts_ready} = in_q;

    always_ff @(posedge clk_i) begin
      port_out_o[p] <= {
        wr_if[p].open_ready,
        wr_if[p].dat_ready,
        wr_if[p].dat_full,
        wr_if[p].sts_valid,
        wr_if[p].sts_bytes,
        wr_if[p].sts_overflow,
        wr_if[p].sts_err,
        wr_if[p].sts_resp
      };
    end
  end

  always_ff @(posedge clk_i) begin
    m_axi_awid    <= awid;
    m_axi_awaddr  <= awaddr;
    m_axi_awlen   <= awlen;
    m_axi_awsize  <= awsize;
    m_axi_awburst <= awburst;
    m_axi_awlock  <= awlock;
    m_axi_awcache <= awcache;
    m_axi_awprot  <= awprot;
    m_axi_awqos   <= awqos;
    m_axi_awvalid <= awvalid;
    m_axi_wdata   <= wdata;
    m_axi_wstrb   <= wstrb;
    m_axi_wlast   <= wlast;
    m_axi_wvalid  <= wvalid;
    m_axi_bready  <= bready;
    evt_burst_o   <= evt_burst;
  end

  amp_wdma #(
    .NUM_PORTS     (NUM_WR),
    .DATA_BYTES    (DATA_BYTES),
    .OUTSTANDING   (WR_OUTSTANDING),
    .PRIORITY_PORTS(WR_PRIORITY)
  ) u_wdma (
    .clk_i        (clk_i),
    .rst_ni       (rst_q),
    .port         (wr_if),
    .m_axi_awid   (awid),
    .m_axi_awaddr (awaddr),
    .m_axi_awlen  (awlen),
    .m_axi_awsize (awsize),
    .m_axi_awburst(awburst),
    .m_axi_awlock (awlock),
    .m_axi_awcache(awcache),
    .m_axi_awprot (awprot),
    .m_axi_awqos  (awqos),
    .m_axi_awvalid(awvalid),
    .m_axi_awready(awready_q),
    .m_axi_wdata  (wdata),
    .m_axi_wstrb  (wstrb),
    .m_axi_wlast  (wlast),
    .m_axi_wvalid (wvalid),
    .m_axi_wready (wready_q),
    .m_axi_bid    (bid_q),
    .m_axi_bresp  (bresp_q),
    .m_axi_bvalid (bvalid_q),
    .m_axi_bready (bready),
    .evt_burst_o  (evt_burst)
  );
endmodule : amp_syn_wdma
