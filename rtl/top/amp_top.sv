// amp_top: Amphora-CDE top level. Flat ports: clocks and resets, the AXI4 manager (DMA, core
// clock), the AXI4-Lite subordinate (registers, register clock), the wired error interrupt and
// the clock-gate test enable. Instantiates every unit with every lane of the configuration and
// wires them through the interfaces of rtl/pkg.
// Read DMA ports: 0 descriptor fetch, 1..NUM_CLANES compress feeders, the inflate lanes, the
// encoders' stored-block re-reads, the inflate lanes' context restores, the output compaction.
// Write DMA ports: 0 completion records, 1 MSI (both served ahead of data), the encoders, the
// inflate lanes, the inflate lanes' context saves, the output compaction, the job trace ring.
// Resets are asserted asynchronously and released through amp_cdc_rst_sync in each domain.
module amp_top #(
  parameter int unsigned NUM_CLANES     = amp_pkg::SRV_NUM_CLANES,
  parameter int unsigned CLANE_BYTES    = amp_pkg::SRV_CLANE_BYTES,
  parameter int unsigned NUM_ILANES     = amp_pkg::SRV_NUM_ILANES,
  parameter int unsigned NUM_QUEUES     = amp_pkg::SRV_NUM_QUEUES,
  parameter int unsigned AXI_DATA_W     = amp_pkg::SRV_AXI_DATA_W,
  parameter int unsigned HASH_BANKS     = amp_pkg::SRV_HASH_BANKS,
  parameter int unsigned HASH_BUCKETS   = amp_pkg::SRV_HASH_BUCKETS,
  parameter int unsigned CWIN_BYTES     = amp_pkg::SRV_CWIN_BYTES,
  parameter int unsigned TOKBUF_DEPTH   = amp_pkg::SRV_TOKBUF_DEPTH,
  parameter int unsigned RD_OUTSTANDING = amp_pkg::SRV_RD_OUTSTANDING,
  parameter int unsigned WR_OUTSTANDING = amp_pkg::SRV_WR_OUTSTANDING,
  parameter int unsigned NUM_COUNTERS   = amp_pkg::SRV_NUM_COUNTERS,
  parameter int unsigned TRACE_DEPTH    = amp_pkg::SRV_TRACE_DEPTH
) (
  // Clocks, resets, test
  input  logic                    core_clk_i,
  input  logic                    core_rst_ni,
  input  logic                    reg_clk_i,
  input  logic                    reg_rst_ni,
  input  logic                    test_en_i,
  // AXI4 manager: write address
  output logic [             5:0] m_axi_awid,
  output logic [            47:0] m_axi_awaddr,
  output logic [             7:0] m_axi_awlen,
  output logic [             2:0] m_axi_awsize,
  output logic [             1:0] m_axi_awburst,
  output logic                    m_axi_awlock,
  output logic [             3:0] m_axi_awcache,
  output logic [             2:0] m_axi_awprot,
  output logic [             3:0] m_axi_awqos,
  output logic                    m_axi_awvalid,
  input  logic                    m_axi_awready,
  // AXI4 manager: write data
  output logic [  AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
  output logic                    m_axi_wlast,
  output logic                    m_axi_wvalid,
  input  logic                    m_axi_wready,
  // AXI4 manager: write response
  input  logic [             5:0] m_axi_bid,
  input  logic [             1:0] m_axi_bresp,
  input  logic                    m_axi_bvalid,
  output logic                    m_axi_bready,
  // AXI4 manager: read address
  output logic [             5:0] m_axi_arid,
  output logic [            47:0] m_axi_araddr,
  output logic [             7:0] m_axi_arlen,
  output logic [             2:0] m_axi_arsize,
  output logic [             1:0] m_axi_arburst,
  output logic                    m_axi_arlock,
  output logic [             3:0] m_axi_arcache,
  output logic [             2:0] m_axi_arprot,
  output logic [             3:0] m_axi_arqos,
  output logic                    m_axi_arvalid,
  input  logic                    m_axi_arready,
  // AXI4 manager: read data
  input  logic [             5:0] m_axi_rid,
  input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
  input  logic [             1:0] m_axi_rresp,
  input  logic                    m_axi_rlast,
  input  logic                    m_axi_rvalid,
  output logic                    m_axi_rready,
  // AXI4-Lite subordinate
  input  logic [            15:0] s_axil_awaddr,
  input  logic [             2:0] s_axil_awprot,
  input  logic                    s_axil_awvalid,
  output logic                    s_axil_awready,
  input  logic [            31:0] s_axil_wdata,
  input  logic [             3:0] s_axil_wstrb,
  input  logic                    s_axil_wvalid,
  output logic                    s_axil_wready,
  output logic [             1:0] s_axil_bresp,
  output logic                    s_axil_bvalid,
  input  logic                    s_axil_bready,
  input  logic [            15:0] s_axil_araddr,
  input  logic [             2:0] s_axil_arprot,
  input  logic                    s_axil_arvalid,
  output logic                    s_axil_arready,
  output logic [            31:0] s_axil_rdata,
  output logic [             1:0] s_axil_rresp,
  output logic                    s_axil_rvalid,
  input  logic                    s_axil_rready,
  // Wired interrupt: queue errors and counter overflow
  output logic                    irq_o
);
  import amp_pkg::*;

  localparam int unsigned DATA_BYTES = AXI_DATA_W / 8;

  // Read DMA port map
  localparam int unsigned RD_QM = 0;
  localparam int unsigned RD_FEED0 = 1;
  localparam int unsigned RD_ILANE0 = RD_FEED0 + NUM_CLANES;
  localparam int unsigned RD_ENC0 = RD_ILANE0 + NUM_ILANES;
  localparam int unsigned RD_CTX0 = RD_ENC0 + NUM_CLANES;
  localparam int unsigned RD_COMP = RD_CTX0 + NUM_ILANES;
  localparam int unsigned NUM_RD = RD_COMP + 1;

  // Write DMA port map
  localparam int unsigned WR_CMPL = 0;
  localparam int unsigned WR_MSI = 1;
  localparam int unsigned WR_ENC0 = 2;
  localparam int unsigned WR_ILANE0 = WR_ENC0 + NUM_CLANES;
  localparam int unsigned WR_CTX0 = WR_ILANE0 + NUM_ILANES;
  localparam int unsigned WR_COMP = WR_CTX0 + NUM_ILANES;
  localparam int unsigned WR_JTRACE = WR_COMP + 1;
  localparam int unsigned NUM_WR = WR_JTRACE + 1;
  localparam logic [NUM_WR-1:0] WR_PRIORITY = NUM_WR'((1 << WR_CMPL) | (1 << WR_MSI));

  // Read credits (read DMA credit pool): reserved minimum and cap per port, as the read DMA
  // page's table of read credits and waits gives them. A port may have no reserved credit only
  // when no port that holds credits waits on its data; the write DMA never waits for a read.
  // - Descriptor fetch: two on server; none on bring-up: its beats are always taken (cache room
  //   is reserved before the fetch) and no port holding a credit waits for a fetch.
  // - Feeders: a minimum that streams a lane at its rate on its own credits (server: 7 bursts
  //   at 200-cycle memory); the lowest unfinished segment's feeder must never wait for the pool.
  //   Cap = minimum + pool (bring-up: 4, the 4 B/cycle at 100-cycle memory).
  // - Encoder re-reads: a minimum of one, since a feeder that stalls behind its own encoder
  //   may hold the whole pool while the encoder waits for its source bytes.
  // - Inflate lanes' source reads: a minimum on server; none on bring-up. They wait only on the
  //   lane's decoder and output (the write DMA), never on the context port: the lane reads its
  //   source only while the context port is idle (inflate lane page, read order).
  // - Context restores and history loads: a minimum on server; none on bring-up: the lane's
  //   source port holds no credit while they read, and no other holder of a shared credit waits
  //   on an inflate lane, so a shared credit always frees.
  // - Compaction read-back: a minimum of one: a lane whose segment waits for its read-back may
  //   hold the pool, so the read-back must never wait for the pool.
  typedef int unsigned rd_share_t[NUM_RD];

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
      if (p == RD_QM) m[p] = RD_MIN_QM;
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

  // Ports whose requesters send gather commands: the feeders, the inflate lanes' stream reads
  // and the encoders' source re-reads. The descriptor fetch, the context restores and the
  // compaction read-back read one contiguous range and are built without the gather walk.
  typedef bit rd_gather_t[NUM_RD];

  function automatic rd_gather_t rd_gathers();
    rd_gather_t g;
    for (int unsigned p = 0; p < NUM_RD; p++) begin
      g[p] = (p != RD_QM) && (p < RD_CTX0);
    end
    return g;
  endfunction

  localparam rd_share_t RD_MIN = rd_mins();
  localparam rd_share_t RD_CAP = rd_caps();
  localparam rd_gather_t RD_GATHER = rd_gathers();

  // Output holding buffer per compression lane: four windows (server 128 KiB, bring-up 16 KiB),
  // which holds what each later segment of the 512 KiB target job writes before its offset is
  // known (segment unit and placement pages).
  localparam int unsigned HOLD_WORDS = 4 * CWIN_BYTES / DATA_BYTES;

  // Parameter checks at elaboration
  if (AXI_DATA_W != 128 && AXI_DATA_W != 256) begin : g_check_axi_w
    $error("amp_top: AXI_DATA_W must be 128 or 256");
  end
  if (NUM_CLANES < 1 || NUM_CLANES > 4) begin : g_check_clanes
    $error("amp_top: NUM_CLANES must be 1 to 4");
  end
  if (CLANE_BYTES != 4 && CLANE_BYTES != 8) begin : g_check_clane_bytes
    $error("amp_top: CLANE_BYTES must be 4 or 8");
  end
  if (NUM_ILANES < 1 || NUM_ILANES > 2) begin : g_check_ilanes
    $error("amp_top: NUM_ILANES must be 1 or 2");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : g_check_queues
    $error("amp_top: NUM_QUEUES must be 1 to 64");
  end
  if (RD_OUTSTANDING < NUM_RD || RD_OUTSTANDING > 64) begin : g_check_rd_out
    $error("amp_top: RD_OUTSTANDING must be NUM_RD to 64");
  end
  // A feeder's cap must cover its lane's rate at 100-cycle memory (bring-up: 4 bursts).
  if (RD_MIN_SUM > RD_OUTSTANDING || RD_MIN_FEED + RD_POOL < 4) begin : g_check_rd_credits
    $error("amp_top: read credits: minimums exceed RD_OUTSTANDING or a feeder cap is below 4");
  end
  if (WR_OUTSTANDING < 2 || WR_OUTSTANDING > 32) begin : g_check_wr_out
    $error("amp_top: WR_OUTSTANDING must be 2 to 32");
  end

  // -----------------------------------------------------------------------------------------
  // Resets
  // -----------------------------------------------------------------------------------------
  logic core_rst_n;
  logic reg_rst_n;

  amp_cdc_rst_sync u_core_rst_sync (
    .clk_i (core_clk_i),
    .rst_ni(core_rst_ni),
    .rst_no(core_rst_n)
  );

  // One reset register per unit, per lane for the lane units, loaded from the synchronized
  // core reset. A unit's rst_ni is its register ANDed with the synchronized reset: assertion
  // reaches every unit in the cycle it did before (so no unit is out of reset while the
  // synchronizer holds reset, from the first clock edge on), release one core_clk cycle later,
  // in the same cycle for all units. The synchronizer's net drives only these registers and
  // gates, and each unit's reset net starts at its own gate, so each net is short in the
  // floorplan and is buffered on its own. All of it is synchronous. The registers have the same
  // input: keep stops synthesis from merging them into one.
  logic                  csr_rst_q;
  logic                  csr_rst_n;
  logic                  qm_rst_q;
  logic                  qm_rst_n;
  logic                  rdma_rst_q;
  logic                  rdma_rst_n;
  logic                  wdma_rst_q;
  logic                  wdma_rst_n;
  logic                  seg_rst_q;
  logic                  seg_rst_n;
  logic                  htb_rst_q;
  logic                  htb_rst_n;
  logic                  dbg_rst_q;
  logic                  dbg_rst_n;
  logic [NUM_CLANES-1:0] mlane_rst_q;
  logic [NUM_CLANES-1:0] mlane_rst_n;
  logic [NUM_CLANES-1:0] tokbuf_rst_q;
  logic [NUM_CLANES-1:0] tokbuf_rst_n;
  logic [NUM_CLANES-1:0] enc_rst_q;
  logic [NUM_CLANES-1:0] enc_rst_n;
  logic [NUM_ILANES-1:0] ilane_rst_q;
  logic [NUM_ILANES-1:0] ilane_rst_n;

  (* keep *)
  always_ff @(posedge core_clk_i) begin
    csr_rst_q <= core_rst_n;
  end

  (* keep *)
  always_ff @(posedge core_clk_i) begin
    qm_rst_q <= core_rst_n;
  end

  (* keep *)
  always_ff @(posedge core_clk_i) begin
    rdma_rst_q <= core_rst_n;
  end

  (* keep *)
  always_ff @(posedge core_clk_i) begin
    wdma_rst_q <= core_rst_n;
  end

  (* keep *)
  always_ff @(posedge core_clk_i) begin
    seg_rst_q <= core_rst_n;
  end

  (* keep *)
  always_ff @(posedge core_clk_i) begin
    htb_rst_q <= core_rst_n;
  end

  (* keep *)
  always_ff @(posedge core_clk_i) begin
    dbg_rst_q <= core_rst_n;
  end

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_clane_rst
    (* keep *)
    always_ff @(posedge core_clk_i) begin
      mlane_rst_q[l] <= core_rst_n;
    end

    (* keep *)
    always_ff @(posedge core_clk_i) begin
      tokbuf_rst_q[l] <= core_rst_n;
    end

    (* keep *)
    always_ff @(posedge core_clk_i) begin
      enc_rst_q[l] <= core_rst_n;
    end
  end

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_ilane_rst
    (* keep *)
    always_ff @(posedge core_clk_i) begin
      ilane_rst_q[l] <= core_rst_n;
    end
  end

  assign csr_rst_n = csr_rst_q & core_rst_n;
  assign qm_rst_n = qm_rst_q & core_rst_n;
  assign rdma_rst_n = rdma_rst_q & core_rst_n;
  assign wdma_rst_n = wdma_rst_q & core_rst_n;
  assign seg_rst_n = seg_rst_q & core_rst_n;
  assign htb_rst_n = htb_rst_q & core_rst_n;
  assign dbg_rst_n = dbg_rst_q & core_rst_n;
  assign mlane_rst_n = mlane_rst_q & {NUM_CLANES{core_rst_n}};
  assign tokbuf_rst_n = tokbuf_rst_q & {NUM_CLANES{core_rst_n}};
  assign enc_rst_n = enc_rst_q & {NUM_CLANES{core_rst_n}};
  assign ilane_rst_n = ilane_rst_q & {NUM_ILANES{core_rst_n}};

  amp_cdc_rst_sync u_reg_rst_sync (
    .clk_i (reg_clk_i),
    .rst_ni(reg_rst_ni),
    .rst_no(reg_rst_n)
  );

  // -----------------------------------------------------------------------------------------
  // Unit interconnect
  // -----------------------------------------------------------------------------------------
  amp_csr_if qm_csr (.clk_i(core_clk_i));
  amp_csr_if dbg_csr (.clk_i(core_clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd[NUM_RD] (.clk_i(core_clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr[NUM_WR] (.clk_i(core_clk_i));
  amp_job_if cjob (.clk_i(core_clk_i));
  amp_done_if cdone (.clk_i(core_clk_i));
  amp_job_if ijob[NUM_ILANES] (.clk_i(core_clk_i));
  amp_done_if idone[NUM_ILANES] (.clk_i(core_clk_i));

  logic                  ctl_enable;
  logic [           8:0] best_nice;  // BEST_NICE.NICE_LEN, to every match lane
  logic [           8:0] best_good;  // BEST_GOOD.GOOD_LEN, to every match lane
  logic [   CYCLE_W-1:0] cycle;
  logic                  qm_qerr_evt;
  logic [MAX_QUEUES-1:0] qm_qerr;
  logic                  qm_idle;
  logic [     IRQ_W-1:0] irq_evt;
  logic                  dbg_ovf_evt;

  assign irq_evt = (IRQ_W'(qm_qerr_evt) << IRQ_QUEUE_ERROR) |
      (IRQ_W'(dbg_ovf_evt) << IRQ_COUNTER_OVF);

  // -----------------------------------------------------------------------------------------
  // Register path
  // -----------------------------------------------------------------------------------------
  amp_csr #(
    .NUM_CLANES    (NUM_CLANES),
    .CLANE_BYTES   (CLANE_BYTES),
    .NUM_ILANES    (NUM_ILANES),
    .NUM_QUEUES    (NUM_QUEUES),
    .AXI_DATA_W    (AXI_DATA_W),
    .HASH_BANKS    (HASH_BANKS),
    .HASH_BUCKETS  (HASH_BUCKETS),
    .CWIN_BYTES    (CWIN_BYTES),
    .TOKBUF_DEPTH  (TOKBUF_DEPTH),
    .RD_OUTSTANDING(RD_OUTSTANDING),
    .WR_OUTSTANDING(WR_OUTSTANDING),
    .NUM_COUNTERS  (NUM_COUNTERS)
  ) u_csr (
    .reg_clk_i     (reg_clk_i),
    .reg_rst_ni    (reg_rst_n),
    .core_clk_i    (core_clk_i),
    .core_rst_ni   (csr_rst_n),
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
    .qm_csr        (qm_csr),
    .dbg_csr       (dbg_csr),
    .irq_evt_i     (irq_evt),
    .qerr_i        (qm_qerr),
    .idle_i        (qm_idle),
    .enable_o      (ctl_enable),
    .best_nice_o   (best_nice),
    .best_good_o   (best_good),
    .cycle_o       (cycle),
    .irq_o         (irq_o)
  );

  // -----------------------------------------------------------------------------------------
  // Queue manager
  // -----------------------------------------------------------------------------------------
  logic  [DCACHE_ENTRIES-1:0] qm_job_abort;  // to job_abort
  logic                       qm_dispatch_halt;  // from dispatch_halt
  logic                       qm_dispatch_step;  // from dispatch_step
  logic                       qm_jobs_running;  // debug: jobs selected for or running in a unit
  logic                       qm_evt_cached;  // debug: JOB_CACHED event
  logic  [         TAG_W-1:0] qm_evt_cached_tag;
  logic  [         QID_W-1:0] qm_evt_cached_qid;
  logic  [              31:0] qm_evt_cached_job_id;
  logic  [               3:0] qm_evt_cached_opcode;
  logic                       qm_evt_disp;  // debug: JOB_DISPATCH event
  logic  [         TAG_W-1:0] qm_evt_disp_tag;
  logic  [         QID_W-1:0] qm_evt_disp_qid;
  logic  [              31:0] qm_evt_disp_job_id;
  logic  [               3:0] qm_evt_disp_opcode;
  logic  [               7:0] qm_evt_disp_ilane;
  logic                       qm_evt_done;  // debug: JOB_DONE event
  logic  [         TAG_W-1:0] qm_evt_done_tag;
  logic  [         QID_W-1:0] qm_evt_done_qid;
  logic  [               3:0] qm_evt_done_opcode;
  logic  [               7:0] qm_evt_done_status;
  logic                       qm_rec_evt;  // debug: completion record issued
  logic  [         TAG_W-1:0] qm_rec_tag;
  cmpl_t                      qm_rec;
  logic  [               3:0] qm_rec_opcode;
  logic  [               7:0] qm_rec_ilane;

  amp_qm #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_ILANES(NUM_ILANES),
    .DATA_BYTES(DATA_BYTES)
  ) u_qm (
    .clk_i              (core_clk_i),
    .rst_ni             (qm_rst_n),
    .csr                (qm_csr),
    .enable_i           (ctl_enable),
    .cycle_i            (cycle),
    .qerr_evt_o         (qm_qerr_evt),
    .qerr_o             (qm_qerr),
    .idle_o             (qm_idle),
    .desc_rd            (rd[RD_QM]),
    .cmpl_wr            (wr[WR_CMPL]),
    .msi_wr             (wr[WR_MSI]),
    .cjob               (cjob),
    .cdone              (cdone),
    .ijob               (ijob),
    .idone              (idone),
    .job_abort_o        (qm_job_abort),
    .dispatch_halt_i    (qm_dispatch_halt),
    .dispatch_step_i    (qm_dispatch_step),
    .jobs_running_o     (qm_jobs_running),
    .evt_cached_o       (qm_evt_cached),
    .evt_cached_tag_o   (qm_evt_cached_tag),
    .evt_cached_qid_o   (qm_evt_cached_qid),
    .evt_cached_job_id_o(qm_evt_cached_job_id),
    .evt_cached_opcode_o(qm_evt_cached_opcode),
    .evt_disp_o         (qm_evt_disp),
    .evt_disp_tag_o     (qm_evt_disp_tag),
    .evt_disp_qid_o     (qm_evt_disp_qid),
    .evt_disp_job_id_o  (qm_evt_disp_job_id),
    .evt_disp_opcode_o  (qm_evt_disp_opcode),
    .evt_disp_ilane_o   (qm_evt_disp_ilane),
    .evt_done_o         (qm_evt_done),
    .evt_done_tag_o     (qm_evt_done_tag),
    .evt_done_qid_o     (qm_evt_done_qid),
    .evt_done_opcode_o  (qm_evt_done_opcode),
    .evt_done_status_o  (qm_evt_done_status),
    .rec_evt_o          (qm_rec_evt),
    .rec_tag_o          (qm_rec_tag),
    .rec_o              (qm_rec),
    .rec_opcode_o       (qm_rec_opcode),
    .rec_ilane_o        (qm_rec_ilane)
  );

  // -----------------------------------------------------------------------------------------
  // DMA
  // -----------------------------------------------------------------------------------------
  logic [NUM_RD-1:0] rd_evt_burst;
  logic [NUM_RD-1:0] rd_pool_hold;  // feeders of waiting segments: no shared read credits
  logic [NUM_CLANES-1:0] seg_rd_hold;
  logic [DCACHE_ENTRIES-1:0] seg_job_abort;  // job_abort to the segment unit

  assign rd_pool_hold = NUM_RD'(seg_rd_hold) << RD_FEED0;
  logic [NUM_WR-1:0] wr_evt_burst;

  amp_rdma #(
    .NUM_PORTS  (NUM_RD),
    .DATA_BYTES (DATA_BYTES),
    .OUTSTANDING(RD_OUTSTANDING),
    .PORT_MIN   (RD_MIN),
    .PORT_CAP   (RD_CAP),
    .PORT_GATHER(RD_GATHER)
  ) u_rdma (
    .clk_i        (core_clk_i),
    .rst_ni       (rdma_rst_n),
    .port         (rd),
    .pool_hold_i  (rd_pool_hold),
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
    .evt_burst_o  (rd_evt_burst)
  );

  amp_wdma #(
    .NUM_PORTS     (NUM_WR),
    .DATA_BYTES    (DATA_BYTES),
    .OUTSTANDING   (WR_OUTSTANDING),
    .PRIORITY_PORTS(WR_PRIORITY)
  ) u_wdma (
    .clk_i        (core_clk_i),
    .rst_ni       (wdma_rst_n),
    .port         (wr),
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
    .evt_burst_o  (wr_evt_burst)
  );

  // -----------------------------------------------------------------------------------------
  // Compress path: segment scheduler, feeders and checksum; per lane match search and
  // selection, token buffer, encoder
  // -----------------------------------------------------------------------------------------
  amp_seg_if mlane_seg[NUM_CLANES] (.clk_i(core_clk_i));
  amp_bs_if #(.DATA_BYTES(2 * CLANE_BYTES)) mlane_bytes[NUM_CLANES] (.clk_i(core_clk_i));
  amp_seg_if tokbuf_seg[NUM_CLANES] (.clk_i(core_clk_i));
  amp_seg_if enc_seg[NUM_CLANES] (.clk_i(core_clk_i));
  amp_cks_if enc_cks[NUM_CLANES] (.clk_i(core_clk_i));
  amp_done_if enc_done[NUM_CLANES] (.clk_i(core_clk_i));
  amp_tok_if #(.N_TOK(CLANE_BYTES)) sel_tok[NUM_CLANES] (.clk_i(core_clk_i));
  amp_tok_if #(.N_TOK(CLANE_BYTES)) blk_tok[NUM_CLANES] (.clk_i(core_clk_i));
  amp_htb_if htb_lane[NUM_CLANES] (.clk_i(core_clk_i));
  // Encoders' writer ports: through the output placement (in the segment unit) to the write DMA.
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) enc_wr[NUM_CLANES] (.clk_i(core_clk_i));
  // Debug reads of the match lanes' hash tables and histories (debug unit, wired below).
  amp_dbgrd_if dbg_hash[NUM_CLANES] (.clk_i(core_clk_i));
  amp_dbgrd_if dbg_chist[NUM_CLANES] (.clk_i(core_clk_i));
  // Encoder halt and the token buffer's and encoder's debug reads (debug unit <-> lanes)
  amp_halt_if enc_halt[NUM_CLANES] (.clk_i(core_clk_i));
  amp_dbgrd_if dbg_hist[NUM_CLANES] (.clk_i(core_clk_i));
  amp_dbgrd_if dbg_code[NUM_CLANES] (.clk_i(core_clk_i));

  logic [NUM_CLANES-1:0][7:0] mlane_evt_drop;
  logic [NUM_CLANES-1:0][7:0] mlane_evt_lit;
  logic [NUM_CLANES-1:0][7:0] mlane_evt_match;
  logic [NUM_CLANES-1:0][7:0] mlane_evt_chain;

  amp_seg #(
    .NUM_CLANES (NUM_CLANES),
    .CLANE_BYTES(CLANE_BYTES),
    .DATA_BYTES (DATA_BYTES),
    .CWIN_BYTES (CWIN_BYTES),
    .HOLD_WORDS (HOLD_WORDS),
    .PRIME_BYTES(2 * CLANE_BYTES)
  ) u_seg (
    .clk_i      (core_clk_i),
    .rst_ni     (seg_rst_n),
    .job        (cjob),
    .done       (cdone),
    .job_abort_i(seg_job_abort),
    .rd         (rd[RD_FEED0:RD_ILANE0-1]),
    .mlane_seg  (mlane_seg),
    .mlane_bytes(mlane_bytes),
    .tokbuf_seg (tokbuf_seg),
    .enc_seg    (enc_seg),
    .enc_cks    (enc_cks),
    .enc_done   (enc_done),
    .enc_wr     (enc_wr),
    .wr         (wr[WR_ENC0:WR_ILANE0-1]),
    .wr_comp    (wr[WR_COMP]),
    .rd_comp    (rd[RD_COMP]),
    .rd_hold_o  (seg_rd_hold)
  );

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_clane
    amp_mlane #(
      .CLANE_BYTES (CLANE_BYTES),
      .HASH_BANKS  (HASH_BANKS),
      .HASH_BUCKETS(HASH_BUCKETS),
      .CWIN_BYTES  (CWIN_BYTES)
    ) u_mlane (
      .clk_i      (core_clk_i),
      .rst_ni     (mlane_rst_n[l]),
      .seg        (mlane_seg[l]),
      .bytes_in   (mlane_bytes[l]),
      .tok        (sel_tok[l]),
      .evt_drop_o (mlane_evt_drop[l]),
      .evt_lit_o  (mlane_evt_lit[l]),
      .evt_match_o(mlane_evt_match[l]),
      .evt_chain_o(mlane_evt_chain[l]),
      .best_nice_i(best_nice),
      .best_good_i(best_good),
      .dbg_hash   (dbg_hash[l]),
      .dbg_chist  (dbg_chist[l])
    );

    amp_tokbuf #(
      .N_TOK(CLANE_BYTES),
      .DEPTH(TOKBUF_DEPTH)
    ) u_tokbuf (
      .clk_i   (core_clk_i),
      .rst_ni  (tokbuf_rst_n[l]),
      .seg     (tokbuf_seg[l]),
      .tok_in  (sel_tok[l]),
      .tok_out (blk_tok[l]),
      .htb     (htb_lane[l]),
      .htb_res (htb_lane[l]),
      .halt_mon(enc_halt[l]),
      .dbg_hist(dbg_hist[l])
    );

    amp_enc #(
      .N_TOK     (CLANE_BYTES),
      .DATA_BYTES(DATA_BYTES),
      .CWIN_BYTES(CWIN_BYTES)
    ) u_enc (
      .clk_i   (core_clk_i),
      .rst_ni  (enc_rst_n[l]),
      .seg     (enc_seg[l]),
      .tok     (blk_tok[l]),
      .cks     (enc_cks[l]),
      .htb     (htb_lane[l]),
      .src_rd  (rd[RD_ENC0+l]),
      .wr      (enc_wr[l]),
      .done    (enc_done[l]),
      .halt    (enc_halt[l]),
      .dbg_code(dbg_code[l])
    );
  end

  // Huffman table builder, shared by the compression lanes
  logic htb_evt_block;

  amp_htb #(
    .NUM_CLANES(NUM_CLANES)
  ) u_htb (
    .clk_i      (core_clk_i),
    .rst_ni     (htb_rst_n),
    .lane       (htb_lane),
    .evt_block_o(htb_evt_block)
  );

  // -----------------------------------------------------------------------------------------
  // Abort, halt and debug-read wiring between the queue manager, the lanes and the debug and
  // performance unit (register map, "Abort" and "Halt, step and debug reads")
  // -----------------------------------------------------------------------------------------
  logic [DCACHE_ENTRIES-1:0] job_abort;  // queue manager: tag t is being aborted
  logic dispatch_halt;  // debug unit: the queue manager dispatches no new job
  logic dispatch_step;  // debug unit: one more job may be dispatched
  amp_halt_if ilane_halt[NUM_ILANES] (.clk_i(core_clk_i));
  amp_dbgrd_if dbg_ihist[NUM_ILANES] (.clk_i(core_clk_i));

  // The queue manager and the segment unit are instantiated above these declarations: their
  // ports take the aliases qm_* and seg_job_abort.
  assign job_abort = qm_job_abort;
  assign qm_dispatch_halt = dispatch_halt;
  assign qm_dispatch_step = dispatch_step;
  assign seg_job_abort = job_abort;

  // Inflate path: one inflate lane (with its copy engine) per dispatch port of the queue manager.
  logic [NUM_ILANES-1:0][7:0] ilane_evt_out;

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_ilane
    amp_ilane #(
      .DATA_BYTES(DATA_BYTES)
    ) u_ilane (
      .clk_i          (core_clk_i),
      .rst_ni         (ilane_rst_n[l]),
      .job            (ijob[l]),
      .done           (idone[l]),
      .rd             (rd[RD_ILANE0+l]),
      .wr             (wr[WR_ILANE0+l]),
      .ctx_rd         (rd[RD_CTX0+l]),
      .ctx_wr         (wr[WR_CTX0+l]),
      .job_abort_i    (job_abort),
      .halt           (ilane_halt[l]),
      .dbg            (dbg_ihist[l]),
      .evt_out_bytes_o(ilane_evt_out[l])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Debug and performance unit. Events derived from the interfaces and the units' event
  // outputs (register map, "Performance events"), bus entry kind << 3 | instance; the unit
  // registers the bus once. Kinds that need state are computed in the unit from the side
  // inputs below.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned N_EVT = 1 << EVT_SEL_W;
  localparam int unsigned N_EVT_INST = 1 << EVT_INST_W;
  localparam int unsigned N_WR_GROUPS = 6;  // STALL_WR instances

  function automatic int unsigned evt_idx(input evt_kind_e kind, input int unsigned inst);
    return (int'(kind) << EVT_INST_W) | inst;
  endfunction

  // MATCH_LEN_BIN bin of a match token's length field (length - 3): 3-4, 5-8, 9-16, 17-32,
  // 33-64, 65-128, 129-257, 258.
  function automatic logic [EVT_INST_W-1:0] len_bin(input logic [7:0] len_m3);
    if (len_m3 == 8'd255) return 3'd7;
    else if (len_m3 >= 8'd126) return 3'd6;
    else if (len_m3 >= 8'd62) return 3'd5;
    else if (len_m3 >= 8'd30) return 3'd4;
    else if (len_m3 >= 8'd14) return 3'd3;
    else if (len_m3 >= 8'd6) return 3'd2;
    else if (len_m3 >= 8'd2) return 3'd1;
    else return 3'd0;
  endfunction

  amp_evt_if #(.N_EVT(N_EVT)) dbg_evt (.clk_i(core_clk_i));

  logic [ NUM_CLANES-1:0][           7:0]      evt_cl_in;
  logic [ NUM_CLANES-1:0][           7:0]      evt_cl_out;
  logic [ NUM_CLANES-1:0]                      evt_enc_stall;
  logic [ NUM_ILANES-1:0][           7:0]      evt_il_in;
  logic [ NUM_ILANES-1:0]                      evt_il_out_stall;
  logic [     NUM_WR-1:0]                      evt_wr_stall;
  logic [N_WR_GROUPS-1:0]                      evt_wr_group;
  logic [ NUM_CLANES-1:0]                      dbg_clane_in_valid;
  logic [ NUM_CLANES-1:0]                      dbg_clane_in_end;
  logic [ NUM_CLANES-1:0][N_EVT_INST-1:0][3:0] dbg_clane_len_bin;
  logic [ NUM_CLANES-1:0]                      dbg_htb_req_valid;
  logic [ NUM_CLANES-1:0]                      dbg_htb_req_take;
  logic [ NUM_CLANES-1:0]                      dbg_htb_res_valid;
  logic [ NUM_CLANES-1:0]                      dbg_htb_res_take;
  logic [ NUM_ILANES-1:0]                      dbg_ilane_in_valid;

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_evt_clane
    logic                       in_take;
    logic                       tok_take;
    logic [N_EVT_INST-1:0][3:0] len_cnt;

    assign in_take = mlane_bytes[l].valid & mlane_bytes[l].ready;
    assign tok_take = sel_tok[l].valid & sel_tok[l].ready;
    assign evt_cl_in[l] = in_take ? 8'(mlane_bytes[l].nbytes) : 8'd0;
    assign evt_cl_out[l] = (enc_wr[l].dat_valid & enc_wr[l].dat_ready) ?
        8'(enc_wr[l].dat_nbytes) : 8'd0;
    assign evt_enc_stall[l] = enc_wr[l].dat_valid & ~enc_wr[l].dat_ready;
    assign dbg_clane_in_valid[l] = mlane_bytes[l].valid;
    assign dbg_clane_in_end[l] = in_take & mlane_bytes[l].last;
    assign dbg_htb_req_valid[l] = htb_lane[l].req_valid;
    assign dbg_htb_req_take[l] = htb_lane[l].req_valid & htb_lane[l].req_ready;
    assign dbg_htb_res_valid[l] = htb_lane[l].res_valid;
    assign dbg_htb_res_take[l] = htb_lane[l].res_valid & htb_lane[l].res_ready;

    always_comb begin
      len_cnt = '0;
      for (int unsigned t = 0; t < CLANE_BYTES; t++) begin
        if (tok_take && (t < 32'(sel_tok[l].count)) && sel_tok[l].tok[t].is_match) begin
          len_cnt[len_bin(sel_tok[l].tok[t].lit_or_len)] += 4'd1;
        end
      end
    end

    assign dbg_clane_len_bin[l] = len_cnt;
  end

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_evt_ilane
    assign evt_il_in[l] = (rd[RD_ILANE0+l].rsp_valid & rd[RD_ILANE0+l].rsp_ready) ?
        8'(rd[RD_ILANE0+l].rsp_nbytes) : 8'd0;
    assign evt_il_out_stall[l] = wr[WR_ILANE0+l].dat_valid & ~wr[WR_ILANE0+l].dat_ready;
    assign dbg_ilane_in_valid[l] = rd[RD_ILANE0+l].rsp_valid;
  end

  for (genvar p = 0; p < NUM_WR; p++) begin : g_evt_wr
    assign evt_wr_stall[p] = wr[p].dat_valid & ~wr[p].dat_ready;
  end

  // Write port groups: 0 records and MSI, 1 encoders, 2 inflate lanes, 3 context saves,
  // 4 compaction, 5 job trace.
  always_comb begin
    evt_wr_group = '0;
    for (int unsigned p = 0; p < NUM_WR; p++) begin
      if (p <= WR_MSI) evt_wr_group[0] = evt_wr_group[0] | evt_wr_stall[p];
      else if (p < WR_ILANE0) evt_wr_group[1] = evt_wr_group[1] | evt_wr_stall[p];
      else if (p < WR_CTX0) evt_wr_group[2] = evt_wr_group[2] | evt_wr_stall[p];
      else if (p < WR_COMP) evt_wr_group[3] = evt_wr_group[3] | evt_wr_stall[p];
      else if (p < WR_JTRACE) evt_wr_group[4] = evt_wr_group[4] | evt_wr_stall[p];
      else evt_wr_group[5] = evt_wr_group[5] | evt_wr_stall[p];
    end
  end

  always_comb begin
    dbg_evt.inc = '0;
    for (int unsigned i = 0; i < N_EVT_INST; i++) begin
      dbg_evt.inc[evt_idx(EVK_CYCLES, i)] = 8'd1;
      dbg_evt.inc[evt_idx(EVK_RD_BURSTS, i)] = {7'd0, m_axi_arvalid & m_axi_arready};
      dbg_evt.inc[evt_idx(EVK_WR_BURSTS, i)] = {7'd0, m_axi_awvalid & m_axi_awready};
      dbg_evt.inc[evt_idx(EVK_JOBS_DONE, i)] = {7'd0, qm_rec_evt};
      dbg_evt.inc[evt_idx(EVK_HTB_TABLES, i)] = {7'd0, htb_evt_block};
    end
    dbg_evt.inc[evt_idx(EVK_ERRORS, 0)] = {7'd0, qm_rec_evt & (qm_rec.hdr.status != ST_OK)};
    for (int unsigned s = 1; s < N_EVT_INST; s++) begin
      dbg_evt.inc[evt_idx(EVK_ERRORS, s)] = {7'd0, qm_rec_evt & (qm_rec.hdr.status == 8'(s))};
    end
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      dbg_evt.inc[evt_idx(EVK_CL_BYTES_IN, l)] = evt_cl_in[l];
      dbg_evt.inc[evt_idx(EVK_CL_BYTES_OUT, l)] = evt_cl_out[l];
      dbg_evt.inc[evt_idx(EVK_LIT_TOKENS, l)] = mlane_evt_lit[l];
      dbg_evt.inc[evt_idx(EVK_MATCH_TOKENS, l)] = mlane_evt_match[l];
      dbg_evt.inc[evt_idx(EVK_HASH_BANK_DROP, l)] = mlane_evt_drop[l];
      dbg_evt.inc[evt_idx(EVK_CHAIN_DEPTH, l)] = mlane_evt_chain[l];
      dbg_evt.inc[evt_idx(EVK_STALL_ENC_OUT, l)] = {7'd0, evt_enc_stall[l]};
    end
    for (int unsigned g = 0; g < N_WR_GROUPS; g++) begin
      dbg_evt.inc[evt_idx(EVK_STALL_WR, g)] = {7'd0, evt_wr_group[g]};
    end
    for (int unsigned l = 0; l < NUM_ILANES; l++) begin
      dbg_evt.inc[evt_idx(EVK_IL_BYTES_IN, l)]  = evt_il_in[l];
      dbg_evt.inc[evt_idx(EVK_IL_BYTES_OUT, l)] = ilane_evt_out[l];
      dbg_evt.inc[evt_idx(EVK_STALL_IL_OUT, l)] = {7'd0, evt_il_out_stall[l]};
    end
  end

  amp_dbg #(
    .NUM_CLANES  (NUM_CLANES),
    .NUM_ILANES  (NUM_ILANES),
    .DATA_BYTES  (DATA_BYTES),
    .NUM_COUNTERS(NUM_COUNTERS),
    .TRACE_DEPTH (TRACE_DEPTH)
  ) u_dbg (
    .clk_i             (core_clk_i),
    .rst_ni            (dbg_rst_n),
    .csr               (dbg_csr),
    .cycle_i           (cycle),
    .ovf_evt_o         (dbg_ovf_evt),
    .evt               (dbg_evt),
    .clane_in_valid_i  (dbg_clane_in_valid),
    .clane_in_end_i    (dbg_clane_in_end),
    .clane_len_bin_i   (dbg_clane_len_bin),
    .htb_req_valid_i   (dbg_htb_req_valid),
    .htb_req_take_i    (dbg_htb_req_take),
    .htb_res_valid_i   (dbg_htb_res_valid),
    .htb_res_take_i    (dbg_htb_res_take),
    .ilane_in_valid_i  (dbg_ilane_in_valid),
    .ar_valid_i        (m_axi_arvalid),
    .ar_ready_i        (m_axi_arready),
    .ar_id_i           (m_axi_arid),
    .r_valid_i         (m_axi_rvalid),
    .r_ready_i         (m_axi_rready),
    .r_id_i            (m_axi_rid),
    .r_last_i          (m_axi_rlast),
    .qm_jobs_running_i (qm_jobs_running),
    .qm_cached_i       (qm_evt_cached),
    .qm_cached_tag_i   (qm_evt_cached_tag),
    .qm_cached_qid_i   (qm_evt_cached_qid),
    .qm_cached_job_id_i(qm_evt_cached_job_id),
    .qm_disp_i         (qm_evt_disp),
    .qm_disp_tag_i     (qm_evt_disp_tag),
    .qm_disp_qid_i     (qm_evt_disp_qid),
    .qm_disp_opcode_i  (qm_evt_disp_opcode),
    .qm_done_i         (qm_evt_done),
    .qm_done_tag_i     (qm_evt_done_tag),
    .qm_done_qid_i     (qm_evt_done_qid),
    .qm_done_status_i  (qm_evt_done_status),
    .qm_rec_i          (qm_rec_evt),
    .qm_rec_tag_i      (qm_rec_tag),
    .qm_rec_data_i     (qm_rec),
    .qm_rec_opcode_i   (qm_rec_opcode),
    .qm_rec_ilane_i    (qm_rec_ilane),
    .cjob              (cjob),
    .ijob              (ijob),
    .idone             (idone),
    .clane_seg         (mlane_seg),
    .enc_done          (enc_done),
    .jtrace_wr         (wr[WR_JTRACE]),
    .dispatch_halt_o   (dispatch_halt),
    .dispatch_step_o   (dispatch_step),
    .enc_halt          (enc_halt),
    .ilane_halt        (ilane_halt),
    .dbg_hash          (dbg_hash),
    .dbg_hist          (dbg_hist),
    .dbg_code          (dbg_code),
    .dbg_chist         (dbg_chist),
    .dbg_ihist         (dbg_ihist)
  );

  // Queue manager debug fields the debug unit does not use; per-port burst events, which no
  // performance event counts; the test enable, used by no clock gate yet.
  logic unused_evt;
  assign unused_evt = ^{rd_evt_burst, wr_evt_burst, qm_evt_cached_opcode, qm_evt_disp_job_id,
                        qm_evt_disp_ilane, qm_evt_done_opcode, test_en_i};
endmodule : amp_top
