// amp_csr: register unit top. AXI4-Lite subordinate on reg_clk (amp_csr_axil), one access at a
// time across amp_cdc_handshake to the register file on core_clk (amp_csr_regfile), which holds
// the global registers and forwards mapped queue-window accesses to the queue manager over
// amp_csr_if (qm_csr) and mapped debug-window accesses to the debug and performance unit
// (dbg_csr). amp_csr_rst_hs on each side resets both halves of the crossing when either
// domain is reset, each half's outgoing toggle only once the other half is held in reset; an
// access cut by such a reset, or made while the crossing is in reset, is answered SLVERR.
// Latency: about 7 reg_clk cycles (35 ns with core_clk at 500 MHz) from the address handshake
// to BVALID/RVALID for a global register; a forwarded access adds its target's latency.
// Handshakes: AXI4-Lite valid/ready (AW and W in either order); amp_csr_if valid/ready request
// with one response pulse, at most one outstanding. irq_o, enable_o and cycle_o come from flops.
module amp_csr
  import amp_pkg::*;
#(
  parameter int unsigned NUM_CLANES     = SRV_NUM_CLANES,
  parameter int unsigned CLANE_BYTES    = SRV_CLANE_BYTES,
  parameter int unsigned NUM_ILANES     = SRV_NUM_ILANES,
  parameter int unsigned NUM_QUEUES     = SRV_NUM_QUEUES,
  parameter int unsigned AXI_DATA_W     = SRV_AXI_DATA_W,
  parameter int unsigned HASH_BANKS     = SRV_HASH_BANKS,
  parameter int unsigned HASH_BUCKETS   = SRV_HASH_BUCKETS,
  parameter int unsigned CWIN_BYTES     = SRV_CWIN_BYTES,
  parameter int unsigned TOKBUF_DEPTH   = SRV_TOKBUF_DEPTH,
  parameter int unsigned RD_OUTSTANDING = SRV_RD_OUTSTANDING,
  parameter int unsigned WR_OUTSTANDING = SRV_WR_OUTSTANDING,
  parameter int unsigned NUM_COUNTERS   = SRV_NUM_COUNTERS
) (
  // Register clock domain (reset already synchronized)
  input logic reg_clk_i,
  input logic reg_rst_ni,
  // Core clock domain (reset already synchronized)
  input logic core_clk_i,
  input logic core_rst_ni,
  // AXI4-Lite subordinate (reg_clk): write address
  input logic [15:0] s_axil_awaddr,
  input logic [2:0] s_axil_awprot,
  input logic s_axil_awvalid,
  output logic s_axil_awready,
  // AXI4-Lite subordinate (reg_clk): write data
  input logic [31:0] s_axil_wdata,
  input logic [3:0] s_axil_wstrb,
  input logic s_axil_wvalid,
  output logic s_axil_wready,
  // AXI4-Lite subordinate (reg_clk): write response
  output logic [1:0] s_axil_bresp,
  output logic s_axil_bvalid,
  input logic s_axil_bready,
  // AXI4-Lite subordinate (reg_clk): read address
  input logic [15:0] s_axil_araddr,
  input logic [2:0] s_axil_arprot,
  input logic s_axil_arvalid,
  output logic s_axil_arready,
  // AXI4-Lite subordinate (reg_clk): read data
  output logic [31:0] s_axil_rdata,
  output logic [1:0] s_axil_rresp,
  output logic s_axil_rvalid,
  input logic s_axil_rready,
  // Queue-register window to the queue manager (core_clk)
  amp_csr_if.host qm_csr,
  // Debug and performance window to the debug unit (core_clk)
  amp_csr_if.host dbg_csr,
  // Status from the units (core_clk)
  input logic [IRQ_W-1:0] irq_evt_i,  // one-cycle events that set IRQ_STATUS bits
  input logic [MAX_QUEUES-1:0] qerr_i,  // QSTATUS.ERROR of each queue (level)
  input logic idle_i,  // STATUS.IDLE
  // Control to the units (core_clk)
  output logic enable_o,  // CONTROL.ENABLE
  output logic [8:0] best_nice_o,  // BEST_NICE.NICE_LEN (level best)
  output logic [8:0] best_good_o,  // BEST_GOOD.GOOD_LEN (level best)
  output logic [63:0] cycle_o,  // core cycle counter, for time stamps
  output logic irq_o  // wired interrupt (level, from a flop)
);
  // ---------------------------------------------------------------------------------------------
  // Parameter checks and configuration words
  // ---------------------------------------------------------------------------------------------
  // Elaboration-time checks: each failing condition stops elaboration with its message.
  function automatic bit is_pow2(input int unsigned v);
    return (v != 0) && ((v & (v - 1)) == 0);
  endfunction

  localparam bit NUM_CLANES_OK = (NUM_CLANES >= 1) && (NUM_CLANES <= 4);
  localparam bit CLANE_BYTES_OK = (CLANE_BYTES == 4) || (CLANE_BYTES == 8);
  localparam bit NUM_ILANES_OK = (NUM_ILANES >= 1) && (NUM_ILANES <= 2);
  localparam bit NUM_QUEUES_OK = (NUM_QUEUES >= 1) && (NUM_QUEUES <= MAX_QUEUES);
  localparam bit AXI_DATA_W_OK = (AXI_DATA_W == 128) || (AXI_DATA_W == 256);
  localparam bit HASH_BANKS_POW2 = is_pow2(HASH_BANKS);
  localparam bit HASH_BANKS_RANGE = (HASH_BANKS >= 2) && (HASH_BANKS <= 16);
  localparam bit HASH_BANKS_OK = HASH_BANKS_POW2 && HASH_BANKS_RANGE;
  localparam bit HASH_BUCKETS_POW2 = is_pow2(HASH_BUCKETS);
  localparam bit HASH_BUCKETS_RANGE = (HASH_BUCKETS >= HASH_BANKS) && (HASH_BUCKETS <= 4096);
  localparam bit HASH_BUCKETS_OK = HASH_BUCKETS_POW2 && HASH_BUCKETS_RANGE;
  localparam bit CWIN_BYTES_POW2 = is_pow2(CWIN_BYTES);
  localparam bit CWIN_BYTES_RANGE = (CWIN_BYTES >= 256) && (CWIN_BYTES <= MAX_DISTANCE);
  localparam bit CWIN_BYTES_OK = CWIN_BYTES_POW2 && CWIN_BYTES_RANGE;
  localparam bit TOKBUF_DEPTH_POW2 = is_pow2(TOKBUF_DEPTH);
  localparam bit TOKBUF_DEPTH_RANGE = (TOKBUF_DEPTH >= 16) && (TOKBUF_DEPTH <= 16384);
  localparam bit TOKBUF_DEPTH_OK = TOKBUF_DEPTH_POW2 && TOKBUF_DEPTH_RANGE;
  localparam bit RD_OUTSTANDING_OK = (RD_OUTSTANDING >= 1) && (RD_OUTSTANDING <= 64);
  localparam bit WR_OUTSTANDING_OK = (WR_OUTSTANDING >= 1) && (WR_OUTSTANDING <= 64);
  localparam bit NUM_COUNTERS_OK = (NUM_COUNTERS >= 1) && (NUM_COUNTERS <= 48);

  if (!NUM_CLANES_OK) begin : g_bad_num_clanes
    $error("amp_csr: NUM_CLANES must be 1 to 4");
  end
  if (!CLANE_BYTES_OK) begin : g_bad_clane_bytes
    $error("amp_csr: CLANE_BYTES must be 4 or 8");
  end
  if (!NUM_ILANES_OK) begin : g_bad_num_ilanes
    $error("amp_csr: NUM_ILANES must be 1 to 2");
  end
  if (!NUM_QUEUES_OK) begin : g_bad_num_queues
    $error("amp_csr: NUM_QUEUES must be 1 to 64");
  end
  if (!AXI_DATA_W_OK) begin : g_bad_axi_data_w
    $error("amp_csr: AXI_DATA_W must be 128 or 256");
  end
  if (!HASH_BANKS_OK) begin : g_bad_hash_banks
    $error("amp_csr: HASH_BANKS must be a power of two from 2 to 16");
  end
  if (!HASH_BUCKETS_OK) begin : g_bad_hash_buckets
    $error("amp_csr: HASH_BUCKETS must be a power of two from HASH_BANKS to 4096");
  end
  if (!CWIN_BYTES_OK) begin : g_bad_cwin_bytes
    $error("amp_csr: CWIN_BYTES must be a power of two from 256 to 32768");
  end
  if (!TOKBUF_DEPTH_OK) begin : g_bad_tokbuf_depth
    $error("amp_csr: TOKBUF_DEPTH must be a power of two from 16 to 16384");
  end
  if (!RD_OUTSTANDING_OK) begin : g_bad_rd_outstanding
    $error("amp_csr: RD_OUTSTANDING must be 1 to 64");
  end
  if (!WR_OUTSTANDING_OK) begin : g_bad_wr_outstanding
    $error("amp_csr: WR_OUTSTANDING must be 1 to 64");
  end
  if (!NUM_COUNTERS_OK) begin : g_bad_num_counters
    $error("amp_csr: NUM_COUNTERS must be 1 to 48");
  end

  localparam logic [31:0] CONFIG0_WORD = {
    8'(NUM_QUEUES), 8'(NUM_ILANES), 8'(CLANE_BYTES), 8'(NUM_CLANES)
  };
  localparam logic [31:0] CONFIG1_WORD = {8'(WR_OUTSTANDING), 8'(RD_OUTSTANDING), 16'(AXI_DATA_W)};
  localparam logic [31:0] CONFIG2_WORD = {
    8'($clog2(TOKBUF_DEPTH)), 8'($clog2(CWIN_BYTES)), 8'(HASH_BANKS), 8'($clog2(HASH_BUCKETS))
  };

  // Crossing payloads: request {we, addr, wdata, wstrb}, response {rdata, resp}.
  localparam int unsigned XREQ_W = 1 + CSR_ADDR_W + CSR_DATA_W + CSR_STRB_W;
  localparam int unsigned XRSP_W = CSR_DATA_W + 2;

  // ---------------------------------------------------------------------------------------------
  // Reset handshake of the crossing
  // ---------------------------------------------------------------------------------------------
  logic reg_rst_req;
  logic reg_rst_ack;
  logic reg_half_rst_n;
  logic reg_peer_held;
  logic core_rst_req;
  logic core_rst_ack;
  logic core_half_rst_n;
  logic core_peer_held;
  logic reg_tgl_rst_n;
  logic core_tgl_rst_n;

  amp_csr_rst_hs u_rst_hs_reg (
    .clk_i      (reg_clk_i),
    .rst_ni     (reg_rst_ni),
    .req_o      (reg_rst_req),
    .peer_req_i (core_rst_req),
    .ack_o      (reg_rst_ack),
    .peer_ack_i (core_rst_ack),
    .half_rst_no(reg_half_rst_n),
    .peer_held_o(reg_peer_held)
  );

  amp_csr_rst_hs u_rst_hs_core (
    .clk_i      (core_clk_i),
    .rst_ni     (core_rst_ni),
    .req_o      (core_rst_req),
    .peer_req_i (reg_rst_req),
    .ack_o      (core_rst_ack),
    .peer_ack_i (reg_rst_ack),
    .half_rst_no(core_half_rst_n),
    .peer_held_o(core_peer_held)
  );

  // Each half's outgoing toggle is reset only while the other half is held in reset.
  assign reg_tgl_rst_n  = ~reg_peer_held;
  assign core_tgl_rst_n = ~core_peer_held;

  // ---------------------------------------------------------------------------------------------
  // AXI4-Lite subordinate (reg_clk)
  // ---------------------------------------------------------------------------------------------
  logic                  xreq_valid;
  logic                  xreq_ready;
  logic                  xreq_we;
  logic [CSR_ADDR_W-1:0] xreq_addr;
  logic [CSR_DATA_W-1:0] xreq_wdata;
  logic [CSR_STRB_W-1:0] xreq_wstrb;
  logic                  xrsp_valid;
  logic [CSR_DATA_W-1:0] xrsp_rdata;
  logic [           1:0] xrsp_resp;

  amp_csr_axil u_axil (
    .clk_i         (reg_clk_i),
    .rst_ni        (reg_rst_ni),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .xing_up_i     (reg_half_rst_n),
    .req_valid_o   (xreq_valid),
    .req_ready_i   (xreq_ready),
    .req_we_o      (xreq_we),
    .req_addr_o    (xreq_addr),
    .req_wdata_o   (xreq_wdata),
    .req_wstrb_o   (xreq_wstrb),
    .rsp_valid_i   (xrsp_valid),
    .rsp_rdata_i   (xrsp_rdata),
    .rsp_resp_i    (xrsp_resp)
  );

  // ---------------------------------------------------------------------------------------------
  // Crossing reg_clk -> core_clk
  // ---------------------------------------------------------------------------------------------
  logic [    XREQ_W-1:0] src_req_data;
  logic [    XRSP_W-1:0] src_rsp_data;
  logic                  dst_req_valid;
  logic [    XREQ_W-1:0] dst_req_data;
  logic                  dst_rsp_valid;
  logic [    XRSP_W-1:0] dst_rsp_data;
  logic                  core_req_we;
  logic [CSR_ADDR_W-1:0] core_req_addr;
  logic [CSR_DATA_W-1:0] core_req_wdata;
  logic [CSR_STRB_W-1:0] core_req_wstrb;
  logic [CSR_DATA_W-1:0] core_rsp_rdata;
  logic [           1:0] core_rsp_resp;

  assign src_req_data = {xreq_we, xreq_addr, xreq_wdata, xreq_wstrb};
  assign {xrsp_rdata, xrsp_resp} = src_rsp_data;

  amp_cdc_handshake #(
    .REQ_W(XREQ_W),
    .RSP_W(XRSP_W)
  ) u_cdc (
    .src_clk_i      (reg_clk_i),
    .src_rst_ni     (reg_half_rst_n),
    .src_tgl_rst_ni (reg_tgl_rst_n),
    .src_req_valid_i(xreq_valid),
    .src_req_ready_o(xreq_ready),
    .src_req_data_i (src_req_data),
    .src_rsp_valid_o(xrsp_valid),
    .src_rsp_data_o (src_rsp_data),
    .dst_clk_i      (core_clk_i),
    .dst_rst_ni     (core_half_rst_n),
    .dst_tgl_rst_ni (core_tgl_rst_n),
    .dst_req_valid_o(dst_req_valid),
    .dst_req_data_o (dst_req_data),
    .dst_rsp_valid_i(dst_rsp_valid),
    .dst_rsp_data_i (dst_rsp_data)
  );

  assign {core_req_we, core_req_addr, core_req_wdata, core_req_wstrb} = dst_req_data;
  assign dst_rsp_data = {core_rsp_rdata, core_rsp_resp};

  // ---------------------------------------------------------------------------------------------
  // Register file (core_clk)
  // ---------------------------------------------------------------------------------------------
  amp_csr_regfile #(
    .NUM_QUEUES  (NUM_QUEUES),
    .NUM_COUNTERS(NUM_COUNTERS),
    .CONFIG0_WORD(CONFIG0_WORD),
    .CONFIG1_WORD(CONFIG1_WORD),
    .CONFIG2_WORD(CONFIG2_WORD)
  ) u_regfile (
    .clk_i      (core_clk_i),
    .rst_ni     (core_rst_ni),
    .half_rst_ni(core_half_rst_n),
    .req_valid_i(dst_req_valid),
    .req_we_i   (core_req_we),
    .req_addr_i (core_req_addr),
    .req_wdata_i(core_req_wdata),
    .req_wstrb_i(core_req_wstrb),
    .rsp_valid_o(dst_rsp_valid),
    .rsp_rdata_o(core_rsp_rdata),
    .rsp_resp_o (core_rsp_resp),
    .qm_csr     (qm_csr),
    .dbg_csr    (dbg_csr),
    .irq_evt_i  (irq_evt_i),
    .qerr_i     (qerr_i),
    .idle_i     (idle_i),
    .enable_o   (enable_o),
    .best_nice_o(best_nice_o),
    .best_good_o(best_good_o),
    .cycle_o    (cycle_o),
    .irq_o      (irq_o)
  );
endmodule : amp_csr
