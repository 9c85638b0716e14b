// amp_syn_dbg: flat-port top of the debug and performance unit (amp_dbg, server parameters, the
// event bus width of amp_top) for unit-by-unit synthesis (syn/config.mk with AMP_UNIT=dbg): the
// synthesis front end cannot take interface ports at the top. For timing only, never
// simulated: every port is registered once (reset included, as the top's reset register per
// unit does), so that the unit's own paths are timed from and to flops, as they are at the top,
// and not against the I/O budget. Each interface's inputs and outputs are one flat vector each
// (per lane for the lane ports), in the order of the interface's modport; of the observed job,
// done and segment interfaces only the fields the unit reads are ports. The boundary registers
// add one cycle each way; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_dbg
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned NUM_CLANES = BRINGUP ? BU_NUM_CLANES : SRV_NUM_CLANES,
  parameter int unsigned NUM_ILANES = BRINGUP ? BU_NUM_ILANES : SRV_NUM_ILANES,
  parameter int unsigned DATA_BYTES = (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W) / 8,
  parameter int unsigned NUM_COUNTERS = BRINGUP ? BU_NUM_COUNTERS : SRV_NUM_COUNTERS,
  parameter int unsigned TRACE_DEPTH = BRINGUP ? BU_TRACE_DEPTH : SRV_TRACE_DEPTH,
  localparam int unsigned N_EVT = 1 << EVT_SEL_W,
  localparam int unsigned N_INST = 1 << EVT_INST_W,
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1),
  localparam int unsigned CSR_IN_W = 1 + 1 + CSR_ADDR_W + CSR_DATA_W + CSR_STRB_W,
  localparam int unsigned CSR_OUT_W = 1 + 1 + CSR_DATA_W + 1,
  localparam int unsigned WR_IN_W = 1 + 1 + 1 + 1 + LEN_W + 1 + 1 + 2,
  localparam int unsigned WR_OUT_W     = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + DATA_BYTES * 8 +
      CNT_W + 1 + 1,
  // Observed side inputs: clane in valid and end, length bins, table-builder handshakes,
  // inflate in valid
  localparam int unsigned SIDE_W = NUM_CLANES * (2 + N_INST * 4 + 4) + NUM_ILANES,
  // Observed AXI read channels: {ar_valid, ar_ready, ar_id, r_valid, r_ready, r_id, r_last}
  localparam int unsigned AXIR_W = 2 + AXI_ID_W + 2 + AXI_ID_W + 1,
  // Queue manager debug outputs, in the unit's port order
  localparam int unsigned QM_W         = 1 + 1 + TAG_W + QID_W + 32 + 1 + TAG_W + QID_W + 4 + 1 +
      TAG_W + QID_W + 8 + 1 + TAG_W + $bits(
      cmpl_t
  ) + 4 + 8,
  // Observed jobs: cjob valid; per inflate lane {valid, ready, tag, qid} of the job and
  // {valid, ready, tag} of its done; per compression lane {valid, ready, tag} of the segment
  // command and of the encoder's done
  localparam int unsigned OBS_W        = 1 + NUM_ILANES * (2 + TAG_W + QID_W + 2 + TAG_W) +
      NUM_CLANES * (2 + TAG_W + 2 + TAG_W),
  localparam int unsigned DRD_IN_W = 1 + 1 + DBG_DATA_W + 1,
  localparam int unsigned DRD_OUT_W = 1 + DBG_ADDR_W
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // Register window, modport target: {req_valid, req_we, req_addr, req_wdata, req_wstrb} in,
  // {req_ready, rsp_valid, rsp_rdata, rsp_err} out
  input  logic [  CSR_IN_W-1:0]                csr_in_i,
  output logic [ CSR_OUT_W-1:0]                csr_out_o,
  // Time base, counter overflow event
  input  logic [   CYCLE_W-1:0]                cycle_i,
  output logic                                 ovf_evt_o,
  // Event bus
  input  logic [     N_EVT-1:0][          7:0] evt_inc_i,
  // Side inputs, AXI read channels, queue manager debug outputs, observed jobs
  input  logic [    SIDE_W-1:0]                side_i,
  input  logic [    AXIR_W-1:0]                axir_i,
  input  logic [      QM_W-1:0]                qm_i,
  input  logic [     OBS_W-1:0]                obs_i,
  // Job trace writer port: modport wr inputs and outputs
  input  logic [   WR_IN_W-1:0]                jtrace_wr_in_i,
  output logic [  WR_OUT_W-1:0]                jtrace_wr_out_o,
  // Dispatch halt and step; lane halts: stopped in, {halt, step} out, per lane
  output logic                                 dispatch_halt_o,
  output logic                                 dispatch_step_o,
  input  logic [NUM_CLANES-1:0]                enc_stopped_i,
  output logic [NUM_CLANES-1:0][          1:0] enc_halt_o,
  input  logic [NUM_ILANES-1:0]                ilane_stopped_i,
  output logic [NUM_ILANES-1:0][          1:0] ilane_halt_o,
  // Debug reads, modport dbg: {req_ready, rsp_valid, rsp_data, rsp_err} in,
  // {req_valid, req_addr} out; per lane: hash, histogram, code, compression history; per
  // inflate lane: history
  input  logic [NUM_CLANES-1:0][ DRD_IN_W-1:0] hash_in_i,
  output logic [NUM_CLANES-1:0][DRD_OUT_W-1:0] hash_out_o,
  input  logic [NUM_CLANES-1:0][ DRD_IN_W-1:0] hist_in_i,
  output logic [NUM_CLANES-1:0][DRD_OUT_W-1:0] hist_out_o,
  input  logic [NUM_CLANES-1:0][ DRD_IN_W-1:0] code_in_i,
  output logic [NUM_CLANES-1:0][DRD_OUT_W-1:0] code_out_o,
  input  logic [NUM_CLANES-1:0][ DRD_IN_W-1:0] chist_in_i,
  output logic [NUM_CLANES-1:0][DRD_OUT_W-1:0] chist_out_o,
  input  logic [NUM_ILANES-1:0][ DRD_IN_W-1:0] ihist_in_i,
  output logic [NUM_ILANES-1:0][DRD_OUT_W-1:0] ihist_out_o
);
  amp_csr_if csr_if (.clk_i(clk_i));
  amp_evt_if #(.N_EVT(N_EVT)) evt_if (.clk_i(clk_i));
  amp_job_if cjob_if (.clk_i(clk_i));
  amp_job_if ijob_if[NUM_ILANES] (.clk_i(clk_i));
  amp_done_if idone_if[NUM_ILANES] (.clk_i(clk_i));
  amp_seg_if clane_seg_if[NUM_CLANES] (.clk_i(clk_i));
  amp_done_if enc_done_if[NUM_CLANES] (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) jtrace_wr_if (.clk_i(clk_i));
  amp_halt_if enc_halt_if[NUM_CLANES] (.clk_i(clk_i));
  amp_halt_if ilane_halt_if[NUM_ILANES] (.clk_i(clk_i));
  amp_dbgrd_if hash_if[NUM_CLANES] (.clk_i(clk_i));
  amp_dbgrd_if hist_if[NUM_CLANES] (.clk_i(clk_i));
  amp_dbgrd_if code_if[NUM_CLANES] (.clk_i(clk_i));
  amp_dbgrd_if chist_if[NUM_CLANES] (.clk_i(clk_i));
  amp_dbgrd_if ihist_if[NUM_ILANES] (.clk_i(clk_i));

  logic                                    rst_q;
  logic  [  CSR_IN_W-1:0]                  csr_in_q;
  logic  [   CYCLE_W-1:0]                  cycle_q;
  logic  [    SIDE_W-1:0]                  side_q;
  logic  [    AXIR_W-1:0]                  axir_q;
  logic  [      QM_W-1:0]                  qm_q;
  logic  [     OBS_W-1:0]                  obs_q;
  logic  [   WR_IN_W-1:0]                  jtrace_wr_in_q;
  logic                                    ovf_evt;
  logic                                    dispatch_halt;
  logic                                    dispatch_step;
  // Side inputs, AXI read channels and queue manager outputs, unpacked
  logic  [NUM_CLANES-1:0]                  clane_in_valid;
  logic  [NUM_CLANES-1:0]                  clane_in_end;
  logic  [NUM_CLANES-1:0][N_INST-1:0][3:0] clane_len_bin;
  logic  [NUM_CLANES-1:0]                  htb_req_valid;
  logic  [NUM_CLANES-1:0]                  htb_req_take;
  logic  [NUM_CLANES-1:0]                  htb_res_valid;
  logic  [NUM_CLANES-1:0]                  htb_res_take;
  logic  [NUM_ILANES-1:0]                  ilane_in_valid;
  logic                                    ar_valid;
  logic                                    ar_ready;
  logic  [  AXI_ID_W-1:0]                  ar_id;
  logic                                    r_valid;
  logic                                    r_ready;
  logic  [  AXI_ID_W-1:0]                  r_id;
  logic                                    r_last;
  logic                                    qm_jobs_running;
  logic                                    qm_cached;
  logic  [     TAG_W-1:0]                  qm_cached_tag;
  logic  [     QID_W-1:0]                  qm_cached_qid;
  logic  [          31:0]                  qm_cached_job_id;
  logic                                    qm_disp;
  logic  [     TAG_W-1:0]                  qm_disp_tag;
  logic  [     QID_W-1:0]                  qm_disp_qid;
  logic  [           3:0]                  qm_disp_opcode;
  logic                                    qm_done;
  logic  [     TAG_W-1:0]                  qm_done_tag;
  logic  [     QID_W-1:0]                  qm_done_qid;
  logic  [           7:0]                  qm_done_status;
  logic                                    qm_rec;
  logic  [     TAG_W-1:0]                  qm_rec_tag;
  cmpl_t                                   qm_rec_data;
  logic  [           3:0]                  qm_rec_opcode;
  logic  [           7:0]                  qm_rec_ilane;
  // Observed jobs, unpacked
  logic  [NUM_ILANES-1:0][       1:0]      ijob_hs;
  logic  [NUM_ILANES-1:0][ TAG_W-1:0]      ijob_tag;
  logic  [NUM_ILANES-1:0][ QID_W-1:0]      ijob_qid;
  logic  [NUM_ILANES-1:0][       1:0]      idone_hs;
  logic  [NUM_ILANES-1:0][ TAG_W-1:0]      idone_tag;
  logic  [NUM_CLANES-1:0][       1:0]      cseg_hs;
  logic  [NUM_CLANES-1:0][ TAG_W-1:0]      cseg_tag;
  logic  [NUM_CLANES-1:0][       1:0]      cdone_hs;
  logic  [NUM_CLANES-1:0][ TAG_W-1:0]      cdone_tag;

  always_ff @(posedge clk_i) begin
    rst_q          <= rst_ni;
    csr_in_q       <= csr_in_i;
    cycle_q        <= cycle_i;
    evt_if.inc     <= evt_inc_i;
    side_q         <= side_i;
    axir_q         <= axir_i;
    qm_q           <= qm_i;
    obs_q          <= obs_i;
    jtrace_wr_in_q <= jtrace_wr_in_i;
  end

  assign {csr_if.req_valid, csr_if.req_we, csr_if.req_addr, csr_if.req_wdata, csr_if.req_wstrb} =
      csr_in_q;
  assign {clane_in_valid, clane_in_end, clane_len_bin, htb_req_valid, htb_req_take, htb_res_valid,
          htb_res_take, ilane_in_valid} = side_q;
  assign {ar_valid, ar_ready, ar_id, r_valid, r_ready, r_id, r_last} = axir_q;
  assign {qm_jobs_running, qm_cached, qm_cached_tag, qm_cached_qid, qm_cached_job_id, qm_disp,
          qm_disp_tag, qm_disp_qid, qm_disp_opcode, qm_done, qm_done_tag, qm_done_qid,
          qm_done_status, qm_rec, qm_rec_tag, qm_rec_data, qm_rec_opcode, qm_rec_ilane} = qm_q;
  assign {cjob_if.valid, ijob_hs, ijob_tag, ijob_qid, idone_hs, idone_tag, cseg_hs, cseg_tag,
          cdone_hs, cdone_tag} = obs_q;
  assign {jtrace_wr_if.open_ready, jtrace_wr_if.dat_ready, jtrace_wr_if.dat_full,
          jtrace_wr_if.sts_valid, jtrace_wr_if.sts_bytes, jtrace_wr_if.sts_overflow,
          jtrace_wr_if.sts_err, jtrace_wr_if.sts_resp} = jtrace_wr_in_q;

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_ilane
    logic                stopped_q;
    logic [DRD_IN_W-1:0] ihist_in_q;

    always_ff @(posedge clk_i) begin
      stopped_q  <= ilane_stopped_i[l];
      ihist_in_q <= ihist_in_i[l];
    end

    assign {ijob_if[l].valid, ijob_if[l].ready} = ijob_hs[l];
    assign ijob_if[l].tag = ijob_tag[l];
    assign ijob_if[l].qid = ijob_qid[l];
    assign {idone_if[l].valid, idone_if[l].ready} = idone_hs[l];
    assign idone_if[l].tag = idone_tag[l];
    assign ilane_halt_if[l].stopped = stopped_q;
    assign {ihist_if[l].req_ready, ihist_if[l].rsp_valid, ihist_if[l].rsp_data,
            ihist_if[l].rsp_err} = ihist_in_q;

    always_ff @(posedge clk_i) begin
      ilane_halt_o[l] <= {ilane_halt_if[l].halt, ilane_halt_if[l].step};
      ihist_out_o[l]  <= {ihist_if[l].req_valid, ihist_if[l].req_addr};
    end
  end

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_clane
    logic                stopped_q;
    logic [DRD_IN_W-1:0] hash_in_q;
    logic [DRD_IN_W-1:0] hist_in_q;
    logic [DRD_IN_W-1:0] code_in_q;
    logic [DRD_IN_W-1:0] chist_in_q;

    always_ff @(posedge clk_i) begin
      stopped_q  <= enc_stopped_i[l];
      hash_in_q  <= hash_in_i[l];
      hist_in_q  <= hist_in_i[l];
      code_in_q  <= code_in_i[l];
      chist_in_q <= chist_in_i[l];
    end

    assign {clane_seg_if[l].valid, clane_seg_if[l].ready} = cseg_hs[l];
    assign clane_seg_if[l].cmd.tag = cseg_tag[l];
    assign {enc_done_if[l].valid, enc_done_if[l].ready} = cdone_hs[l];
    assign enc_done_if[l].tag = cdone_tag[l];
    assign enc_halt_if[l].stopped = stopped_q;
    assign {hash_if[l].req_ready, hash_if[l].rsp_valid, hash_if[l].rsp_data, hash_if[l].rsp_err} =
        hash_in_q;
    assign {hist_if[l].req_ready, hist_if[l].rsp_valid, hist_if[l].rsp_data, hist_if[l].rsp_err} =
        hist_in_q;
    assign {code_if[l].req_ready, code_if[l].rsp_valid, code_if[l].rsp_data, code_if[l].rsp_err} =
        code_in_q;
    assign {chist_if[l].req_ready, chist_if[l].rsp_valid, chist_if[l].rsp_data,
            chist_if[l].rsp_err} = chist_in_q;

    always_ff @(posedge clk_i) begin
      enc_halt_o[l]  <= {enc_halt_if[l].halt, enc_halt_if[l].step};
      hash_out_o[l]  <= {hash_if[l].req_valid, hash_if[l].req_addr};
      hist_out_o[l]  <= {hist_if[l].req_valid, hist_if[l].req_addr};
      code_out_o[l]  <= {code_if[l].req_valid, code_if[l].req_addr};
      chist_out_o[l] <= {chist_if[l].req_valid, chist_if[l].req_addr};
    end
  end

  always_ff @(posedge clk_i) begin
    csr_out_o <= {csr_if.req_ready, csr_if.rsp_valid, csr_if.rsp_rdata, csr_if.rsp_err};
    ovf_evt_o <= ovf_evt;
    jtrace_wr_out_o <= {
      jtrace_wr_if.open_valid,
      jtrace_wr_if.open_addr,
      jtrace_wr_if.open_cap,
      jtrace_wr_if.open_tag,
      jtrace_wr_if.dat_valid,
      jtrace_wr_if.dat_data,
      jtrace_wr_if.dat_nbytes,
      jtrace_wr_if.dat_last,
      jtrace_wr_if.sts_ready
    };
    dispatch_halt_o <= dispatch_halt;
    dispatch_step_o <= dispatch_step;
  end

  amp_dbg #(
    .NUM_CLANES  (NUM_CLANES),
    .NUM_ILANES  (NUM_ILANES),
    .DATA_BYTES  (DATA_BYTES),
    .NUM_COUNTERS(NUM_COUNTERS),
    .TRACE_DEPTH (TRACE_DEPTH)
  ) u_dbg (
    .clk_i             (clk_i),
    .rst_ni            (rst_q),
    .csr               (csr_if),
    .cycle_i           (cycle_q),
    .ovf_evt_o         (ovf_evt),
    .evt               (evt_if),
    .clane_in_valid_i  (clane_in_valid),
    .clane_in_end_i    (clane_in_end),
    .clane_len_bin_i   (clane_len_bin),
    .htb_req_valid_i   (htb_req_valid),
    .htb_req_take_i    (htb_req_take),
    .htb_res_valid_i   (htb_res_valid),
    .htb_res_take_i    (htb_res_take),
    .ilane_in_valid_i  (ilane_in_valid),
    .ar_valid_i        (ar_valid),
    .ar_ready_i        (ar_ready),
    .ar_id_i           (ar_id),
    .r_valid_i         (r_valid),
    .r_ready_i         (r_ready),
    .r_id_i            (r_id),
    .r_last_i          (r_last),
    .qm_jobs_running_i (qm_jobs_running),
    .qm_cached_i       (qm_cached),
    .qm_cached_tag_i   (qm_cached_tag),
    .qm_cached_qid_i   (qm_cached_qid),
    .qm_cached_job_id_i(qm_cached_job_id),
    .qm_disp_i         (qm_disp),
    .qm_disp_tag_i     (qm_disp_tag),
    .qm_disp_qid_i     (qm_disp_qid),
    .qm_disp_opcode_i  (qm_disp_opcode),
    .qm_done_i         (qm_done),
    .qm_done_tag_i     (qm_done_tag),
    .qm_done_qid_i     (qm_done_qid),
    .qm_done_status_i  (qm_done_status),
    .qm_rec_i          (qm_rec),
    .qm_rec_tag_i      (qm_rec_tag),
    .qm_rec_data_i     (qm_rec_data),
    .qm_rec_opcode_i   (qm_rec_opcode),
    .qm_rec_ilane_i    (qm_rec_ilane),
    .cjob              (cjob_if),
    .ijob              (ijob_if),
    .idone             (idone_if),
    .clane_seg         (clane_seg_if),
    .enc_done          (enc_done_if),
    .jtrace_wr         (jtrace_wr_if),
    .dispatch_halt_o   (dispatch_halt),
    .dispatch_step_o   (dispatch_step),
    .enc_halt          (enc_halt_if),
    .ilane_halt        (ilane_halt_if),
    .dbg_hash          (hash_if),
    .dbg_hist          (hist_if),
    .dbg_code          (code_if),
    .dbg_chist         (chist_if),
    .dbg_ihist         (ihist_if)
  );
endmodule : amp_syn_dbg
