// amp_syn_rdma: flat-port top of the read DMA (amp_rdma, server parameters, the port map and
// credit shares of amp_top) for unit-by-unit synthesis (syn/config.mk with AMP_UNIT=rdma): the
// synthesis front end cannot take interface ports at the top. For timing only, never simulated:
// every port is registered once (reset included, as the top's reset register per unit does),
// so that the unit's own paths are timed from and to flops, as they are at the top, and not
// against the I/O budget. Each requester port's inputs and outputs are one flat vector each,
// in the order of modport dma. The boundary registers add one cycle each way; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_rdma
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter  bit          BRINGUP        = 1'b1,
`else
  parameter  bit          BRINGUP        = 1'b0,
`endif
  parameter  int unsigned NUM_CLANES     = BRINGUP ? BU_NUM_CLANES : SRV_NUM_CLANES,
  parameter  int unsigned NUM_ILANES     = BRINGUP ? BU_NUM_ILANES : SRV_NUM_ILANES,
  parameter  int unsigned DATA_BYTES     = (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W) / 8,
  parameter  int unsigned RD_OUTSTANDING = BRINGUP ? BU_RD_OUTSTANDING : SRV_RD_OUTSTANDING,
  // Port map of amp_top: descriptor fetch, feeders, inflate lanes, encoder re-reads, context
  // restores, compaction read-back
  localparam int unsigned NUM_RD         = 1 + 2 * NUM_CLANES + 2 * NUM_ILANES + 1,
  localparam int unsigned CNT_W          = $clog2(DATA_BYTES + 1),
  localparam int unsigned RD_IN_W        = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + 16 + LEN_W + 1 + 1,
  localparam int unsigned RD_OUT_W       = 1 + 1 + DATA_BYTES * 8 + CNT_W + 1 + 1 + 2 + 1
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // Requester ports: modport dma inputs and outputs, per port
  input  logic [      NUM_RD-1:0][ RD_IN_W-1:0] port_in_i,
  output logic [      NUM_RD-1:0][RD_OUT_W-1:0] port_out_o,
  input  logic [      NUM_RD-1:0]               pool_hold_i,
  // AXI4 manager, AR channel
  output logic [             5:0]               m_axi_arid,
  output logic [            47:0]               m_axi_araddr,
  output logic [             7:0]               m_axi_arlen,
  output logic [             2:0]               m_axi_arsize,
  output logic [             1:0]               m_axi_arburst,
  output logic                                  m_axi_arlock,
  output logic [             3:0]               m_axi_arcache,
  output logic [             2:0]               m_axi_arprot,
  output logic [             3:0]               m_axi_arqos,
  output logic                                  m_axi_arvalid,
  input  logic                                  m_axi_arready,
  // AXI4 manager, R channel
  input  logic [             5:0]               m_axi_rid,
  input  logic [DATA_BYTES*8-1:0]               m_axi_rdata,
  input  logic [             1:0]               m_axi_rresp,
  input  logic                                  m_axi_rlast,
  input  logic                                  m_axi_rvalid,
  output logic                                  m_axi_rready,
  // Events
  output logic [      NUM_RD-1:0]               evt_burst_o
);
  // Credit shares as amp_top sets them (its comment gives the reasons): reserved minimum per
  // port kind, cap = minimum + shared pool.
  typedef int unsigned rd_share_t[NUM_RD];

  localparam int unsigned RD_ILANE0 = 1 + NUM_CLANES;
  localparam int unsigned RD_ENC0 = RD_ILANE0 + NUM_ILANES;
  localparam int unsigned RD_CTX0 = RD_ENC0 + NUM_CLANES;
  localparam int unsigned RD_COMP = RD_CTX0 + NUM_ILANES;
  localparam bit RD_LARGE = (RD_OUTSTANDING >= 32);
  localparam int unsigned RD_MIN_QM = RD_LARGE ? 2 : 0;
  localparam int unsigned RD_MIN_FEED = (RD_OUTSTANDING / 9 > 0) ? RD_OUTSTANDING / 9 : 1;
  localparam int unsigned RD_MIN_ILANE = RD_LARGE ? RD_OUTSTANDING / 16 : 0;
  localparam int unsigned RD_MIN_ENC = RD_LARGE ? 2 : 1;
  localparam int unsigned RD_MIN_CTX = RD_LARGE ? 1 : 0;
  localparam int unsigned RD_MIN_COMP = 1;
  localparam int unsigned RD_MIN_SUM = RD_MIN_QM + NUM_CLANES * (RD_MIN_FEED + RD_MIN_ENC) +
      NUM_ILANES * (RD_MIN_ILANE + RD_MIN_CTX) + RD_MIN_COMP;
  localparam int unsigned RD_POOL = (RD_MIN_SUM < RD_OUTSTANDING) ? RD_OUTSTANDING - RD_MIN_SUM : 0;

  function automatic rd_share_t rd_mins();
    rd_share_t m;
    for (int unsigned p = 0; p < NUM_RD; p++) begin
      if (p == 0) m[p] = RD_MIN_QM;
      else if (p < RD_ILANE0) m[p] = RD_MIN_FEED;
      else if (p < RD_ENC0) m[p] = RD_MIN_ILANE;
      else if (p < RD_CTX0) m[p] = RD_MIN_ENC;
      else if (p < RD_COMP) m[p] = RD_MIN_CTX;
      else m[p] = RD_MIN_COMP;
    end
    return m;
  endfunction

  function automatic rd_share_t rd_caps();
    rd_share_t m;
    rd_share_t c;
    m = rd_mins();
    for (int unsigned p = 0; p < NUM_RD; p++) begin
      c[p] = m[p] + RD_POOL;
    end
    return c;
  endfunction

  localparam rd_share_t RD_MIN = rd_mins();
  localparam rd_share_t RD_CAP = rd_caps();

  // Ports that take gather commands, as in amp_top: the feeders, the inflate lanes and the
  // encoders' re-reads (not the descriptor fetch, context restores or compaction read-back).
  typedef bit rd_flag_t[NUM_RD];

  function automatic rd_flag_t rd_gathers();
    rd_flag_t g;
    for (int unsigned p = 0; p < NUM_RD; p++) begin
      g[p] = (p != 0) && (p < RD_CTX0);
    end
    return g;
  endfunction

  localparam rd_flag_t RD_GATHER = rd_gathers();

  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd_if[NUM_RD] (.clk_i(clk_i));

  logic                    rst_q;
  logic [      NUM_RD-1:0] pool_hold_q;
  logic                    arready_q;
  logic [             5:0] rid_q;
  logic [DATA_BYTES*8-1:0] rdata_q;
  logic [             1:0] rresp_q;
  logic                    rlast_q;
  logic                    rvalid_q;
  logic [             5:0] arid;
  logic [            47:0] araddr;
  logic [             7:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    arlock;
  logic [             3:0] arcache;
  logic [             2:0] arprot;
  logic [             3:0] arqos;
  logic                    arvalid;
  logic                    rready;
  logic [      NUM_RD-1:0] evt_burst;

  always_ff @(posedge clk_i) begin
    rst_q       <= rst_ni;
    pool_hold_q <= pool_hold_i;
    arready_q   <= m_axi_arready;
    rid_q       <= m_axi_rid;
    rdata_q     <= m_axi_rdata;
    rresp_q     <= m_axi_rresp;
    rlast_q     <= m_axi_rlast;
    rvalid_q    <= m_axi_rvalid;
  end

  for (genvar p = 0; p < NUM_RD; p++) begin : g_port
    logic [RD_IN_W-1:0] in_q;

    always_ff @(posedge clk_i) begin
      in_q <= port_in_i[p];
    end

    assign {rd_if[p].cmd_valid, rd_if[p].cmd_addr, rd_if[p].cmd_len, rd_if[p].cmd_tag,
            rd_if[p].cmd_gather, rd_if[p].cmd_gather_cnt, rd_if[p].cmd_skip, rd_if[p].rsp_ready,
            rd_if[p].abort} = in_q;

    always_ff @(posedge clk_i) begin
      port_out_o[p] <= {
        rd_if[p].cmd_ready,
        rd_if[p].rsp_valid,
        rd_if[p].rsp_data,
        rd_if[p].rsp_nbytes,
        rd_if[p].rsp_last,
        rd_if[p].rsp_err,
        rd_if[p].rsp_resp,
        rd_if[p].idle
      };
    end
  end

  always_ff @(posedge clk_i) begin
    m_axi_arid    <= arid;
    m_axi_araddr  <= araddr;
    m_axi_arlen   <= arlen;
    m_axi_arsize  <= arsize;
    m_axi_arburst <= arburst;
    m_axi_arlock  <= arlock;
    m_axi_arcache <= arcache;
    m_axi_arprot  <= arprot;
    m_axi_arqos   <= arqos;
    m_axi_arvalid <= arvalid;
    m_axi_rready  <= rready;
    evt_burst_o   <= evt_burst;
  end

  amp_rdma #(
    .NUM_PORTS  (NUM_RD),
    .DATA_BYTES (DATA_BYTES),
    .OUTSTANDING(RD_OUTSTANDING),
    .PORT_MIN   (RD_MIN),
    .PORT_CAP   (RD_CAP),
    .PORT_GATHER(RD_GATHER)
  ) u_rdma (
    .clk_i        (clk_i),
    .rst_ni       (rst_q),
    .port         (rd_if),
    .pool_hold_i  (pool_hold_q),
    .m_axi_arid   (arid),
    .m_axi_araddr (araddr),
    .m_axi_arlen  (arlen),
    .m_axi_arsize (arsize),
    .m_axi_arburst(arburst),
    .m_axi_arlock (arlock),
    .m_axi_arcache(arcache),
    .m_axi_arprot (arprot),
    .m_axi_arqos  (arqos),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready_q),
    .m_axi_rid    (rid_q),
    .m_axi_rdata  (rdata_q),
    .m_axi_rresp  (rresp_q),
    .m_axi_rlast  (rlast_q),
    .m_axi_rvalid (rvalid_q),
    .m_axi_rready (rready),
    .evt_burst_o  (evt_burst)
  );
endmodule : amp_syn_rdma
