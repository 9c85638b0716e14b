// amp_qm: queue manager. NUM_QUEUES ring queues with their register blocks (amp_csr_if target),
// descriptor fetch through the read DMA (up to four descriptors per read; classes and weighted
// round robin between eligible queues), the shared DCACHE_ENTRIES-entry descriptor cache (entry
// index = job tag), validation, dispatch with the same QoS rule (compress to cjob, decompress to
// a free inflate lane, NOP and invalid descriptors straight to done; halt and step), drain and
// abort (job_abort_o per tag), and the completion engine: records on cmpl_wr in ring order per
// queue, each MSI on msi_wr after its record is durable, QHEAD in order.
// Debug outputs: job events and each record as issued. Ports are valid/ready except the status,
// abort, halt and debug signals. Latency (no competing traffic): QTAIL request handshake to fetch
// command 5 cycles; last beat of a descriptor to job valid 7 cycles; done handshake to record
// open_valid 4 cycles.
module amp_qm
  import amp_pkg::*;
#(
  parameter int unsigned NUM_QUEUES = 64,
  parameter int unsigned NUM_ILANES = 2,
  parameter int unsigned DATA_BYTES = 32   // AXI bytes per beat
) (
  // Clock and reset
  input logic clk_i,
  input logic rst_ni,
  // Queue-block register window
  amp_csr_if.target csr,
  // Global control and time base
  input logic enable_i,  // CONTROL.ENABLE
  input logic [63:0] cycle_i,
  // Status to the register file
  output logic qerr_evt_o,  // a queue entered the error state
  output logic [MAX_QUEUES-1:0] qerr_o,  // QSTATUS.ERROR per queue
  output logic idle_o,  // STATUS.IDLE
  // Descriptor fetch (read DMA requester port, DATA_BYTES wide)
  amp_rd_if.req desc_rd,
  // Completion records and MSI writes (write DMA ports, DATA_BYTES wide)
  amp_wr_if.wr cmpl_wr,
  amp_wr_if.wr msi_wr,
  // Compress jobs (segment scheduler)
  amp_job_if.src cjob,
  amp_done_if.dst cdone,
  // Decompress jobs, one port pair per inflate lane
  amp_job_if.src ijob[NUM_ILANES],
  amp_done_if.dst idone[NUM_ILANES],
  // Abort: bit t while job tag t is being aborted in its unit
  output logic [DCACHE_ENTRIES-1:0] job_abort_o,
  // Dispatch halt and step (debug unit), jobs selected for or running in a unit
  input logic dispatch_halt_i,
  input logic dispatch_step_i,
  output logic jobs_running_o,
  // Debug events: JOB_CACHED
  output logic evt_cached_o,
  output logic [TAG_W-1:0] evt_cached_tag_o,
  output logic [QID_W-1:0] evt_cached_qid_o,
  output logic [31:0] evt_cached_job_id_o,
  output logic [3:0] evt_cached_opcode_o,
  // JOB_DISPATCH
  output logic evt_disp_o,
  output logic [TAG_W-1:0] evt_disp_tag_o,
  output logic [QID_W-1:0] evt_disp_qid_o,
  output logic [31:0] evt_disp_job_id_o,
  output logic [3:0] evt_disp_opcode_o,
  output logic [7:0] evt_disp_ilane_o,
  // JOB_DONE (a unit's done accepted)
  output logic evt_done_o,
  output logic [TAG_W-1:0] evt_done_tag_o,
  output logic [QID_W-1:0] evt_done_qid_o,
  output logic [3:0] evt_done_opcode_o,
  output logic [7:0] evt_done_status_o,
  // Completion record as issued
  output logic rec_evt_o,
  output logic [TAG_W-1:0] rec_tag_o,
  output cmpl_t rec_o,
  output logic [3:0] rec_opcode_o,
  output logic [7:0] rec_ilane_o
);
  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned PTR_W = RING_LOG2_MAX;
  localparam int unsigned RB_W = AXI_ADDR_W - 6;
  localparam int unsigned NENT = DCACHE_ENTRIES;
  localparam int unsigned NPORT = 1 + NUM_ILANES;
  localparam int unsigned CREDIT_W = $clog2(DCACHE_ENTRIES + 1);

  // Parameter checks at elaboration
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : g_check_queues
    $error("amp_qm: NUM_QUEUES must be 1 to 64");
  end
  if (NUM_ILANES < 1 || NUM_ILANES > 4) begin : g_check_ilanes
    $error("amp_qm: NUM_ILANES must be 1 to 4");
  end
  if (DATA_BYTES != 16 && DATA_BYTES != 32 && DATA_BYTES != 64) begin : g_check_data_bytes
    $error("amp_qm: DATA_BYTES must be 16, 32 or 64");
  end

  // Queue state <-> fetch
  logic        [NUM_QUEUES-1:0]                     elig;
  logic        [NUM_QUEUES-1:0]                     qclass;
  logic        [NUM_QUEUES-1:0][QCTRL_WEIGHT_W-1:0] qweight;
  logic        [NUM_QUEUES-1:0]                     qabort;
  logic                                             rb_hold;
  logic        [    QIDX_W-1:0]                     snap_q;
  logic        [     PTR_W-1:0]                     snap_mask;
  logic        [     PTR_W-1:0]                     snap_tail;
  logic        [     PTR_W-1:0]                     snap_fptr;
  logic                                             rb_re;
  logic        [      RB_W-1:0]                     rb_base;
  logic        [NUM_QUEUES-1:0]                     fetch_hold;
  logic                                             issue;
  logic        [    QIDX_W-1:0]                     issue_q;
  logic        [           2:0]                     issue_n;
  logic                                             fret;
  logic        [    QIDX_W-1:0]                     fret_q;
  logic                                             ferr;
  logic        [    QIDX_W-1:0]                     ferr_q;
  logic        [           1:0]                     ferr_resp;
  logic        [     PTR_W-1:0]                     ferr_idx;
  logic        [           2:0]                     release_n;
  logic                                             fetch_busy;
  // Fetch -> cache
  logic                                             alloc_valid;
  logic        [    QIDX_W-1:0]                     alloc_q;
  logic        [     PTR_W-1:0]                     alloc_idx;
  desc_t                                            alloc_desc;
  logic        [           7:0]                     alloc_err;
  logic                                             alloc_drop;
  logic        [  CREDIT_W-1:0]                     credits;
  logic        [NUM_QUEUES-1:0]                     q_busy;
  logic                                             all_free;
  // Cache <-> dispatch
  logic        [      NENT-1:0]                     disp_ok;
  logic        [      NENT-1:0]                     disp_comp;
  logic                                             disp_take;
  logic        [     TAG_W-1:0]                     disp_take_tag;
  logic        [      NENT-1:0]                     disp_run;
  logic                                             desc_re;
  logic        [     TAG_W-1:0]                     desc_raddr;
  desc_t                                            desc_rdata;
  // Cache <-> completion
  logic        [      NENT-1:0]                     rec_cand;
  logic        [      NENT-1:0]                     flush_cand;
  logic        [      NENT-1:0][        QIDX_W-1:0] ent_queue;
  logic        [      NENT-1:0][         PTR_W-1:0] ent_index;
  logic        [      NENT-1:0]                     ent_irq;
  logic        [      NENT-1:0]                     ent_local;
  logic        [      NENT-1:0][               7:0] ent_err;
  logic        [      NENT-1:0]                     ent_cancel;
  logic        [      NENT-1:0]                     ent_flush;
  logic        [      NENT-1:0][               3:0] ent_opcode;
  logic        [      NENT-1:0][               7:0] ent_ilane;
  logic        [      NENT-1:0]                     fin_cand;
  logic        [      NENT-1:0]                     ent_oldest;
  logic        [      NENT-1:0]                     ent_adv;
  logic                                             fin_rs;
  logic        [     TAG_W-1:0]                     fin_rs_tag;
  logic                                             fin_rs_err;
  logic                                             fin_ms;
  logic        [     TAG_W-1:0]                     fin_ms_tag;
  logic                                             fin_ms_err;
  logic                                             fin_skip;
  logic        [     TAG_W-1:0]                     fin_skip_tag;
  logic                                             rec_take;
  logic        [     TAG_W-1:0]                     rec_take_tag;
  logic                                             msi_wait;
  logic        [     TAG_W-1:0]                     msi_wait_tag;
  logic                                             retire;
  logic        [     TAG_W-1:0]                     retire_tag;
  logic                                             meta_re;
  logic        [     TAG_W-1:0]                     meta_raddr;
  logic        [   CYCLE_W-1:0]                     meta_start;
  logic        [AXI_ADDR_W-1:0]                     meta_cmpl_addr;
  logic        [          31:0]                     meta_job_id;
  job_result_t                                      res_rdata;
  // Completion <-> queue state
  logic        [NUM_QUEUES-1:0]                     msien;
  logic                                             msi_re;
  logic        [    QIDX_W-1:0]                     msi_q;
  logic                                             msi_gnt;
  logic        [AXI_ADDR_W-1:0]                     msi_addr;
  logic        [          31:0]                     msi_data;
  logic                                             cerr;
  logic        [    QIDX_W-1:0]                     cerr_q;
  logic        [     TAG_W-1:0]                     cerr_tag;
  qerr_e                                            cerr_cause;
  logic                                             adv;
  logic        [    QIDX_W-1:0]                     adv_q;
  logic        [     PTR_W-1:0]                     adv_idx;
  // Flattened job and done ports: 0 compress, 1 + l inflate lane l
  logic        [     NPORT-1:0]                     job_valid;
  logic        [     NPORT-1:0]                     job_ready;
  logic        [     NPORT-1:0][         TAG_W-1:0] job_tag;
  logic        [     NPORT-1:0][         QID_W-1:0] job_queue;
  desc_t       [     NPORT-1:0]                     job_desc;
  logic        [     NPORT-1:0]                     done_valid;
  logic        [     NPORT-1:0]                     done_ready;
  logic        [     NPORT-1:0][         TAG_W-1:0] done_tag;
  job_result_t [     NPORT-1:0]                     done_result;

  // ---------------------------------------------------------------------------------------------
  // Port flattening
  // ---------------------------------------------------------------------------------------------
  assign cjob.valid     = job_valid[0];
  assign cjob.tag       = job_tag[0];
  assign cjob.qid       = job_queue[0];
  assign cjob.desc      = job_desc[0];
  assign job_ready[0]   = cjob.ready;
  assign done_valid[0]  = cdone.valid;
  assign done_tag[0]    = cdone.tag;
  assign done_result[0] = cdone.result;
  assign cdone.ready    = done_ready[0];

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_ilane
    assign ijob[l].valid    = job_valid[1+l];
    assign ijob[l].tag      = job_tag[1+l];
    assign ijob[l].qid      = job_queue[1+l];
    assign ijob[l].desc     = job_desc[1+l];
    assign job_ready[1+l]   = ijob[l].ready;
    assign done_valid[1+l]  = idone[l].valid;
    assign done_tag[1+l]    = idone[l].tag;
    assign done_result[1+l] = idone[l].result;
    assign idone[l].ready   = done_ready[1+l];
  end

  // ---------------------------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------------------------
  amp_qm_regs #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .csr         (csr),
    .enable_i    (enable_i),
    .elig_o      (elig),
    .class_o     (qclass),
    .weight_o    (qweight),
    .abort_o     (qabort),
    .snap_q_i    (snap_q),
    .snap_mask_o (snap_mask),
    .snap_tail_o (snap_tail),
    .snap_fptr_o (snap_fptr),
    .rb_re_i     (rb_re),
    .rb_base_o   (rb_base),
    .rb_hold_o   (rb_hold),
    .fetch_hold_i(fetch_hold),
    .issue_i     (issue),
    .issue_q_i   (issue_q),
    .issue_n_i   (issue_n),
    .fret_i      (fret),
    .fret_q_i    (fret_q),
    .ferr_i      (ferr),
    .ferr_q_i    (ferr_q),
    .ferr_resp_i (ferr_resp),
    .ferr_idx_i  (ferr_idx),
    .drop_q_i    (alloc_q),
    .drop_o      (alloc_drop),
    .q_busy_i    (q_busy),
    .cerr_i      (cerr),
    .cerr_q_i    (cerr_q),
    .cerr_cause_i(cerr_cause),
    .adv_i       (adv),
    .adv_q_i     (adv_q),
    .adv_idx_i   (adv_idx),
    .msien_o     (msien),
    .msi_re_i    (msi_re),
    .msi_q_i     (msi_q),
    .msi_gnt_o   (msi_gnt),
    .msi_addr_o  (msi_addr),
    .msi_data_o  (msi_data),
    .qerr_evt_o  (qerr_evt_o),
    .qerr_o      (qerr_o)
  );

  amp_qm_fetch #(
    .NUM_QUEUES(NUM_QUEUES),
    .DATA_BYTES(DATA_BYTES)
  ) u_fetch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .elig_i       (elig),
    .class_i      (qclass),
    .weight_i     (qweight),
    .rb_hold_i    (rb_hold),
    .snap_q_o     (snap_q),
    .snap_mask_i  (snap_mask),
    .snap_tail_i  (snap_tail),
    .snap_fptr_i  (snap_fptr),
    .rb_re_o      (rb_re),
    .rb_base_i    (rb_base),
    .hold_o       (fetch_hold),
    .issue_o      (issue),
    .issue_q_o    (issue_q),
    .issue_n_o    (issue_n),
    .credits_i    (credits),
    .fret_o       (fret),
    .fret_q_o     (fret_q),
    .ferr_o       (ferr),
    .ferr_q_o     (ferr_q),
    .ferr_resp_o  (ferr_resp),
    .ferr_idx_o   (ferr_idx),
    .release_n_o  (release_n),
    .desc_rd      (desc_rd),
    .alloc_valid_o(alloc_valid),
    .alloc_q_o    (alloc_q),
    .alloc_idx_o  (alloc_idx),
    .alloc_desc_o (alloc_desc),
    .alloc_err_o  (alloc_err),
    .busy_o       (fetch_busy)
  );

  amp_qm_dcache #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_SRC   (NPORT)
  ) u_dcache (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cycle_i            (cycle_i),
    .alloc_valid_i      (alloc_valid),
    .alloc_q_i          (alloc_q),
    .alloc_idx_i        (alloc_idx),
    .alloc_desc_i       (alloc_desc),
    .alloc_err_i        (alloc_err),
    .alloc_drop_i       (alloc_drop),
    .qabort_i           (qabort),
    .reserve_i          (issue),
    .reserve_n_i        (issue_n),
    .release_n_i        (release_n),
    .credits_o          (credits),
    .q_busy_o           (q_busy),
    .disp_ok_o          (disp_ok),
    .disp_comp_o        (disp_comp),
    .disp_take_i        (disp_take),
    .disp_take_tag_i    (disp_take_tag),
    .disp_run_i         (disp_run),
    .desc_re_i          (desc_re),
    .desc_raddr_i       (desc_raddr),
    .desc_rdata_o       (desc_rdata),
    .done_valid_i       (done_valid),
    .done_ready_o       (done_ready),
    .done_tag_i         (done_tag),
    .done_result_i      (done_result),
    .rec_cand_o         (rec_cand),
    .flush_cand_o       (flush_cand),
    .rec_take_i         (rec_take),
    .rec_take_tag_i     (rec_take_tag),
    .msi_wait_i         (msi_wait),
    .msi_wait_tag_i     (msi_wait_tag),
    .fin_rs_i           (fin_rs),
    .fin_rs_tag_i       (fin_rs_tag),
    .fin_rs_err_i       (fin_rs_err),
    .fin_ms_i           (fin_ms),
    .fin_ms_tag_i       (fin_ms_tag),
    .fin_ms_err_i       (fin_ms_err),
    .fin_skip_i         (fin_skip),
    .fin_skip_tag_i     (fin_skip_tag),
    .fin_cand_o         (fin_cand),
    .ent_oldest_o       (ent_oldest),
    .ent_adv_o          (ent_adv),
    .retire_i           (retire),
    .retire_tag_i       (retire_tag),
    .cerr_i             (cerr),
    .cerr_q_i           (cerr_q),
    .cerr_tag_i         (cerr_tag),
    .ent_queue_o        (ent_queue),
    .ent_index_o        (ent_index),
    .ent_irq_o          (ent_irq),
    .ent_local_o        (ent_local),
    .ent_err_o          (ent_err),
    .ent_cancel_o       (ent_cancel),
    .ent_flush_o        (ent_flush),
    .ent_opcode_o       (ent_opcode),
    .meta_re_i          (meta_re),
    .meta_raddr_i       (meta_raddr),
    .meta_start_o       (meta_start),
    .meta_cmpl_addr_o   (meta_cmpl_addr),
    .meta_job_id_o      (meta_job_id),
    .res_rdata_o        (res_rdata),
    .all_free_o         (all_free),
    .job_abort_o        (job_abort_o),
    .running_o          (jobs_running_o),
    .evt_cached_o       (evt_cached_o),
    .evt_cached_tag_o   (evt_cached_tag_o),
    .evt_cached_qid_o   (evt_cached_qid_o),
    .evt_cached_job_id_o(evt_cached_job_id_o),
    .evt_cached_opcode_o(evt_cached_opcode_o),
    .evt_done_o         (evt_done_o),
    .evt_done_tag_o     (evt_done_tag_o),
    .evt_done_qid_o     (evt_done_qid_o),
    .evt_done_opcode_o  (evt_done_opcode_o),
    .evt_done_status_o  (evt_done_status_o)
  );

  amp_qm_dispatch #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_ILANES(NUM_ILANES)
  ) u_dispatch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .disp_ok_i        (disp_ok),
    .disp_comp_i      (disp_comp),
    .ent_queue_i      (ent_queue),
    .take_o           (disp_take),
    .take_tag_o       (disp_take_tag),
    .run_o            (disp_run),
    .ent_ilane_o      (ent_ilane),
    .class_i          (qclass),
    .weight_i         (qweight),
    .halt_i           (dispatch_halt_i),
    .step_i           (dispatch_step_i),
    .desc_re_o        (desc_re),
    .desc_raddr_o     (desc_raddr),
    .desc_rdata_i     (desc_rdata),
    .job_valid_o      (job_valid),
    .job_ready_i      (job_ready),
    .job_tag_o        (job_tag),
    .job_queue_o      (job_queue),
    .job_desc_o       (job_desc),
    .evt_disp_o       (evt_disp_o),
    .evt_disp_tag_o   (evt_disp_tag_o),
    .evt_disp_qid_o   (evt_disp_qid_o),
    .evt_disp_job_id_o(evt_disp_job_id_o),
    .evt_disp_opcode_o(evt_disp_opcode_o),
    .evt_disp_ilane_o (evt_disp_ilane_o)
  );

  amp_qm_cmpl #(
    .NUM_QUEUES(NUM_QUEUES),
    .DATA_BYTES(DATA_BYTES)
  ) u_cmpl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cycle_i         (cycle_i),
    .rec_cand_i      (rec_cand),
    .flush_cand_i    (flush_cand),
    .ent_queue_i     (ent_queue),
    .ent_index_i     (ent_index),
    .ent_irq_i       (ent_irq),
    .ent_local_i     (ent_local),
    .ent_err_i       (ent_err),
    .ent_cancel_i    (ent_cancel),
    .ent_flush_i     (ent_flush),
    .ent_opcode_i    (ent_opcode),
    .ent_ilane_i     (ent_ilane),
    .fin_cand_i      (fin_cand),
    .ent_oldest_i    (ent_oldest),
    .ent_adv_i       (ent_adv),
    .rec_take_o      (rec_take),
    .rec_take_tag_o  (rec_take_tag),
    .msi_wait_o      (msi_wait),
    .msi_wait_tag_o  (msi_wait_tag),
    .fin_rs_o        (fin_rs),
    .fin_rs_tag_o    (fin_rs_tag),
    .fin_rs_err_o    (fin_rs_err),
    .fin_ms_o        (fin_ms),
    .fin_ms_tag_o    (fin_ms_tag),
    .fin_ms_err_o    (fin_ms_err),
    .fin_skip_o      (fin_skip),
    .fin_skip_tag_o  (fin_skip_tag),
    .retire_o        (retire),
    .retire_tag_o    (retire_tag),
    .meta_re_o       (meta_re),
    .meta_raddr_o    (meta_raddr),
    .meta_start_i    (meta_start),
    .meta_cmpl_addr_i(meta_cmpl_addr),
    .meta_job_id_i   (meta_job_id),
    .res_rdata_i     (res_rdata),
    .msien_i         (msien),
    .msi_re_o        (msi_re),
    .msi_q_o         (msi_q),
    .msi_gnt_i       (msi_gnt),
    .msi_addr_i      (msi_addr),
    .msi_data_i      (msi_data),
    .cerr_o          (cerr),
    .cerr_q_o        (cerr_q),
    .cerr_tag_o      (cerr_tag),
    .cerr_cause_o    (cerr_cause),
    .adv_o           (adv),
    .adv_q_o         (adv_q),
    .adv_idx_o       (adv_idx),
    .cmpl_wr         (cmpl_wr),
    .msi_wr          (msi_wr),
    .rec_evt_o       (rec_evt_o),
    .rec_tag_o       (rec_tag_o),
    .rec_o           (rec_o),
    .rec_opcode_o    (rec_opcode_o),
    .rec_ilane_o     (rec_ilane_o)
  );

  // The record and MSI streams are exactly their capacity, so the write DMA's byte counts, full
  // and overflow flags carry no information here; the descriptor beats are full except where
  // the descriptor count says otherwise, so the byte count of a beat is not needed either.
  logic unused_dma_info;
  assign unused_dma_info = ^{desc_rd.rsp_nbytes, cmpl_wr.dat_full, cmpl_wr.sts_bytes,
                             cmpl_wr.sts_overflow, cmpl_wr.sts_resp, msi_wr.dat_full,
                             msi_wr.sts_bytes, msi_wr.sts_overflow, msi_wr.sts_resp};

  // ---------------------------------------------------------------------------------------------
  // Idle: nothing allocated or reserved, fetch stages empty, read port idle
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= all_free & ~fetch_busy & desc_rd.idle;
    end
  end
endmodule : amp_qm
