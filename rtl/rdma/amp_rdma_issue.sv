// amp_rdma_issue: AR issue of the read DMA.
// Each cycle a round-robin arbiter picks one port among those with a burst request, a free
// credit and room in their burst queue (req_i), provided the AR register slice can take a burst
// and an ID is free. The grant (gnt_o, one-hot, combinational) takes the lowest free ID
// (alloc_o to the free list, gnt_id_o for the burst queue entry and the arrival table) and
// loads the burst into a two-entry AR register slice (amp_skid_buffer), which drives the AXI AR
// channel: one cycle from grant to ARVALID, payload stable until ARREADY. ARSIZE is full width,
// ARBURST INCR, ARCACHE normal non-cacheable bufferable. evt_burst_o[p] pulses one cycle after
// each AR handshake of a port-p burst.
module amp_rdma_issue
  import amp_pkg::*;
  import amp_rdma_pkg::*;
#(
  parameter  int unsigned NUM_PORTS  = 4,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned PORT_W     = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // Burst requests of the ports
  input  logic [ NUM_PORTS-1:0] req_i,
  input  logic [AXI_ADDR_W-1:0] req_addr_i    [NUM_PORTS],
  input  logic [ RD_BEAT_W-1:0] req_beats_m1_i[NUM_PORTS],
  output logic [ NUM_PORTS-1:0] gnt_o,
  output logic [    PORT_W-1:0] gnt_port_o,
  output logic [  AXI_ID_W-1:0] gnt_id_o,
  // ID free list
  input  logic                  id_avail_i,
  input  logic [  AXI_ID_W-1:0] id_i,
  output logic                  alloc_o,
  // AXI4 AR channel
  output logic [  AXI_ID_W-1:0] m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [ AXI_LEN_W-1:0] m_axi_arlen,
  output logic [           2:0] m_axi_arsize,
  output logic [           1:0] m_axi_arburst,
  output logic                  m_axi_arlock,
  output logic [           3:0] m_axi_arcache,
  output logic [           2:0] m_axi_arprot,
  output logic [           3:0] m_axi_arqos,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  // Events
  output logic [ NUM_PORTS-1:0] evt_burst_o
);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_NORMAL_NC_BUF = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [RD_BEAT_W-1:0]  beats_m1;
  } ar_t;

  logic                 slice_ready;
  logic                 can_issue;
  logic [NUM_PORTS-1:0] arb_gnt;
  logic [   PORT_W-1:0] arb_idx;
  logic                 arb_valid;
  ar_t                  ar_in;
  ar_t                  ar_out;
  logic                 issue;
  logic                 ar_fire;
  logic [NUM_PORTS-1:0] evt_q;

  assign can_issue = slice_ready & id_avail_i;
  assign issue = can_issue & arb_valid;

  amp_rr_arb #(
    .N(NUM_PORTS)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (issue),
    .gnt_o      (arb_gnt),
    .gnt_idx_o  (arb_idx),
    .gnt_valid_o(arb_valid)
  );

  assign gnt_o = can_issue ? arb_gnt : '0;
  assign gnt_port_o = arb_idx;
  assign gnt_id_o = id_i;
  assign alloc_o = issue;

  always_comb begin
    ar_in.port     = arb_idx;
    ar_in.id       = id_i;
    ar_in.addr     = '0;
    ar_in.beats_m1 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (arb_gnt[p]) begin
        ar_in.addr     = req_addr_i[p];
        ar_in.beats_m1 = req_beats_m1_i[p];
      end
    end
  end

  amp_skid_buffer #(
    .WIDTH($bits(ar_t))
  ) u_ar_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (issue),
    .in_ready_o (slice_ready),
    .in_data_i  (ar_in),
    .out_valid_o(m_axi_arvalid),
    .out_ready_i(m_axi_arready),
    .out_data_o (ar_out)
  );

  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = AXI_LEN_W'(ar_out.beats_m1);
  assign m_axi_arsize  = 3'($clog2(DATA_BYTES));
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE_NORMAL_NC_BUF;
  assign m_axi_arprot  = AXI_PROT_DATA;
  assign m_axi_arqos   = 4'd0;

  assign ar_fire = m_axi_arvalid & m_axi_arready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      if (ar_fire) begin
        evt_q[ar_out.port] <= 1'b1;
      end
    end
  end

  assign evt_burst_o = evt_q;
endmodule : amp_rdma_issue
