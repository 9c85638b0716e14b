// amp_wdma_tb: unit test wrapper of the write DMA (amp_wdma) for the cocotb bench.
// Instantiates one amp_wr_if per writer port and the DUT, and exposes every port as flat packed
// vectors: port p occupies bits [p*W +: W] of a vector whose per-port field is W bits wide. The
// AXI4 write channels pass through under their AMBA names. PRIORITY_PORTS marks the ports whose
// bursts go ahead of the others (completion records, MSI).
// The AXI4 manager protocol checker (amp_axi4_mgr_chk) watches the write channels, with the
// unused read channels tied idle. No logic of its own: every signal is a wire between the flat
// ports and the interfaces, so the wrapper adds no latency and no handshake of its own.
module amp_wdma_tb
  import amp_pkg::*;
#(
  parameter int unsigned                 NUM_PORTS      = 4,
  parameter int unsigned                 DATA_BYTES     = 32,
  parameter int unsigned                 OUTSTANDING    = 32,
  parameter logic        [NUM_PORTS-1:0] PRIORITY_PORTS = 4'b1100
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // Writer ports: open
  input  logic [                     NUM_PORTS-1:0] open_valid_i,
  output logic [                     NUM_PORTS-1:0] open_ready_o,
  input  logic [          NUM_PORTS*AXI_ADDR_W-1:0] open_addr_i,
  input  logic [               NUM_PORTS*LEN_W-1:0] open_cap_i,
  input  logic [               NUM_PORTS*TAG_W-1:0] open_tag_i,
  // Writer ports: data
  input  logic [                     NUM_PORTS-1:0] dat_valid_i,
  output logic [                     NUM_PORTS-1:0] dat_ready_o,
  input  logic [        NUM_PORTS*DATA_BYTES*8-1:0] dat_data_i,
  input  logic [NUM_PORTS*$clog2(DATA_BYTES+1)-1:0] dat_nbytes_i,
  input  logic [                     NUM_PORTS-1:0] dat_last_i,
  output logic [                     NUM_PORTS-1:0] dat_full_o,
  // Writer ports: status
  output logic [                     NUM_PORTS-1:0] sts_valid_o,
  input  logic [                     NUM_PORTS-1:0] sts_ready_i,
  output logic [               NUM_PORTS*LEN_W-1:0] sts_bytes_o,
  output logic [                     NUM_PORTS-1:0] sts_overflow_o,
  output logic [                     NUM_PORTS-1:0] sts_err_o,
  output logic [                   NUM_PORTS*2-1:0] sts_resp_o,
  // AXI4 manager: write address
  output logic [                      AXI_ID_W-1:0] m_axi_awid,
  output logic [                    AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [                               7:0] m_axi_awlen,
  output logic [                               2:0] m_axi_awsize,
  output logic [                               1:0] m_axi_awburst,
  output logic                                      m_axi_awlock,
  output logic [                               3:0] m_axi_awcache,
  output logic [                               2:0] m_axi_awprot,
  output logic [                               3:0] m_axi_awqos,
  output logic                                      m_axi_awvalid,
  input  logic                                      m_axi_awready,
  // AXI4 manager: write data
  output logic [                  DATA_BYTES*8-1:0] m_axi_wdata,
  output logic [                    DATA_BYTES-1:0] m_axi_wstrb,
  output logic                                      m_axi_wlast,
  output logic                                      m_axi_wvalid,
  input  logic                                      m_axi_wready,
  // AXI4 manager: write response
  input  logic [                      AXI_ID_W-1:0] m_axi_bid,
  input  logic [                               1:0] m_axi_bresp,
  input  logic                                      m_axi_bvalid,
  output logic                                      m_axi_bready,
  // Events: one per burst issued, per port
  output logic [                     NUM_PORTS-1:0] evt_burst_o
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned DATA_W = DATA_BYTES * 8;

  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr_port[NUM_PORTS] (.clk_i(clk_i));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign wr_port[p].open_valid = open_valid_i[p];
    assign open_ready_o[p] = wr_port[p].open_ready;
    assign wr_port[p].open_addr = open_addr_i[p*AXI_ADDR_W+:AXI_ADDR_W];
    assign wr_port[p].open_cap = open_cap_i[p*LEN_W+:LEN_W];
    assign wr_port[p].open_tag = open_tag_i[p*TAG_W+:TAG_W];
    assign wr_port[p].dat_valid = dat_valid_i[p];
    assign dat_ready_o[p] = wr_port[p].dat_ready;
    assign wr_port[p].dat_data = dat_data_i[p*DATA_W+:DATA_W];
    assign wr_port[p].dat_nbytes = dat_nbytes_i[p*CNT_W+:CNT_W];
    assign wr_port[p].dat_last = dat_last_i[p];
    assign dat_full_o[p] = wr_port[p].dat_full;
    assign sts_valid_o[p] = wr_port[p].sts_valid;
    assign wr_port[p].sts_ready = sts_ready_i[p];
    assign sts_bytes_o[p*LEN_W+:LEN_W] = wr_port[p].sts_bytes;
    assign sts_overflow_o[p] = wr_port[p].sts_overflow;
    assign sts_err_o[p] = wr_port[p].sts_err;
    assign sts_resp_o[p*2+:2] = wr_port[p].sts_resp;
  end

  amp_wdma #(
    .NUM_PORTS     (NUM_PORTS),
    .DATA_BYTES    (DATA_BYTES),
    .OUTSTANDING   (OUTSTANDING),
    .PRIORITY_PORTS(PRIORITY_PORTS)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .port         (wr_port),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .evt_burst_o  (evt_burst_o)
  );

  amp_axi4_mgr_chk #(
    .DATA_W        (DATA_W),
    .ID_W          (AXI_ID_W),
    .ADDR_W        (AXI_ADDR_W),
    .RD_OUTSTANDING(1),
    .WR_OUTSTANDING(OUTSTANDING)
  ) u_axi_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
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
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   ('0),
    .araddr ('0),
    .arlen  ('0),
    .arsize ('0),
    .arburst('0),
    .arlock (1'b0),
    .arcache('0),
    .arprot ('0),
    .arqos  ('0),
    .arvalid(1'b0),
    .arready(1'b0),
    .rid    ('0),
    .rdata  ('0),
    .rresp  ('0),
    .rlast  (1'b0),
    .rvalid (1'b0),
    .rready (1'b0)
  );
endmodule : amp_wdma_tb
