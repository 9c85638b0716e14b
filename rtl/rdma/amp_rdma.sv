// amp_rdma: read DMA. NUM_PORTS requester ports (amp_rd_if.dma) on one AXI4 manager read port.
// Per port: command FIFO and gather walker (amp_rdma_walker), command splitter (amp_rdma_split),
// return control with the burst queue (amp_rdma_retctl), merge stage and output FIFO
// (amp_rdma_pack). Shared: AR arbiter and register slice (amp_rdma_issue), ID free list and
// per-port credits (amp_rdma_idfree), reorder buffer with the arrival table and the read
// arbiter (amp_rdma_rob), byte rotator (amp_rdma_rot).
// Each port returns its commands' bytes in order, realigned to byte 0, while AXI returns bursts
// out of order across IDs. Credits (an ID plus its eight reorder-buffer beats) come from a
// pool: port p has PORT_MIN[p] reserved and may hold up to PORT_CAP[p], the rest is shared, so
// a port that stops taking data holds at most its cap and never blocks another's returns.
// Latency: R beat that completes an output beat to rsp_valid 9 cycles; command to ARVALID
// about 5 cycles.
// pool_hold_i[p] keeps port p on its reserved minimum (no shared credit is taken while high).
// Handshakes: valid/ready on cmd_* and rsp_*; abort is a one-cycle pulse, after which cmd_ready
// stays low until the port has drained and idle is high; AXI AR valid/ready, R always ready.
module amp_rdma
  import amp_pkg::*;
  import amp_rdma_pkg::*;
#(
  parameter int unsigned NUM_PORTS              = 4,
  parameter int unsigned DATA_BYTES             = 32,
  parameter int unsigned OUTSTANDING            = 64,
  parameter int unsigned PORT_MIN   [NUM_PORTS] = '{default: OUTSTANDING / NUM_PORTS},
  parameter int unsigned PORT_CAP   [NUM_PORTS] = '{default: OUTSTANDING / NUM_PORTS},
  // Ports that take gather commands; a port without gather ends one with SLVERR
  parameter bit          PORT_GATHER[NUM_PORTS] = '{default: 1'b1}
) (
  // Clock and reset
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Requester ports, and per port a hold of the shared credits (registered by the requester)
         amp_rd_if.dma                    port         [NUM_PORTS],
  input  logic         [   NUM_PORTS-1:0] pool_hold_i,
  // AXI4 manager, AR channel
  output logic         [             5:0] m_axi_arid,
  output logic         [            47:0] m_axi_araddr,
  output logic         [             7:0] m_axi_arlen,
  output logic         [             2:0] m_axi_arsize,
  output logic         [             1:0] m_axi_arburst,
  output logic                            m_axi_arlock,
  output logic         [             3:0] m_axi_arcache,
  output logic         [             2:0] m_axi_arprot,
  output logic         [             3:0] m_axi_arqos,
  output logic                            m_axi_arvalid,
  input  logic                            m_axi_arready,
  // AXI4 manager, R channel
  input  logic         [             5:0] m_axi_rid,
  input  logic         [DATA_BYTES*8-1:0] m_axi_rdata,
  input  logic         [             1:0] m_axi_rresp,
  input  logic                            m_axi_rlast,
  input  logic                            m_axi_rvalid,
  output logic                            m_axi_rready,
  // Events: one pulse per issued burst, per port
  output logic         [   NUM_PORTS-1:0] evt_burst_o
);
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  function automatic int unsigned min_sum();
    int unsigned s = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      s += PORT_MIN[p];
    end
    return s;
  endfunction

  // Every cap covers at least one burst and the port's minimum, and at most minimum + pool.
  function automatic bit caps_ok();
    bit ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (PORT_CAP[p] < 1 || PORT_CAP[p] < PORT_MIN[p]) ok = 1'b0;
      if (PORT_CAP[p] > PORT_MIN[p] + OUTSTANDING - min_sum()) ok = 1'b0;
    end
    return ok;
  endfunction

  initial begin
    if (NUM_PORTS < 1 || NUM_PORTS > 16) $error("amp_rdma: NUM_PORTS must be 1..16");
    if (DATA_BYTES != 16 && DATA_BYTES != 32) $error("amp_rdma: DATA_BYTES must be 16 or 32");
    if (OUTSTANDING < 2 || OUTSTANDING > 64) $error("amp_rdma: OUTSTANDING must be 2..64");
    if (OUTSTANDING < NUM_PORTS) $error("amp_rdma: OUTSTANDING must be >= NUM_PORTS");
    if (min_sum() > OUTSTANDING) $error("amp_rdma: sum of PORT_MIN exceeds OUTSTANDING");
    else if (!caps_ok()) $error("amp_rdma: PORT_CAP[p] must be max(1, PORT_MIN[p]) .. MIN + pool");
  end

  // Shared
  logic        [   NUM_PORTS-1:0] issue_req;
  logic        [   NUM_PORTS-1:0] issue_gnt;
  logic        [      PORT_W-1:0] issue_port;
  logic        [    AXI_ID_W-1:0] issue_id;
  logic                           id_avail;
  logic        [    AXI_ID_W-1:0] id_next;
  logic                           id_alloc;
  logic                           free_valid   [  NUM_PORTS];
  logic        [    AXI_ID_W-1:0] free_id      [  NUM_PORTS];
  logic                           credit_ok    [  NUM_PORTS];
  logic        [   NUM_PORTS-1:0] port_idle;
  rd_arrival_t                    arrival      [OUTSTANDING];
  logic        [   NUM_PORTS-1:0] rreq;
  logic                           rreq_ram     [  NUM_PORTS];
  logic        [    AXI_ID_W-1:0] rreq_id      [  NUM_PORTS];
  logic        [   RD_BEAT_W-1:0] rreq_beat    [  NUM_PORTS];
  rd_item_t                       rreq_item    [  NUM_PORTS];
  logic        [   NUM_PORTS-1:0] rgnt;
  logic                           s1_valid;
  logic        [      PORT_W-1:0] s1_port;
  rd_item_t                       s1_item;
  logic        [DATA_BYTES*8-1:0] s1_data;
  logic                           s3_valid;
  logic        [      PORT_W-1:0] s3_port;
  rd_item_e                       s3_kind;
  logic        [    RD_OFF_W-1:0] s3_fill;
  logic        [    RD_TOT_W-1:0] s3_total;
  logic                           s3_cmd_last;
  logic        [             1:0] s3_resp;
  logic        [DATA_BYTES*8-1:0] s3_data;
  // Per port, splitter to AR issue
  logic        [  AXI_ADDR_W-1:0] breq_addr    [  NUM_PORTS];
  logic        [   RD_BEAT_W-1:0] breq_beats_m1[  NUM_PORTS];

  // -----------------------------------------------------------------------------------------
  // Shared blocks
  // -----------------------------------------------------------------------------------------
  amp_rdma_issue #(
    .NUM_PORTS (NUM_PORTS),
    .DATA_BYTES(DATA_BYTES)
  ) u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (issue_req),
    .req_addr_i    (breq_addr),
    .req_beats_m1_i(breq_beats_m1),
    .gnt_o         (issue_gnt),
    .gnt_port_o    (issue_port),
    .gnt_id_o      (issue_id),
    .id_avail_i    (id_avail),
    .id_i          (id_next),
    .alloc_o       (id_alloc),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arlock  (m_axi_arlock),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_arqos   (m_axi_arqos),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .evt_burst_o   (evt_burst_o)
  );

  amp_rdma_idfree #(
    .NUM_PORTS  (NUM_PORTS),
    .OUTSTANDING(OUTSTANDING),
    .PORT_MIN   (PORT_MIN),
    .PORT_CAP   (PORT_CAP)
  ) u_idfree (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_avail_o(id_avail),
    .alloc_id_o   (id_next),
    .alloc_i      (id_alloc),
    .alloc_port_i (issue_port),
    .free_valid_i (free_valid),
    .free_id_i    (free_id),
    .pool_hold_i  (pool_hold_i),
    .credit_ok_o  (credit_ok)
  );

  amp_rdma_rob #(
    .NUM_PORTS  (NUM_PORTS),
    .DATA_BYTES (DATA_BYTES),
    .OUTSTANDING(OUTSTANDING)
  ) u_rob (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .m_axi_rid   (m_axi_rid),
    .m_axi_rdata (m_axi_rdata),
    .m_axi_rresp (m_axi_rresp),
    .m_axi_rlast (m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .alloc_i     (id_alloc),
    .alloc_id_i  (issue_id[$clog2(OUTSTANDING)-1:0]),
    .arrival_o   (arrival),
    .rreq_i      (rreq),
    .rreq_ram_i  (rreq_ram),
    .rreq_id_i   (rreq_id),
    .rreq_beat_i (rreq_beat),
    .rreq_item_i (rreq_item),
    .rgnt_o      (rgnt),
    .s1_valid_o  (s1_valid),
    .s1_port_o   (s1_port),
    .s1_item_o   (s1_item),
    .s1_data_o   (s1_data)
  );

  amp_rdma_rot #(
    .NUM_PORTS (NUM_PORTS),
    .DATA_BYTES(DATA_BYTES)
  ) u_rot (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_valid_i    (s1_valid),
    .in_port_i     (s1_port),
    .in_kind_i     (s1_item.kind),
    .in_rot_i      (s1_item.rot[$clog2(DATA_BYTES)-1:0]),
    .in_fill_i     (s1_item.fill),
    .in_total_i    (s1_item.total),
    .in_cmd_last_i (s1_item.cmd_last),
    .in_resp_i     (s1_item.resp),
    .in_data_i     (s1_data),
    .out_valid_o   (s3_valid),
    .out_port_o    (s3_port),
    .out_kind_o    (s3_kind),
    .out_fill_o    (s3_fill),
    .out_total_o   (s3_total),
    .out_cmd_last_o(s3_cmd_last),
    .out_resp_o    (s3_resp),
    .out_data_o    (s3_data)
  );

  // -----------------------------------------------------------------------------------------
  // Ports
  // -----------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic                                   abort;
    logic                                   drain;
    logic                                   w_cmd_ready;
    logic                                   w_idle;
    logic                                   sub_valid;
    logic                                   sub_ready;
    rd_sub_t                                sub;
    logic                                   list_valid;
    logic                                   cancel_valid;
    logic      [              RD_SEQ_W-1:0] cancel_seq;
    logic                                   breq_valid;
    rd_burst_t                              breq_entry;
    logic                                   epush_valid;
    rd_burst_t                              epush_entry;
    logic                                   s_idle;
    logic                                   bq_push;
    rd_burst_t                              bq_entry;
    logic                                   bq_ready;
    logic                                   list_done;
    logic                                   item_done;
    logic                                   pack_valid;
    logic                                   out_pop;
    logic                                   pack_busy;
    logic                                   ret_empty;
    logic      [$clog2(RD_OUT_DEPTH+2)-1:0] fifo_count;

    assign abort = port[p].abort;

    // Commands are refused while the port drains after an abort.
    assign port[p].cmd_ready = w_cmd_ready & ~drain;

    amp_rdma_walker #(
      .DATA_BYTES(DATA_BYTES),
      .GATHER    (PORT_GATHER[p])
    ) u_walker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (abort),
      .cmd_valid_i     (port[p].cmd_valid & ~drain),
      .cmd_ready_o     (w_cmd_ready),
      .cmd_addr_i      (port[p].cmd_addr),
      .cmd_len_i       (port[p].cmd_len),
      .cmd_gather_i    (port[p].cmd_gather),
      .cmd_gather_cnt_i(port[p].cmd_gather_cnt),
      .cmd_skip_i      (port[p].cmd_skip),
      .sub_valid_o     (sub_valid),
      .sub_ready_i     (sub_ready),
      .sub_o           (sub),
      .list_valid_i    (list_valid),
      .list_data_i     (s1_data),
      .list_off_i      (s1_item.rot),
      .list_n_i        (s1_item.total),
      .list_seq_i      (s1_item.seq),
      .list_resp_i     (s1_item.resp),
      .cancel_valid_i  (cancel_valid),
      .cancel_seq_i    (cancel_seq),
      .idle_o          (w_idle)
    );

    amp_rdma_split #(
      .DATA_BYTES(DATA_BYTES)
    ) u_split (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (abort),
      .sub_valid_i   (sub_valid),
      .sub_ready_o   (sub_ready),
      .sub_i         (sub),
      .cancel_valid_i(cancel_valid),
      .cancel_seq_i  (cancel_seq),
      .breq_valid_o  (breq_valid),
      .breq_addr_o   (breq_addr[p]),
      .breq_entry_o  (breq_entry),
      .breq_gnt_i    (issue_gnt[p]),
      .epush_valid_o (epush_valid),
      .epush_entry_o (epush_entry),
      .epush_ready_i (bq_ready),
      .idle_o        (s_idle)
    );

    assign breq_beats_m1[p] = breq_entry.beats_m1;
    assign issue_req[p] = breq_valid & credit_ok[p] & bq_ready;

    // Burst queue entry: the granted burst with its ID, or an EMPTY entry (never both).
    always_comb begin
      bq_entry = epush_entry;
      if (issue_gnt[p]) begin
        bq_entry    = breq_entry;
        bq_entry.id = issue_id;
      end
    end

    assign bq_push = issue_gnt[p] | (epush_valid & bq_ready);

    // An item leaves the shared pipeline: list beats at the walker, others at the merge.
    assign list_valid = s1_valid & (s1_port == PORT_W'(p)) & (s1_item.kind == ITEM_LIST) & ~drain;
    assign list_done = s1_valid & (s1_port == PORT_W'(p)) & (s1_item.kind == ITEM_LIST);
    assign item_done = s3_valid & (s3_port == PORT_W'(p)) & (s3_kind != ITEM_LIST);
    assign pack_valid = s3_valid & (s3_port == PORT_W'(p)) & (s3_kind != ITEM_LIST) & ~drain;

    amp_rdma_retctl #(
      .DATA_BYTES (DATA_BYTES),
      .OUTSTANDING(OUTSTANDING),
      .BURSTS     (PORT_CAP[p])
    ) u_retctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .bq_push_i     (bq_push),
      .bq_entry_i    (bq_entry),
      .bq_ready_o    (bq_ready),
      .arrival_i     (arrival),
      .rreq_o        (rreq[p]),
      .rreq_ram_o    (rreq_ram[p]),
      .rreq_id_o     (rreq_id[p]),
      .rreq_beat_o   (rreq_beat[p]),
      .rreq_item_o   (rreq_item[p]),
      .rgnt_i        (rgnt[p]),
      .free_valid_o  (free_valid[p]),
      .free_id_o     (free_id[p]),
      .list_done_i   (list_done),
      .item_done_i   (item_done),
      .out_pop_i     (out_pop),
      .pack_busy_i   (pack_busy),
      .up_idle_i     (w_idle & s_idle),
      .cancel_valid_o(cancel_valid),
      .cancel_seq_o  (cancel_seq),
      .drain_o       (drain),
      .empty_o       (ret_empty)
    );

    amp_rdma_pack #(
      .DATA_BYTES(DATA_BYTES)
    ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (abort),
      .in_valid_i   (pack_valid),
      .in_kind_i    (s3_kind),
      .in_fill_i    (s3_fill),
      .in_total_i   (s3_total),
      .in_cmd_last_i(s3_cmd_last),
      .in_resp_i    (s3_resp),
      .in_data_i    (s3_data),
      .rsp_valid_o  (port[p].rsp_valid),
      .rsp_ready_i  (port[p].rsp_ready),
      .rsp_data_o   (port[p].rsp_data),
      .rsp_nbytes_o (port[p].rsp_nbytes),
      .rsp_last_o   (port[p].rsp_last),
      .rsp_err_o    (port[p].rsp_err),
      .rsp_resp_o   (port[p].rsp_resp),
      .pop_o        (out_pop),
      .busy_o       (pack_busy),
      .fifo_count_o (fifo_count)
    );

    // Idle: nothing held, no burst outstanding; the release of its last ID may still be
    // registered (one cycle), so an idle port's credits are all back a cycle later.
    assign port_idle[p] = ~drain & w_idle & s_idle & ret_empty & (fifo_count == '0);
    assign port[p].idle = port_idle[p];
  end : g_port

endmodule : amp_rdma
