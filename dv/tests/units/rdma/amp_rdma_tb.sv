// amp_rdma_tb: unit test wrapper of the read DMA (amp_rdma) for the cocotb bench.
// Instantiates one amp_rd_if per requester port and the DUT, and exposes every port as flat
// packed vectors: port p occupies bits [p*W +: W] of a vector whose per-port field is W bits
// wide. The AXI4 read channels pass through under their AMBA names. PORT_BURSTS_V carries the
// per-port cap of outstanding bursts, PORT_MIN_V the reserved minimum (default: the cap, a fixed
// share per port), 8 bits per port, port 0 in the low bits. cmd_skip_i reaches the ports only
// with SKIP_EN = 1 (a bench that does not drive it leaves SKIP_EN at 0 and the skip at zero).
// The AXI4 manager protocol checker (amp_axi4_mgr_chk) watches the read channels, with the
// unused write channels tied idle. No logic of its own: every signal is a wire between the flat
// ports and the interfaces, so the wrapper adds no latency and no handshake of its own.
module amp_rdma_tb
  import amp_pkg::*;
#(
  parameter int unsigned                   NUM_PORTS     = 4,
  parameter int unsigned                   DATA_BYTES    = 32,
  parameter int unsigned                   OUTSTANDING   = 64,
  parameter logic        [NUM_PORTS*8-1:0] PORT_BURSTS_V = {8'd8, 8'd8, 8'd16, 8'd32},
  parameter logic        [NUM_PORTS*8-1:0] PORT_MIN_V    = PORT_BURSTS_V,
  parameter bit                            SKIP_EN       = 1'b0
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // Requester ports: command
  input  logic [                     NUM_PORTS-1:0] cmd_valid_i,
  output logic [                     NUM_PORTS-1:0] cmd_ready_o,
  input  logic [          NUM_PORTS*AXI_ADDR_W-1:0] cmd_addr_i,
  input  logic [               NUM_PORTS*LEN_W-1:0] cmd_len_i,
  input  logic [               NUM_PORTS*TAG_W-1:0] cmd_tag_i,
  input  logic [                     NUM_PORTS-1:0] cmd_gather_i,
  input  logic [                  NUM_PORTS*16-1:0] cmd_gather_cnt_i,
  input  logic [               NUM_PORTS*LEN_W-1:0] cmd_skip_i,
  // Requester ports: in-order return
  output logic [                     NUM_PORTS-1:0] rsp_valid_o,
  input  logic [                     NUM_PORTS-1:0] rsp_ready_i,
  output logic [        NUM_PORTS*DATA_BYTES*8-1:0] rsp_data_o,
  output logic [NUM_PORTS*$clog2(DATA_BYTES+1)-1:0] rsp_nbytes_o,
  output logic [                     NUM_PORTS-1:0] rsp_last_o,
  output logic [                     NUM_PORTS-1:0] rsp_err_o,
  output logic [                   NUM_PORTS*2-1:0] rsp_resp_o,
  // Requester ports: abort and idle
  input  logic [                     NUM_PORTS-1:0] abort_i,
  output logic [                     NUM_PORTS-1:0] idle_o,
  // AXI4 manager: read address
  output logic [                      AXI_ID_W-1:0] m_axi_arid,
  output logic [                    AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [                               7:0] m_axi_arlen,
  output logic [                               2:0] m_axi_arsize,
  output logic [                               1:0] m_axi_arburst,
  output logic                                      m_axi_arlock,
  output logic [                               3:0] m_axi_arcache,
  output logic [                               2:0] m_axi_arprot,
  output logic [                               3:0] m_axi_arqos,
  output logic                                      m_axi_arvalid,
  input  logic                                      m_axi_arready,
  // AXI4 manager: read data
  input  logic [                      AXI_ID_W-1:0] m_axi_rid,
  input  logic [                  DATA_BYTES*8-1:0] m_axi_rdata,
  input  logic [                               1:0] m_axi_rresp,
  input  logic                                      m_axi_rlast,
  input  logic                                      m_axi_rvalid,
  output logic                                      m_axi_rready,
  // Events: one per burst issued, per port
  output logic [                     NUM_PORTS-1:0] evt_burst_o
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned DATA_W = DATA_BYTES * 8;

  typedef int unsigned port_bursts_t[NUM_PORTS];

  function automatic port_bursts_t unpack_bursts(input logic [NUM_PORTS*8-1:0] v);
    port_bursts_t shares;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      shares[p] = int'(v[p*8+:8]);
    end
    return shares;
  endfunction

  localparam port_bursts_t PORT_CAP = unpack_bursts(PORT_BURSTS_V);
  localparam port_bursts_t PORT_MIN = unpack_bursts(PORT_MIN_V);

  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd_port[NUM_PORTS] (.clk_i(clk_i));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign rd_port[p].cmd_valid = cmd_valid_i[p];
    assign cmd_ready_o[p] = rd_port[p].cmd_ready;
    assign rd_port[p].cmd_addr = cmd_addr_i[p*AXI_ADDR_W+:AXI_ADDR_W];
    assign rd_port[p].cmd_len = cmd_len_i[p*LEN_W+:LEN_W];
    assign rd_port[p].cmd_tag = cmd_tag_i[p*TAG_W+:TAG_W];
    assign rd_port[p].cmd_gather = cmd_gather_i[p];
    assign rd_port[p].cmd_gather_cnt = cmd_gather_cnt_i[p*16+:16];
    assign rd_port[p].cmd_skip = SKIP_EN ? cmd_skip_i[p*LEN_W+:LEN_W] : '0;
    assign rsp_valid_o[p] = rd_port[p].rsp_valid;
    assign rd_port[p].rsp_ready = rsp_ready_i[p];
    assign rsp_data_o[p*DATA_W+:DATA_W] = rd_port[p].rsp_data;
    assign rsp_nbytes_o[p*CNT_W+:CNT_W] = rd_port[p].rsp_nbytes;
    assign rsp_last_o[p] = rd_port[p].rsp_last;
    assign rsp_err_o[p] = rd_port[p].rsp_err;
    assign rsp_resp_o[p*2+:2] = rd_port[p].rsp_resp;
    assign rd_port[p].abort = abort_i[p];
    assign idle_o[p] = rd_port[p].idle;
  end

  amp_rdma #(
    .NUM_PORTS  (NUM_PORTS),
    .DATA_BYTES (DATA_BYTES),
    .OUTSTANDING(OUTSTANDING),
    .PORT_MIN   (PORT_MIN),
    .PORT_CAP   (PORT_CAP)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .port         (rd_port),
    .pool_hold_i  ('0),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .evt_burst_o  (evt_burst_o)
  );

  amp_axi4_mgr_chk #(
    .DATA_W        (DATA_W),
    .ID_W          (AXI_ID_W),
    .ADDR_W        (AXI_ADDR_W),
    .RD_OUTSTANDING(OUTSTANDING),
    .WR_OUTSTANDING(1)
  ) u_axi_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   ('0),
    .awaddr ('0),
    .awlen  ('0),
    .awsize ('0),
    .awburst('0),
    .awlock (1'b0),
    .awcache('0),
    .awprot ('0),
    .awqos  ('0),
    .awvalid(1'b0),
    .awready(1'b0),
    .wdata  ('0),
    .wstrb  ('0),
    .wlast  (1'b0),
    .wvalid (1'b0),
    .wready (1'b0),
    .bid    ('0),
    .bresp  ('0),
    .bvalid (1'b0),
    .bready (1'b0),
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
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
  );
endmodule : amp_rdma_tb
