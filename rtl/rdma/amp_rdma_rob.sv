// amp_rdma_rob: reorder buffer of the read DMA.
// R side: m_axi_rready is high in every cycle after reset (space for every beat of every
// allocated burst is reserved). Each R beat is registered, then its ID's row of the arrival
// table is read and updated and an OKAY beat is written to the RAM at {ID, beat}; beats after
// an error beat of the same burst are not written. The table row of an ID is cleared when the
// ID is allocated (alloc_i); the RAM word and the table update of a beat land at the same clock
// edge, so a beat counted in the table is always readable.
// Read side: a round-robin arbiter grants one return item per cycle among the ports (rreq_i);
// the grant (rgnt_o, combinational) is registered with the item, the RAM is read in the next
// cycle when the item needs data, and the item leaves on s1_* two cycles after the grant with
// the RAM word. The pipeline never stalls: ports request only when they can take the item.
module amp_rdma_rob
  import amp_pkg::*;
  import amp_rdma_pkg::*;
#(
  parameter  int unsigned NUM_PORTS   = 4,
  parameter  int unsigned DATA_BYTES  = 32,
  parameter  int unsigned OUTSTANDING = 64,
  localparam int unsigned PORT_W      = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned IDX_W       = (OUTSTANDING > 1) ? $clog2(OUTSTANDING) : 1
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  // AXI4 R channel
  input  logic        [    AXI_ID_W-1:0] m_axi_rid,
  input  logic        [DATA_BYTES*8-1:0] m_axi_rdata,
  input  logic        [             1:0] m_axi_rresp,
  input  logic                           m_axi_rlast,
  input  logic                           m_axi_rvalid,
  output logic                           m_axi_rready,
  // Allocation of an ID clears its row
  input  logic                           alloc_i,
  input  logic        [       IDX_W-1:0] alloc_id_i,
  // Arrival table
  output rd_arrival_t                    arrival_o   [OUTSTANDING],
  // Return item requests of the ports
  input  logic        [   NUM_PORTS-1:0] rreq_i,
  input  logic                           rreq_ram_i  [  NUM_PORTS],  // item reads the RAM
  input  logic        [    AXI_ID_W-1:0] rreq_id_i   [  NUM_PORTS],
  input  logic        [   RD_BEAT_W-1:0] rreq_beat_i [  NUM_PORTS],
  input  rd_item_t                       rreq_item_i [  NUM_PORTS],
  output logic        [   NUM_PORTS-1:0] rgnt_o,
  // Return items, two cycles after the grant
  output logic                           s1_valid_o,
  output logic        [      PORT_W-1:0] s1_port_o,
  output rd_item_t                       s1_item_o,
  output logic        [DATA_BYTES*8-1:0] s1_data_o
);
  localparam int unsigned ROB_DEPTH = OUTSTANDING * AXI_MAX_BEATS;
  localparam int unsigned ROB_AW = $clog2(ROB_DEPTH);

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic              ram;
    logic [ROB_AW-1:0] addr;
    rd_item_t          item;
  } rd_req_t;

  initial begin
    if (OUTSTANDING < 1 || OUTSTANDING > 64) $error("amp_rdma_rob: OUTSTANDING 1..64");
  end

  // R capture
  logic                           rready_q;
  logic                           rid_known;
  logic                           r_valid_q;
  logic        [       IDX_W-1:0] r_id_q;
  logic        [DATA_BYTES*8-1:0] r_data_q;
  logic        [             1:0] r_resp_q;
  logic                           r_last_q;
  rd_arrival_t                    r_row;
  rd_arrival_t                    r_row_next;
  logic                           r_ok;
  logic                           r_we;
  logic        [      ROB_AW-1:0] r_waddr;
  // Arrival table
  rd_arrival_t                    arr_q      [OUTSTANDING];
  // Read side
  logic        [   NUM_PORTS-1:0] arb_gnt;
  logic        [      PORT_W-1:0] arb_idx;
  logic                           arb_valid;
  rd_req_t                        req_sel;
  logic                           rd_valid_q;
  rd_req_t                        rd_q;
  logic                           s1_valid_q;
  logic        [      PORT_W-1:0] s1_port_q;
  rd_item_t                       s1_item_q;

  // -----------------------------------------------------------------------------------------
  // R capture and arrival table
  // -----------------------------------------------------------------------------------------
  assign m_axi_rready = rready_q;

  // A beat with an ID that was never issued is dropped (the checker flags it).
  if (OUTSTANDING < (1 << AXI_ID_W)) begin : g_rid_check
    assign rid_known = (m_axi_rid < AXI_ID_W'(OUTSTANDING));
  end else begin : g_rid_all
    assign rid_known = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= m_axi_rvalid & rready_q & rid_known;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid && rready_q) begin
      r_id_q   <= IDX_W'(m_axi_rid);
      r_data_q <= m_axi_rdata;
      r_resp_q <= m_axi_rresp;
      r_last_q <= m_axi_rlast;
    end
  end

  assign r_row = arr_q[r_id_q];
  assign r_ok = ~r_resp_q[1];  // OKAY or EXOKAY
  assign r_we = r_valid_q & r_ok & ~r_row.err;
  assign r_waddr = {r_id_q, r_row.good[RD_BEAT_W-1:0]};

  always_comb begin
    r_row_next = r_row;
    if (!r_row.err) begin
      if (r_ok) begin
        r_row_next.good = r_row.good + 1'b1;
      end else begin
        r_row_next.err   = 1'b1;
        r_row_next.resp0 = r_resp_q[0];
      end
    end
    r_row_next.done = r_row.done | r_last_q;
  end

  // An allocated ID has no beat in flight, so a clear and a beat never meet on one row.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < OUTSTANDING; i++) begin
        arr_q[i] <= '0;
      end
    end else begin
      if (r_valid_q) begin
        arr_q[r_id_q] <= r_row_next;
      end
      if (alloc_i) begin
        arr_q[alloc_id_i] <= '0;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < OUTSTANDING; i++) begin
      arrival_o[i] = arr_q[i];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Read side
  // -----------------------------------------------------------------------------------------
  amp_rr_arb #(
    .N(NUM_PORTS)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rreq_i),
    .advance_i  (arb_valid),
    .gnt_o      (arb_gnt),
    .gnt_idx_o  (arb_idx),
    .gnt_valid_o(arb_valid)
  );

  assign rgnt_o = arb_gnt;

  always_comb begin
    req_sel      = '0;
    req_sel.port = arb_idx;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (arb_gnt[p]) begin
        req_sel.ram  = rreq_ram_i[p];
        req_sel.addr = {IDX_W'(rreq_id_i[p]), rreq_beat_i[p]};
        req_sel.item = rreq_item_i[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= arb_valid;
      s1_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_valid) begin
      rd_q <= req_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      s1_port_q <= rd_q.port;
      s1_item_q <= rd_q.item;
    end
  end

  amp_ram_1r1w #(
    .DEPTH(ROB_DEPTH),
    .WIDTH(DATA_BYTES * 8)
  ) u_ram (
    .clk_i     (clk_i),
    .we_i      (r_we),
    .waddr_i   (r_waddr),
    .wdata_i   (r_data_q),
    .re_i      (rd_valid_q & rd_q.ram),
    .raddr_i   (rd_q.addr),
    .rdata_o   (s1_data_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  assign s1_valid_o = s1_valid_q;
  assign s1_port_o  = s1_port_q;
  assign s1_item_o  = s1_item_q;
endmodule : amp_rdma_rob
