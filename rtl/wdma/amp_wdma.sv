// amp_wdma: write DMA. NUM_PORTS writer ports (amp_wr_if.dma) each open a stream at a byte
// address with a capacity, write bytes and close it; the DMA writes them to memory over the
// AXI4 AW, W and B channels and returns one status per stream when every B response of the
// stream has returned. Per port: packer (capacity cut, byte rotation, strobes), burst buffer
// and stream status slots. Shared: burst arbiter (priority ports, then round robin), AXI ID
// free list with the B path, W engine. Bursts are INCR, full width, 1 to 8 beats inside one
// aligned 8-word block (never across 4 KiB), issued only when all their beats are buffered;
// at most OUTSTANDING are in flight, each under a distinct ID.
// Latency (AXI ready high, no other traffic): the beat that closes a burst at cycle 0 gives
// m_axi_awvalid at cycle 5 and its first m_axi_wvalid at cycle 7; a status is valid 3 cycles
// after the stream's last B handshake. AW is a register slice held until m_axi_awready;
// m_axi_bready is high out of reset. evt_burst_o[p] is high in the first cycle a burst of port
// p is presented on AW.
module amp_wdma
  import amp_pkg::*;
#(
  parameter int unsigned                 NUM_PORTS      = 8,
  parameter int unsigned                 DATA_BYTES     = 32,
  parameter int unsigned                 OUTSTANDING    = 32,
  parameter logic        [NUM_PORTS-1:0] PRIORITY_PORTS = '0
) (
  // Clock and reset
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Writer ports
         amp_wr_if.dma                    port         [NUM_PORTS],
  // AXI4 manager: write address
  output logic         [    AXI_ID_W-1:0] m_axi_awid,
  output logic         [  AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic         [   AXI_LEN_W-1:0] m_axi_awlen,
  output logic         [             2:0] m_axi_awsize,
  output logic         [             1:0] m_axi_awburst,
  output logic                            m_axi_awlock,
  output logic         [             3:0] m_axi_awcache,
  output logic         [             2:0] m_axi_awprot,
  output logic         [             3:0] m_axi_awqos,
  output logic                            m_axi_awvalid,
  input  logic                            m_axi_awready,
  // AXI4 manager: write data
  output logic         [DATA_BYTES*8-1:0] m_axi_wdata,
  output logic         [  DATA_BYTES-1:0] m_axi_wstrb,
  output logic                            m_axi_wlast,
  output logic                            m_axi_wvalid,
  input  logic                            m_axi_wready,
  // AXI4 manager: write response
  input  logic         [    AXI_ID_W-1:0] m_axi_bid,
  input  logic         [             1:0] m_axi_bresp,
  input  logic                            m_axi_bvalid,
  output logic                            m_axi_bready,
  // Events: a burst of the port was issued
  output logic         [   NUM_PORTS-1:0] evt_burst_o
);
  localparam int unsigned OFS_W = $clog2(DATA_BYTES);
  localparam int unsigned WADDR_W = AXI_ADDR_W - OFS_W;
  localparam int unsigned BEAT_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned BUF_BEATS = 2 * AXI_MAX_BEATS;  // words of burst buffer per port
  localparam int unsigned DESC_DEPTH = 4;  // closed bursts queued per port
  // Streams per port open or awaiting status. The priority ports carry the queue manager's
  // records and MSI writes, up to one per descriptor cache entry in flight at once, so they keep
  // 16 slots; the data ports write one long stream per job and keep 4. Slot indices in the
  // burst descriptors and the ID table are SLOT_W wide for every port.
  localparam int unsigned STREAM_SLOTS = 4;
  localparam int unsigned PRIO_STREAM_SLOTS = 16;
  localparam int unsigned MAX_SLOTS = (PRIORITY_PORTS != '0) ? PRIO_STREAM_SLOTS : STREAM_SLOTS;
  localparam int unsigned SLOT_W = $clog2(MAX_SLOTS);
  localparam int unsigned WQ_DEPTH = 4;  // bursts granted and not yet started on W
  localparam int unsigned BDESC_W = WADDR_W + BEAT_W + SLOT_W;
  localparam int unsigned WORD_W = DATA_BYTES * 9;
  localparam int unsigned FCNT_W = $clog2(OUTSTANDING + 1);
  // Bursts a stream slot can count: queued or reserved descriptors, plus outstanding IDs, plus
  // the two cycles between an ID's release and the slot's decrement.
  localparam int unsigned PEND_W = $clog2(DESC_DEPTH + OUTSTANDING + 3);
  localparam logic HAS_PRIO = (PRIORITY_PORTS != '0);
  localparam logic HAS_DATA = (~PRIORITY_PORTS != '0);
  localparam int unsigned RESERVED_IDS = (HAS_PRIO && HAS_DATA && OUTSTANDING >= 2) ? 1 : 0;
  localparam logic [2:0] AWSIZE = 3'(OFS_W);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_NONBUF = 4'b0010;  // normal non-cacheable non-bufferable
  localparam logic [2:0] AXI_PROT_DATA = 3'b010;  // unprivileged, non-secure, data
  localparam logic [3:0] AXI_QOS_PRIO = 4'hF;
  localparam logic [3:0] AXI_QOS_DATA = 4'h0;

  initial begin
    if (NUM_PORTS < 1 || NUM_PORTS > 16) $error("amp_wdma: NUM_PORTS must be 1 .. 16");
    if (DATA_BYTES != 16 && DATA_BYTES != 32) $error("amp_wdma: DATA_BYTES must be 16 or 32");
    if (OUTSTANDING < 1 || OUTSTANDING > 64) $error("amp_wdma: OUTSTANDING must be 1 .. 64");
  end

  // Per-port signals seen by the shared logic.
  logic [NUM_PORTS-1:0]              desc_valid;
  logic [NUM_PORTS-1:0][BDESC_W-1:0] desc;
  logic [NUM_PORTS-1:0]              desc_pop;
  logic [NUM_PORTS-1:0]              rd_en;
  logic [NUM_PORTS-1:0][ WORD_W-1:0] rd_word;

  // Grant and AW register.
  logic [NUM_PORTS-1:0]              gnt;
  logic [   PORT_W-1:0]              gnt_idx;
  logic                              fire;
  logic                              issue_ok;
  logic                              wq_ready;
  logic [  BDESC_W-1:0]              gnt_desc;
  logic [  WADDR_W-1:0]              gnt_waddr;
  logic [   BEAT_W-1:0]              gnt_len;
  logic [   SLOT_W-1:0]              gnt_slot;
  logic [   FCNT_W-1:0]              free_cnt;
  logic [ AXI_ID_W-1:0]              alloc_id;
  logic                              aw_valid_q;
  logic [ AXI_ID_W-1:0]              aw_id_q;
  logic [  WADDR_W-1:0]              aw_waddr_q;
  logic [   BEAT_W-1:0]              aw_len_q;
  logic [          3:0]              aw_qos_q;
  logic [NUM_PORTS-1:0]              evt_burst_q;

  // Done events of B responses.
  logic                              done_valid;
  logic [   PORT_W-1:0]              done_port;
  logic [   SLOT_W-1:0]              done_slot;
  logic [          1:0]              done_resp;

  // -----------------------------------------------------------------------------------------
  // Writer ports
  // -----------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned PORT_SLOTS = PRIORITY_PORTS[p] ? PRIO_STREAM_SLOTS : STREAM_SLOTS;
    localparam int unsigned PSLOT_W = $clog2(PORT_SLOTS);

    logic                    slot_avail;
    logic [     PSLOT_W-1:0] port_slot_idx;
    logic [      SLOT_W-1:0] slot_idx;
    logic                    slot_alloc;
    logic [      SLOT_W-1:0] cur_slot;
    logic                    burst_inc;
    logic                    close;
    logic [       LEN_W-1:0] close_bytes;
    logic                    close_overflow;
    logic                    space_ok;
    logic                    rsv_word;
    logic                    rsv_desc;
    logic                    wr_valid;
    logic [DATA_BYTES*8-1:0] wr_data;
    logic [  DATA_BYTES-1:0] wr_strb;
    logic                    desc_push;
    logic [     WADDR_W-1:0] desc_waddr;
    logic [      BEAT_W-1:0] desc_len;
    logic [      SLOT_W-1:0] desc_slot;

    if (port[p].DATA_BYTES != DATA_BYTES) begin : g_width_check
      $error("amp_wdma: every writer port must have DATA_BYTES of the DMA");
    end

    amp_wdma_pack #(
      .DATA_BYTES(DATA_BYTES),
      .SLOT_W    (SLOT_W)
    ) u_pack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .open_valid_i    (port[p].open_valid),
      .open_ready_o    (port[p].open_ready),
      .open_addr_i     (port[p].open_addr),
      .open_cap_i      (port[p].open_cap),
      .dat_valid_i     (port[p].dat_valid),
      .dat_ready_o     (port[p].dat_ready),
      .dat_data_i      (port[p].dat_data),
      .dat_nbytes_i    (port[p].dat_nbytes),
      .dat_last_i      (port[p].dat_last),
      .dat_full_o      (port[p].dat_full),
      .slot_avail_i    (slot_avail),
      .slot_idx_i      (slot_idx),
      .slot_alloc_o    (slot_alloc),
      .cur_slot_o      (cur_slot),
      .burst_inc_o     (burst_inc),
      .close_o         (close),
      .close_bytes_o   (close_bytes),
      .close_overflow_o(close_overflow),
      .space_ok_i      (space_ok),
      .rsv_word_o      (rsv_word),
      .rsv_desc_o      (rsv_desc),
      .wr_valid_o      (wr_valid),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .desc_push_o     (desc_push),
      .desc_waddr_o    (desc_waddr),
      .desc_len_o      (desc_len),
      .desc_slot_o     (desc_slot)
    );

    amp_wdma_buf #(
      .DATA_BYTES(DATA_BYTES),
      .BUF_BEATS (BUF_BEATS),
      .DESC_DEPTH(DESC_DEPTH),
      .BDESC_W   (BDESC_W)
    ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .space_ok_o  (space_ok),
      .rsv_word_i  (rsv_word),
      .rsv_desc_i  (rsv_desc),
      .wr_valid_i  (wr_valid),
      .wr_word_i   ({wr_strb, wr_data}),
      .desc_push_i (desc_push),
      .desc_i      ({desc_waddr, desc_len, desc_slot}),
      .desc_valid_o(desc_valid[p]),
      .desc_o      (desc[p]),
      .desc_pop_i  (desc_pop[p]),
      .rd_en_i     (rd_en[p]),
      .rd_word_o   (rd_word[p])
    );

    // A port with fewer slots than SLOT_W covers uses the low bits; its upper bits stay 0.
    assign slot_idx = SLOT_W'(port_slot_idx);
    if (PSLOT_W < SLOT_W) begin : g_narrow
      logic unused_slot_bits;
      assign unused_slot_bits = ^cur_slot[SLOT_W-1:PSLOT_W];
    end

    amp_wdma_sts #(
      .STREAM_SLOTS(PORT_SLOTS),
      .PEND_W      (PEND_W)
    ) u_sts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slot_avail_o    (slot_avail),
      .slot_idx_o      (port_slot_idx),
      .alloc_i         (slot_alloc),
      .burst_inc_i     (burst_inc),
      .close_i         (close),
      .cur_slot_i      (cur_slot[PSLOT_W-1:0]),
      .close_bytes_i   (close_bytes),
      .close_overflow_i(close_overflow),
      .b_done_i        (done_valid & (done_port == PORT_W'(p))),
      .b_slot_i        (done_slot[PSLOT_W-1:0]),
      .b_resp_i        (done_resp),
      .sts_valid_o     (port[p].sts_valid),
      .sts_ready_i     (port[p].sts_ready),
      .sts_bytes_o     (port[p].sts_bytes),
      .sts_overflow_o  (port[p].sts_overflow),
      .sts_err_o       (port[p].sts_err),
      .sts_resp_o      (port[p].sts_resp)
    );
  end

  // -----------------------------------------------------------------------------------------
  // Burst arbitration and AW
  // -----------------------------------------------------------------------------------------
  assign issue_ok = (~aw_valid_q | m_axi_awready) & wq_ready;

  amp_wdma_arb #(
    .NUM_PORTS     (NUM_PORTS),
    .PRIORITY_PORTS(PRIORITY_PORTS),
    .RESERVED_IDS  (RESERVED_IDS),
    .FCNT_W        (FCNT_W)
  ) u_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (desc_valid),
    .issue_ok_i(issue_ok),
    .free_cnt_i(free_cnt),
    .gnt_o     (gnt),
    .gnt_idx_o (gnt_idx),
    .fire_o    (fire)
  );

  assign desc_pop  = gnt & {NUM_PORTS{fire}};
  assign gnt_desc  = desc[gnt_idx];
  assign gnt_waddr = gnt_desc[BDESC_W-1-:WADDR_W];
  assign gnt_len   = gnt_desc[SLOT_W+:BEAT_W];
  assign gnt_slot  = gnt_desc[SLOT_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      evt_burst_q <= '0;
    end else begin
      if (fire) begin
        aw_valid_q <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
      evt_burst_q <= desc_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      aw_id_q <= alloc_id;
      aw_waddr_q <= gnt_waddr;
      aw_len_q <= gnt_len;
      aw_qos_q <= PRIORITY_PORTS[gnt_idx] ? AXI_QOS_PRIO : AXI_QOS_DATA;
    end
  end

  assign m_axi_awid = aw_id_q;
  assign m_axi_awaddr = {aw_waddr_q, OFS_W'(0)};
  assign m_axi_awlen = AXI_LEN_W'(aw_len_q);
  assign m_axi_awsize = AWSIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXI_CACHE_NONBUF;
  assign m_axi_awprot = AXI_PROT_DATA;
  assign m_axi_awqos = aw_qos_q;
  assign m_axi_awvalid = aw_valid_q;
  assign evt_burst_o = evt_burst_q;

  // -----------------------------------------------------------------------------------------
  // IDs and B responses
  // -----------------------------------------------------------------------------------------
  amp_wdma_ids #(
    .OUTSTANDING(OUTSTANDING),
    .PORT_W     (PORT_W),
    .SLOT_W     (SLOT_W)
  ) u_ids (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_cnt_o  (free_cnt),
    .alloc_id_o  (alloc_id),
    .alloc_i     (fire),
    .alloc_port_i(gnt_idx),
    .alloc_slot_i(gnt_slot),
    .m_axi_bid   (m_axi_bid),
    .m_axi_bresp (m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .done_valid_o(done_valid),
    .done_port_o (done_port),
    .done_slot_o (done_slot),
    .done_resp_o (done_resp)
  );

  // -----------------------------------------------------------------------------------------
  // W channel
  // -----------------------------------------------------------------------------------------
  amp_wdma_wch #(
    .NUM_PORTS (NUM_PORTS),
    .DATA_BYTES(DATA_BYTES),
    .WQ_DEPTH  (WQ_DEPTH)
  ) u_wch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wq_push_i   (fire),
    .wq_ready_o  (wq_ready),
    .wq_port_i   (gnt_idx),
    .wq_len_i    (gnt_len),
    .rd_en_o     (rd_en),
    .rd_word_i   (rd_word),
    .m_axi_wdata (m_axi_wdata),
    .m_axi_wstrb (m_axi_wstrb),
    .m_axi_wlast (m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready)
  );
endmodule : amp_wdma
