// amp_dbg: debug and performance unit top. Answers the register window 0x2000..0x2FFF
// (amp_dbg_regs), counts the selected events of the registered event bus (amp_dbg_evt,
// amp_dbg_rdlat, amp_dbg_perf), keeps the on-chip event trace (amp_dbg_tevt, amp_dbg_trace),
// writes job trace records (amp_dbg_jtrace) and drives halt, step and the debug reads
// (amp_dbg_halt). Observes the job interfaces through their mon modports; drives only csr
// responses, jtrace_wr, the halt interfaces, the debug read requests and the two dispatch lines.
// Latency: see the parts; an event is counted 3 cycles after it happens (match length bins 4,
// read latency bins 5).
// Handshakes: amp_csr_if request/response; amp_wr_if on jtrace_wr; amp_dbgrd_if requests, one
// outstanding; amp_halt_if levels and pulses from flops.
module amp_dbg
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES   = SRV_NUM_CLANES,
  parameter  int unsigned NUM_ILANES   = SRV_NUM_ILANES,
  parameter  int unsigned DATA_BYTES   = 32,
  parameter  int unsigned NUM_COUNTERS = SRV_NUM_COUNTERS,
  parameter  int unsigned TRACE_DEPTH  = SRV_TRACE_DEPTH,
  localparam int unsigned N_INST       = 1 << EVT_INST_W
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // Register window
         amp_csr_if.target                                   csr,
  // Time base and interrupt event
  input  logic             [   CYCLE_W-1:0]                  cycle_i,
  output logic                                               ovf_evt_o,
  // Events derived at the top
         amp_evt_if.dst                                      evt,
  // Side inputs of the events computed here
  input  logic             [NUM_CLANES-1:0]                  clane_in_valid_i,
  input  logic             [NUM_CLANES-1:0]                  clane_in_end_i,
  input  logic             [NUM_CLANES-1:0][N_INST-1:0][3:0] clane_len_bin_i,
  input  logic             [NUM_CLANES-1:0]                  htb_req_valid_i,
  input  logic             [NUM_CLANES-1:0]                  htb_req_take_i,
  input  logic             [NUM_CLANES-1:0]                  htb_res_valid_i,
  input  logic             [NUM_CLANES-1:0]                  htb_res_take_i,
  input  logic             [NUM_ILANES-1:0]                  ilane_in_valid_i,
  // AXI read channels (observed)
  input  logic                                               ar_valid_i,
  input  logic                                               ar_ready_i,
  input  logic             [  AXI_ID_W-1:0]                  ar_id_i,
  input  logic                                               r_valid_i,
  input  logic                                               r_ready_i,
  input  logic             [  AXI_ID_W-1:0]                  r_id_i,
  input  logic                                               r_last_i,
  // Queue manager debug outputs (one-cycle pulses with their fields)
  input  logic                                               qm_jobs_running_i,
  input  logic                                               qm_cached_i,
  input  logic             [     TAG_W-1:0]                  qm_cached_tag_i,
  input  logic             [     QID_W-1:0]                  qm_cached_qid_i,
  input  logic             [          31:0]                  qm_cached_job_id_i,
  input  logic                                               qm_disp_i,
  input  logic             [     TAG_W-1:0]                  qm_disp_tag_i,
  input  logic             [     QID_W-1:0]                  qm_disp_qid_i,
  input  logic             [           3:0]                  qm_disp_opcode_i,
  input  logic                                               qm_done_i,
  input  logic             [     TAG_W-1:0]                  qm_done_tag_i,
  input  logic             [     QID_W-1:0]                  qm_done_qid_i,
  input  logic             [           7:0]                  qm_done_status_i,
  input  logic                                               qm_rec_i,
  input  logic             [     TAG_W-1:0]                  qm_rec_tag_i,
  input  cmpl_t                                              qm_rec_data_i,
  input  logic             [           3:0]                  qm_rec_opcode_i,
  input  logic             [           7:0]                  qm_rec_ilane_i,
  // Job interfaces (observed)
         amp_job_if.mon                                      cjob,
         amp_job_if.mon                                      ijob              [NUM_ILANES],
         amp_done_if.mon                                     idone             [NUM_ILANES],
         amp_seg_if.mon                                      clane_seg         [NUM_CLANES],
         amp_done_if.mon                                     enc_done          [NUM_CLANES],
  // Job trace writer port
         amp_wr_if.wr                                        jtrace_wr,
  // Halt and step
  output logic                                               dispatch_halt_o,
  output logic                                               dispatch_step_o,
         amp_halt_if.ctl                                     enc_halt          [NUM_CLANES],
         amp_halt_if.ctl                                     ilane_halt        [NUM_ILANES],
  // Debug reads
         amp_dbgrd_if.dbg                                    dbg_hash          [NUM_CLANES],
         amp_dbgrd_if.dbg                                    dbg_hist          [NUM_CLANES],
         amp_dbgrd_if.dbg                                    dbg_code          [NUM_CLANES],
         amp_dbgrd_if.dbg                                    dbg_chist         [NUM_CLANES],
         amp_dbgrd_if.dbg                                    dbg_ihist         [NUM_ILANES]
);
  localparam int unsigned N_EVT = 1 << EVT_SEL_W;
  localparam int unsigned N_SLOTS = 4 + 2 * (NUM_CLANES + NUM_ILANES);
  localparam int unsigned N_RD_PORTS = 4 * NUM_CLANES + NUM_ILANES;
  localparam int unsigned N_LANES = NUM_CLANES + NUM_ILANES;
  localparam int unsigned IDX_W = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1;
  localparam int unsigned TPTR_W = $clog2(TRACE_DEPTH);

  if (NUM_CLANES < 1 || NUM_CLANES > 4) begin : g_check_clanes
    $error("amp_dbg: NUM_CLANES must be 1 to 4");
  end
  if (NUM_ILANES < 1 || NUM_ILANES > 2) begin : g_check_ilanes
    $error("amp_dbg: NUM_ILANES must be 1 or 2");
  end
  if (DATA_BYTES != 16 && DATA_BYTES != 32) begin : g_check_data
    $error("amp_dbg: DATA_BYTES must be 16 or 32");
  end
  if (NUM_COUNTERS < 1 || NUM_COUNTERS > 48) begin : g_check_counters
    $error("amp_dbg: NUM_COUNTERS must be 1 to 48");
  end

  // -------------------------------------------------------------------------------------------
  // Handshakes of the observed interfaces
  // -------------------------------------------------------------------------------------------
  logic [NUM_ILANES-1:0]            ijob_take;
  logic [NUM_ILANES-1:0][TAG_W-1:0] ijob_tag;
  logic [NUM_ILANES-1:0][QID_W-1:0] ijob_qid;
  logic [NUM_ILANES-1:0]            ijob_offer;
  logic [NUM_ILANES-1:0]            idone_take;
  logic [NUM_ILANES-1:0][TAG_W-1:0] idone_tag;
  logic [NUM_CLANES-1:0]            cstart_take;
  logic [NUM_CLANES-1:0][TAG_W-1:0] cstart_tag;
  logic [NUM_CLANES-1:0]            cend_take;
  logic [NUM_CLANES-1:0][TAG_W-1:0] cend_tag;
  logic [   N_LANES-1:0]            lane_stopped;
  logic                             lane_halt;
  logic                             lane_step;
  logic                             disp_offer;

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_il
    assign ijob_take[l]               = ijob[l].valid & ijob[l].ready;
    assign ijob_offer[l]              = ijob[l].valid;
    assign ijob_tag[l]                = ijob[l].tag;
    assign ijob_qid[l]                = ijob[l].qid;
    assign idone_take[l]              = idone[l].valid & idone[l].ready;
    assign idone_tag[l]               = idone[l].tag;
    assign ilane_halt[l].halt         = lane_halt;
    assign ilane_halt[l].step         = lane_step;
    assign lane_stopped[NUM_CLANES+l] = ilane_halt[l].stopped;
  end

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_cl
    assign cstart_take[l]   = clane_seg[l].valid & clane_seg[l].ready;
    assign cstart_tag[l]    = clane_seg[l].cmd.tag;
    assign cend_take[l]     = enc_done[l].valid & enc_done[l].ready;
    assign cend_tag[l]      = enc_done[l].tag;
    assign enc_halt[l].halt = lane_halt;
    assign enc_halt[l].step = lane_step;
    assign lane_stopped[l]  = enc_halt[l].stopped;
  end

  // A job offered on a dispatch port is not yet running but will be.
  assign disp_offer = cjob.valid | (|ijob_offer);

  // -------------------------------------------------------------------------------------------
  // Register block
  // -------------------------------------------------------------------------------------------
  logic                                         freeze;
  logic                                         snapshot;
  logic                                         clear;
  logic                                         sel_we;
  logic       [       IDX_W-1:0]                sel_idx;
  logic       [   EVT_SEL_W-1:0]                sel_wdata;
  logic                                         load;
  logic       [       IDX_W-1:0]                load_idx;
  logic       [            63:0]                load_value;
  logic       [NUM_COUNTERS-1:0]                ovf_clr;
  logic                                         cnt_rd;
  logic       [       IDX_W-1:0]                cnt_rd_idx;
  logic                                         cnt_rd_valid;
  logic       [            63:0]                cnt_rd_value;
  logic       [NUM_COUNTERS-1:0][EVT_SEL_W-1:0] sel;
  logic       [NUM_COUNTERS-1:0]                ovf;
  logic       [  AXI_ADDR_W-1:0]                jt_base;
  logic       [             3:0]                jt_size;
  logic                                         jt_size_we;
  logic                                         jt_enable;
  logic       [            15:0]                jt_head;
  logic       [            15:0]                jt_drops;
  logic                                         tr_enable;
  logic                                         tr_arm;
  logic       [             1:0]                tr_kind;
  logic       [       QID_W-1:0]                tr_qid;
  logic       [            31:0]                tr_id;
  logic       [            15:0]                tr_post;
  logic                                         tr_armed;
  logic                                         tr_triggered;
  logic                                         tr_stopped;
  logic                                         tr_wrapped;
  logic       [      TPTR_W-1:0]                tr_wptr;
  logic                                         tr_rd;
  logic       [      TPTR_W-1:0]                tr_rd_idx;
  logic                                         tr_rd_valid;
  logic       [            63:0]                tr_rd_data;
  halt_mode_e                                   mode;
  logic                                         step;
  logic                                         rd_start;
  logic       [             3:0]                rd_target;
  logic       [             3:0]                rd_lane;
  logic       [  DBG_ADDR_W-1:0]                rd_addr;
  logic                                         halted;
  logic                                         rd_busy;
  logic                                         rd_err;
  logic       [  DBG_DATA_W-1:0]                rd_data;

  amp_dbg_regs #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .TRACE_DEPTH (TRACE_DEPTH)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .csr           (csr),
    .freeze_o      (freeze),
    .snapshot_o    (snapshot),
    .clear_o       (clear),
    .sel_we_o      (sel_we),
    .sel_idx_o     (sel_idx),
    .sel_wdata_o   (sel_wdata),
    .load_o        (load),
    .load_idx_o    (load_idx),
    .load_value_o  (load_value),
    .ovf_clr_o     (ovf_clr),
    .cnt_rd_o      (cnt_rd),
    .cnt_rd_idx_o  (cnt_rd_idx),
    .cnt_rd_valid_i(cnt_rd_valid),
    .cnt_rd_value_i(cnt_rd_value),
    .sel_i         (sel),
    .ovf_i         (ovf),
    .jt_base_o     (jt_base),
    .jt_size_o     (jt_size),
    .jt_size_we_o  (jt_size_we),
    .jt_enable_o   (jt_enable),
    .jt_head_i     (jt_head),
    .jt_drops_i    (jt_drops),
    .tr_enable_o   (tr_enable),
    .tr_arm_o      (tr_arm),
    .tr_kind_o     (tr_kind),
    .tr_qid_o      (tr_qid),
    .tr_id_o       (tr_id),
    .tr_post_o     (tr_post),
    .tr_armed_i    (tr_armed),
    .tr_triggered_i(tr_triggered),
    .tr_stopped_i  (tr_stopped),
    .tr_wrapped_i  (tr_wrapped),
    .tr_wptr_i     (tr_wptr),
    .tr_rd_o       (tr_rd),
    .tr_rd_idx_o   (tr_rd_idx),
    .tr_rd_valid_i (tr_rd_valid),
    .tr_rd_data_i  (tr_rd_data),
    .mode_o        (mode),
    .step_o        (step),
    .rd_start_o    (rd_start),
    .rd_target_o   (rd_target),
    .rd_lane_o     (rd_lane),
    .rd_addr_o     (rd_addr),
    .halted_i      (halted),
    .rd_busy_i     (rd_busy),
    .rd_err_i      (rd_err),
    .rd_data_i     (rd_data)
  );

  // -------------------------------------------------------------------------------------------
  // Events and counters
  // -------------------------------------------------------------------------------------------
  logic [N_INST-1:0]      rdlat_bin;
  logic [ N_EVT-1:0][7:0] evt_bus;

  // Bits of the event bus that can be non-zero: the amount width of each kind (register map,
  // "Performance events"; the top's event table) at the instances the configuration has. All
  // other bits are zero by construction. The bus register and the counters' selects are built
  // for these bits only, so each select is a multiplexer over the events that exist instead of
  // 256 x 8 bits; an event added to the bus must be given its bits here.
  localparam int unsigned N_WR_GROUPS = 6;  // STALL_WR groups (register map)

  function automatic logic [N_EVT-1:0][7:0] evt_bits();
    logic        [N_EVT-1:0][7:0] m;
    int unsigned                  n_inst;
    logic        [      7:0]      amt;
    m = '0;
    for (int unsigned k = 0; k < (1 << (EVT_SEL_W - EVT_INST_W)); k++) begin
      case (evt_kind_e'(k))
        EVK_CYCLES, EVK_RD_BURSTS, EVK_WR_BURSTS, EVK_JOBS_DONE, EVK_HTB_TABLES, EVK_ERRORS,
        EVK_RD_LAT_BIN: begin
          n_inst = N_INST;
          amt    = 8'h01;
        end
        EVK_MATCH_LEN_BIN: begin
          n_inst = N_INST;
          amt    = 8'hff;
        end
        EVK_CL_BYTES_IN, EVK_CL_BYTES_OUT, EVK_LIT_TOKENS, EVK_MATCH_TOKENS, EVK_HASH_BANK_DROP,
        EVK_CHAIN_DEPTH: begin
          n_inst = NUM_CLANES;
          amt    = 8'hff;
        end
        EVK_STALL_FEED, EVK_STALL_ENC_OUT, EVK_STALL_HTB: begin
          n_inst = NUM_CLANES;
          amt    = 8'h01;
        end
        EVK_STALL_WR: begin
          n_inst = N_WR_GROUPS;
          amt    = 8'h01;
        end
        EVK_IL_BYTES_IN, EVK_IL_BYTES_OUT: begin
          n_inst = NUM_ILANES;
          amt    = 8'hff;
        end
        EVK_STALL_IL_IN, EVK_STALL_IL_OUT: begin
          n_inst = NUM_ILANES;
          amt    = 8'h01;
        end
        default: begin
          n_inst = 0;
          amt    = 8'h00;
        end
      endcase
      for (int unsigned i = 0; i < n_inst; i++) begin
        m[(k<<EVT_INST_W)|i] = amt;
      end
    end
    return m;
  endfunction

  localparam logic [N_EVT-1:0][7:0] EVT_USED = evt_bits();

  amp_dbg_rdlat u_rdlat (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cycle_i   (cycle_i[15:0]),
    .ar_valid_i(ar_valid_i),
    .ar_ready_i(ar_ready_i),
    .ar_id_i   (ar_id_i),
    .r_valid_i (r_valid_i),
    .r_ready_i (r_ready_i),
    .r_id_i    (r_id_i),
    .r_last_i  (r_last_i),
    .bin_o     (rdlat_bin)
  );

  amp_dbg_evt #(
    .NUM_CLANES(NUM_CLANES),
    .NUM_ILANES(NUM_ILANES),
    .EVT_USED  (EVT_USED)
  ) u_evt (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .evt             (evt),
    .clane_start_i   (cstart_take),
    .clane_in_valid_i(clane_in_valid_i),
    .clane_in_end_i  (clane_in_end_i),
    .clane_len_bin_i (clane_len_bin_i),
    .htb_req_valid_i (htb_req_valid_i),
    .htb_req_take_i  (htb_req_take_i),
    .htb_res_valid_i (htb_res_valid_i),
    .htb_res_take_i  (htb_res_take_i),
    .ilane_start_i   (ijob_take),
    .ilane_end_i     (idone_take),
    .ilane_in_valid_i(ilane_in_valid_i),
    .rdlat_bin_i     (rdlat_bin),
    .evt_o           (evt_bus)
  );

  amp_dbg_perf #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .EVT_USED    (EVT_USED)
  ) u_perf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .evt_i       (evt_bus),
    .freeze_i    (freeze),
    .snapshot_i  (snapshot),
    .clear_i     (clear),
    .sel_we_i    (sel_we),
    .sel_idx_i   (sel_idx),
    .sel_wdata_i (sel_wdata),
    .load_i      (load),
    .load_idx_i  (load_idx),
    .load_value_i(load_value),
    .ovf_clr_i   (ovf_clr),
    .rd_req_i    (cnt_rd),
    .rd_idx_i    (cnt_rd_idx),
    .rd_valid_o  (cnt_rd_valid),
    .rd_value_o  (cnt_rd_value),
    .sel_o       (sel),
    .ovf_o       (ovf),
    .ovf_evt_o   (ovf_evt_o)
  );

  // -------------------------------------------------------------------------------------------
  // Event trace
  // -------------------------------------------------------------------------------------------
  logic [N_SLOTS-1:0]       slot_valid;
  logic [N_SLOTS-1:0][31:0] slot_word;
  logic [N_SLOTS-1:0]       slot_id_match;
  logic [       31:0]       slot_cycle;

  amp_dbg_tevt #(
    .NUM_CLANES(NUM_CLANES),
    .NUM_ILANES(NUM_ILANES)
  ) u_tevt (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cycle_i        (cycle_i[31:0]),
    .trig_id_i      (tr_id),
    .cached_i       (qm_cached_i),
    .cached_tag_i   (qm_cached_tag_i),
    .cached_qid_i   (qm_cached_qid_i),
    .cached_job_id_i(qm_cached_job_id_i),
    .disp_i         (qm_disp_i),
    .disp_tag_i     (qm_disp_tag_i),
    .disp_qid_i     (qm_disp_qid_i),
    .disp_opcode_i  (qm_disp_opcode_i),
    .done_i         (qm_done_i),
    .done_tag_i     (qm_done_tag_i),
    .done_qid_i     (qm_done_qid_i),
    .done_status_i  (qm_done_status_i),
    .rec_i          (qm_rec_i),
    .rec_tag_i      (qm_rec_tag_i),
    .rec_qid_i      (qm_rec_data_i.hdr.qid[QID_W-1:0]),
    .rec_status_i   (qm_rec_data_i.hdr.status),
    .cstart_i       (cstart_take),
    .cstart_tag_i   (cstart_tag),
    .cend_i         (cend_take),
    .cend_tag_i     (cend_tag),
    .istart_i       (ijob_take),
    .istart_tag_i   (ijob_tag),
    .istart_qid_i   (ijob_qid),
    .iend_i         (idone_take),
    .iend_tag_i     (idone_tag),
    .slot_valid_o   (slot_valid),
    .slot_word_o    (slot_word),
    .slot_id_match_o(slot_id_match),
    .slot_cycle_o   (slot_cycle)
  );

  amp_dbg_trace #(
    .N_SLOTS    (N_SLOTS),
    .TRACE_DEPTH(TRACE_DEPTH)
  ) u_trace (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_valid_i   (slot_valid),
    .slot_word_i    (slot_word),
    .slot_id_match_i(slot_id_match),
    .slot_cycle_i   (slot_cycle),
    .enable_i       (tr_enable),
    .arm_i          (tr_arm),
    .trig_kind_i    (tr_kind),
    .trig_qid_i     (tr_qid),
    .post_i         (tr_post),
    .armed_o        (tr_armed),
    .triggered_o    (tr_triggered),
    .stopped_o      (tr_stopped),
    .wrapped_o      (tr_wrapped),
    .wptr_o         (tr_wptr),
    .rd_req_i       (tr_rd),
    .rd_idx_i       (tr_rd_idx),
    .rd_valid_o     (tr_rd_valid),
    .rd_data_o      (tr_rd_data)
  );

  // -------------------------------------------------------------------------------------------
  // Job trace
  // -------------------------------------------------------------------------------------------
  amp_dbg_jtrace #(
    .NUM_CLANES(NUM_CLANES),
    .DATA_BYTES(DATA_BYTES)
  ) u_jtrace (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (jt_enable),
    .base_i       (jt_base),
    .size_i       (jt_size),
    .size_we_i    (jt_size_we),
    .head_o       (jt_head),
    .drops_o      (jt_drops),
    .cached_i     (qm_cached_i),
    .cached_tag_i (qm_cached_tag_i),
    .cstart_take_i(cstart_take),
    .cstart_tag_i (cstart_tag),
    .rec_i        (qm_rec_i),
    .rec_tag_i    (qm_rec_tag_i),
    .rec_data_i   (qm_rec_data_i),
    .rec_opcode_i (qm_rec_opcode_i),
    .rec_ilane_i  (qm_rec_ilane_i),
    .jtrace_wr    (jtrace_wr)
  );

  // -------------------------------------------------------------------------------------------
  // Halt, step and debug reads
  // -------------------------------------------------------------------------------------------
  logic [N_RD_PORTS-1:0]                 rd_req_valid;
  logic [N_RD_PORTS-1:0]                 rd_req_ready;
  logic [DBG_ADDR_W-1:0]                 rd_req_addr;
  logic [N_RD_PORTS-1:0]                 rd_rsp_valid;
  logic [N_RD_PORTS-1:0][DBG_DATA_W-1:0] rd_rsp_data;
  logic [N_RD_PORTS-1:0]                 rd_rsp_err;

  // Debug read port p: target * NUM_CLANES + lane (HASH, HIST, CODE, CHIST), then IHIST.
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_rd_cl
    localparam int unsigned P_HASH = 32'(DRT_HASH) * NUM_CLANES + l;
    localparam int unsigned P_HIST = 32'(DRT_HIST) * NUM_CLANES + l;
    localparam int unsigned P_CODE = 32'(DRT_CODE) * NUM_CLANES + l;
    localparam int unsigned P_CHIST = 32'(DRT_CHIST) * NUM_CLANES + l;

    assign dbg_hash[l].req_valid  = rd_req_valid[P_HASH];
    assign dbg_hash[l].req_addr   = rd_req_addr;
    assign rd_req_ready[P_HASH]   = dbg_hash[l].req_ready;
    assign rd_rsp_valid[P_HASH]   = dbg_hash[l].rsp_valid;
    assign rd_rsp_data[P_HASH]    = dbg_hash[l].rsp_data;
    assign rd_rsp_err[P_HASH]     = dbg_hash[l].rsp_err;

    assign dbg_hist[l].req_valid  = rd_req_valid[P_HIST];
    assign dbg_hist[l].req_addr   = rd_req_addr;
    assign rd_req_ready[P_HIST]   = dbg_hist[l].req_ready;
    assign rd_rsp_valid[P_HIST]   = dbg_hist[l].rsp_valid;
    assign rd_rsp_data[P_HIST]    = dbg_hist[l].rsp_data;
    assign rd_rsp_err[P_HIST]     = dbg_hist[l].rsp_err;

    assign dbg_code[l].req_valid  = rd_req_valid[P_CODE];
    assign dbg_code[l].req_addr   = rd_req_addr;
    assign rd_req_ready[P_CODE]   = dbg_code[l].req_ready;
    assign rd_rsp_valid[P_CODE]   = dbg_code[l].rsp_valid;
    assign rd_rsp_data[P_CODE]    = dbg_code[l].rsp_data;
    assign rd_rsp_err[P_CODE]     = dbg_code[l].rsp_err;

    assign dbg_chist[l].req_valid = rd_req_valid[P_CHIST];
    assign dbg_chist[l].req_addr  = rd_req_addr;
    assign rd_req_ready[P_CHIST]  = dbg_chist[l].req_ready;
    assign rd_rsp_valid[P_CHIST]  = dbg_chist[l].rsp_valid;
    assign rd_rsp_data[P_CHIST]   = dbg_chist[l].rsp_data;
    assign rd_rsp_err[P_CHIST]    = dbg_chist[l].rsp_err;
  end

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_rd_il
    localparam int unsigned P_IHIST = 4 * NUM_CLANES + l;

    assign dbg_ihist[l].req_valid = rd_req_valid[P_IHIST];
    assign dbg_ihist[l].req_addr  = rd_req_addr;
    assign rd_req_ready[P_IHIST]  = dbg_ihist[l].req_ready;
    assign rd_rsp_valid[P_IHIST]  = dbg_ihist[l].rsp_valid;
    assign rd_rsp_data[P_IHIST]   = dbg_ihist[l].rsp_data;
    assign rd_rsp_err[P_IHIST]    = dbg_ihist[l].rsp_err;
  end

  amp_dbg_halt #(
    .NUM_CLANES(NUM_CLANES),
    .NUM_ILANES(NUM_ILANES)
  ) u_halt (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mode_i         (mode),
    .step_i         (step),
    .rd_start_i     (rd_start),
    .rd_target_i    (rd_target),
    .rd_lane_i      (rd_lane),
    .rd_addr_i      (rd_addr),
    .halted_o       (halted),
    .rd_busy_o      (rd_busy),
    .rd_err_o       (rd_err),
    .rd_data_o      (rd_data),
    .disp_offer_i   (disp_offer),
    .disp_evt_i     (qm_disp_i),
    .jobs_running_i (qm_jobs_running_i),
    .dispatch_halt_o(dispatch_halt_o),
    .dispatch_step_o(dispatch_step_o),
    .lane_halt_o    (lane_halt),
    .lane_step_o    (lane_step),
    .lane_stopped_i (lane_stopped),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready),
    .rd_req_addr_o  (rd_req_addr),
    .rd_rsp_valid_i (rd_rsp_valid),
    .rd_rsp_data_i  (rd_rsp_data),
    .rd_rsp_err_i   (rd_rsp_err)
  );

  // Fields of the observed interfaces that no part uses.
  logic unused_mon;
  assign unused_mon = ^{cycle_i[CYCLE_W-1:32]};
endmodule : amp_dbg
