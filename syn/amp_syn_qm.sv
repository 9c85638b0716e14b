// amp_syn_qm: flat-port top of the queue manager (amp_qm, server parameters) for unit-by-unit
// synthesis (syn/config.mk with AMP_UNIT=qm): the synthesis front end cannot take interface
// ports at the top. For timing only, never simulated: every port is registered once (reset
// included, as the top's reset register per unit does), so that the unit's own paths are timed
// from and to flops, as they are at the top, and not against the I/O budget. Each interface's
// inputs and outputs are one flat vector each, in the order of the interface's modport; the
// debug event outputs are one vector in the order of the unit's ports. The boundary registers
// add one cycle each way; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_qm
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned NUM_QUEUES = BRINGUP ? BU_NUM_QUEUES : SRV_NUM_QUEUES,
  parameter int unsigned NUM_ILANES = BRINGUP ? BU_NUM_ILANES : SRV_NUM_ILANES,
  parameter int unsigned DATA_BYTES = (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W) / 8,
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1),
  localparam int unsigned CSR_IN_W = 1 + 1 + CSR_ADDR_W + CSR_DATA_W + CSR_STRB_W,
  localparam int unsigned CSR_OUT_W = 1 + 1 + CSR_DATA_W + 1,
  localparam int unsigned RD_IN_W = 1 + 1 + DATA_BYTES * 8 + CNT_W + 1 + 1 + 2 + 1,
  localparam int unsigned RD_OUT_W = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + 16 + LEN_W + 1 + 1,
  localparam int unsigned WR_IN_W = 1 + 1 + 1 + 1 + LEN_W + 1 + 1 + 2,
  localparam int unsigned WR_OUT_W   = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + DATA_BYTES * 8 + CNT_W
      + 1 + 1,
  localparam int unsigned JOB_OUT_W = 1 + TAG_W + QID_W + $bits(desc_t),
  localparam int unsigned DONE_IN_W = 1 + TAG_W + $bits(job_result_t),
  localparam int unsigned EVT_W      = 1 + TAG_W + QID_W + 32 + 4 + 1 + TAG_W + QID_W + 32 + 4 + 8
      + 1 + TAG_W + QID_W + 4 + 8 + 1 + TAG_W + $bits(
      cmpl_t
  ) + 4 + 8
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  // Register window, modport target: {req_valid, req_we, req_addr, req_wdata, req_wstrb} in,
  // {req_ready, rsp_valid, rsp_rdata, rsp_err} out
  input  logic [      CSR_IN_W-1:0]                csr_in_i,
  output logic [     CSR_OUT_W-1:0]                csr_out_o,
  // Global control, time base, status
  input  logic                                     enable_i,
  input  logic [              63:0]                cycle_i,
  output logic                                     qerr_evt_o,
  output logic [    MAX_QUEUES-1:0]                qerr_o,
  output logic                                     idle_o,
  // Descriptor fetch: modport req inputs and outputs
  input  logic [       RD_IN_W-1:0]                desc_rd_in_i,
  output logic [      RD_OUT_W-1:0]                desc_rd_out_o,
  // Completion record and MSI writer ports: modport wr inputs and outputs
  input  logic [       WR_IN_W-1:0]                cmpl_wr_in_i,
  output logic [      WR_OUT_W-1:0]                cmpl_wr_out_o,
  input  logic [       WR_IN_W-1:0]                msi_wr_in_i,
  output logic [      WR_OUT_W-1:0]                msi_wr_out_o,
  // Compress job: ready in, {valid, tag, qid, desc} out; done: {valid, tag, result} in,
  // ready out
  input  logic                                     cjob_ready_i,
  output logic [     JOB_OUT_W-1:0]                cjob_out_o,
  input  logic [     DONE_IN_W-1:0]                cdone_in_i,
  output logic                                     cdone_ready_o,
  // Decompress jobs and done, per inflate lane, as above
  input  logic [    NUM_ILANES-1:0]                ijob_ready_i,
  output logic [    NUM_ILANES-1:0][JOB_OUT_W-1:0] ijob_out_o,
  input  logic [    NUM_ILANES-1:0][DONE_IN_W-1:0] idone_in_i,
  output logic [    NUM_ILANES-1:0]                idone_ready_o,
  // Abort, dispatch halt and step
  output logic [DCACHE_ENTRIES-1:0]                job_abort_o,
  input  logic                                     dispatch_halt_i,
  input  logic                                     dispatch_step_i,
  output logic                                     jobs_running_o,
  // Debug events: JOB_CACHED, JOB_DISPATCH, JOB_DONE and record fields, in port order
  output logic [         EVT_W-1:0]                evt_o
);
  amp_csr_if csr_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) desc_rd_if (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) cmpl_wr_if (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) msi_wr_if (.clk_i(clk_i));
  amp_job_if cjob_if (.clk_i(clk_i));
  amp_done_if cdone_if (.clk_i(clk_i));
  amp_job_if ijob_if[NUM_ILANES] (.clk_i(clk_i));
  amp_done_if idone_if[NUM_ILANES] (.clk_i(clk_i));

  logic                                      rst_q;
  logic  [      CSR_IN_W-1:0]                csr_in_q;
  logic                                      enable_q;
  logic  [              63:0]                cycle_q;
  logic  [       RD_IN_W-1:0]                desc_rd_in_q;
  logic  [       WR_IN_W-1:0]                cmpl_wr_in_q;
  logic  [       WR_IN_W-1:0]                msi_wr_in_q;
  logic                                      cjob_ready_q;
  logic  [     DONE_IN_W-1:0]                cdone_in_q;
  logic  [    NUM_ILANES-1:0]                ijob_ready_q;
  logic  [    NUM_ILANES-1:0][DONE_IN_W-1:0] idone_in_q;
  logic                                      dispatch_halt_q;
  logic                                      dispatch_step_q;
  logic                                      qerr_evt;
  logic  [    MAX_QUEUES-1:0]                qerr;
  logic                                      idle;
  logic  [DCACHE_ENTRIES-1:0]                job_abort;
  logic                                      jobs_running;
  logic                                      evt_cached;
  logic  [         TAG_W-1:0]                evt_cached_tag;
  logic  [         QID_W-1:0]                evt_cached_qid;
  logic  [              31:0]                evt_cached_job_id;
  logic  [               3:0]                evt_cached_opcode;
  logic                                      evt_disp;
  logic  [         TAG_W-1:0]                evt_disp_tag;
  logic  [         QID_W-1:0]                evt_disp_qid;
  logic  [              31:0]                evt_disp_job_id;
  logic  [               3:0]                evt_disp_opcode;
  logic  [               7:0]                evt_disp_ilane;
  logic                                      evt_done;
  logic  [         TAG_W-1:0]                evt_done_tag;
  logic  [         QID_W-1:0]                evt_done_qid;
  logic  [               3:0]                evt_done_opcode;
  logic  [               7:0]                evt_done_status;
  logic                                      rec_evt;
  logic  [         TAG_W-1:0]                rec_tag;
  cmpl_t                                     rec;
  logic  [               3:0]                rec_opcode;
  logic  [               7:0]                rec_ilane;

  always_ff @(posedge clk_i) begin
    rst_q           <= rst_ni;
    csr_in_q        <= csr_in_i;
    enable_q        <= enable_i;
    cycle_q         <= cycle_i;
    desc_rd_in_q    <= desc_rd_in_i;
    cmpl_wr_in_q    <= cmpl_wr_in_i;
    msi_wr_in_q     <= msi_wr_in_i;
    cjob_ready_q    <= cjob_ready_i;
    cdone_in_q      <= cdone_in_i;
    ijob_ready_q    <= ijob_ready_i;
    idone_in_q      <= idone_in_i;
    dispatch_halt_q <= dispatch_halt_i;
    dispatch_step_q <= dispatch_step_i;
  end

  assign {csr_if.req_valid, csr_if.req_we, csr_if.req_addr, csr_if.req_wdata, csr_if.req_wstrb} =
      csr_in_q;
  assign {desc_rd_if.cmd_ready, desc_rd_if.rsp_valid, desc_rd_if.rsp_data, desc_rd_if.rsp_nbytes,
          desc_rd_if.rsp_last, desc_rd_if.rsp_err, desc_rd_if.rsp_resp, desc_rd_if.idle} =
      desc_rd_in_q;
  assign {cmpl_wr_if.open_ready, cmpl_wr_if.dat_ready, cmpl_wr_if.dat_full, cmpl_wr_if.sts_valid,
          cmpl_wr_if.sts_bytes, cmpl_wr_if.sts_overflow, cmpl_wr_if.sts_err,
          cmpl_wr_if.sts_resp} = cmpl_wr_in_q;
  assign {msi_wr_if.open_ready, msi_wr_if.dat_ready, msi_wr_if.dat_full, msi_wr_if.sts_valid,
          msi_wr_if.sts_bytes, msi_wr_if.sts_overflow, msi_wr_if.sts_err, msi_wr_if.sts_resp} =
      msi_wr_in_q;
  assign cjob_if.ready = cjob_ready_q;
  assign {cdone_if.valid, cdone_if.tag, cdone_if.result} = cdone_in_q;

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_ilane
    assign ijob_if[l].ready = ijob_ready_q[l];
    assign {idone_if[l].valid, idone_if[l].tag, idone_if[l].result} = idone_in_q[l];

    always_ff @(posedge clk_i) begin
      ijob_out_o[l] <= {ijob_if[l].valid, ijob_if[l].tag, ijob_if[l].qid, ijob_if[l].desc};
      idone_ready_o[l] <= idone_if[l].ready;
    end
  end

  always_ff @(posedge clk_i) begin
    csr_out_o <= {csr_if.req_ready, csr_if.rsp_valid, csr_if.rsp_rdata, csr_if.rsp_err};
    qerr_evt_o <= qerr_evt;
    qerr_o <= qerr;
    idle_o <= idle;
    desc_rd_out_o <= {
      desc_rd_if.cmd_valid,
      desc_rd_if.cmd_addr,
      desc_rd_if.cmd_len,
      desc_rd_if.cmd_tag,
      desc_rd_if.cmd_gather,
      desc_rd_if.cmd_gather_cnt,
      desc_rd_if.cmd_skip,
      desc_rd_if.rsp_ready,
      desc_rd_if.abort
    };
    cmpl_wr_out_o <= {
      cmpl_wr_if.open_valid,
      cmpl_wr_if.open_addr,
      cmpl_wr_if.open_cap,
      cmpl_wr_if.open_tag,
      cmpl_wr_if.dat_valid,
      cmpl_wr_if.dat_data,
      cmpl_wr_if.dat_nbytes,
      cmpl_wr_if.dat_last,
      cmpl_wr_if.sts_ready
    };
    msi_wr_out_o <= {
      msi_wr_if.open_valid,
      msi_wr_if.open_addr,
      msi_wr_if.open_cap,
      msi_wr_if.open_tag,
      msi_wr_if.dat_valid,
      msi_wr_if.dat_data,
      msi_wr_if.dat_nbytes,
      msi_wr_if.dat_last,
      msi_wr_if.sts_ready
    };
    cjob_out_o <= {cjob_if.valid, cjob_if.tag, cjob_if.qid, cjob_if.desc};
    cdone_ready_o <= cdone_if.ready;
    job_abort_o <= job_abort;
    jobs_running_o <= jobs_running;
    evt_o <= {
      evt_cached,
      evt_cached_tag,
      evt_cached_qid,
      evt_cached_job_id,
      evt_cached_opcode,
      evt_disp,
      evt_disp_tag,
      evt_disp_qid,
      evt_disp_job_id,
      evt_disp_opcode,
      evt_disp_ilane,
      evt_done,
      evt_done_tag,
      evt_done_qid,
      evt_done_opcode,
      evt_done_status,
      rec_evt,
      rec_tag,
      rec,
      rec_opcode,
      rec_ilane
    };
  end

  amp_qm #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_ILANES(NUM_ILANES),
    .DATA_BYTES(DATA_BYTES)
  ) u_qm (
    .clk_i              (clk_i),
    .rst_ni             (rst_q),
    .csr                (csr_if),
    .enable_i           (enable_q),
    .cycle_i            (cycle_q),
    .qerr_evt_o         (qerr_evt),
    .qerr_o             (qerr),
    .idle_o             (idle),
    .desc_rd            (desc_rd_if),
    .cmpl_wr            (cmpl_wr_if),
    .msi_wr             (msi_wr_if),
    .cjob               (cjob_if),
    .cdone              (cdone_if),
    .ijob               (ijob_if),
    .idone              (idone_if),
    .job_abort_o        (job_abort),
    .dispatch_halt_i    (dispatch_halt_q),
    .dispatch_step_i    (dispatch_step_q),
    .jobs_running_o     (jobs_running),
    .evt_cached_o       (evt_cached),
    .evt_cached_tag_o   (evt_cached_tag),
    .evt_cached_qid_o   (evt_cached_qid),
    .evt_cached_job_id_o(evt_cached_job_id),
    .evt_cached_opcode_o(evt_cached_opcode),
    .evt_disp_o         (evt_disp),
    .evt_disp_tag_o     (evt_disp_tag),
    .evt_disp_qid_o     (evt_disp_qid),
    .evt_disp_job_id_o  (evt_disp_job_id),
    .evt_disp_opcode_o  (evt_disp_opcode),
    .evt_disp_ilane_o   (evt_disp_ilane),
    .evt_done_o         (evt_done),
    .evt_done_tag_o     (evt_done_tag),
    .evt_done_qid_o     (evt_done_qid),
    .evt_done_opcode_o  (evt_done_opcode),
    .evt_done_status_o  (evt_done_status),
    .rec_evt_o          (rec_evt),
    .rec_tag_o          (rec_tag),
    .rec_o              (rec),
    .rec_opcode_o       (rec_opcode),
    .rec_ilane_o        (rec_ilane)
  );
endmodule : amp_syn_qm
