// amp_seg_sched: job scheduler of the segment unit. Takes compress jobs in dispatch order into job
// slots (JOB_SLOTS = 2 * NUM_CLANES), splits each (amp_seg_split) and issues its segments in
// order, one per cycle at most, each to a lane that is free for it and within the job's lane
// limit r (the descriptor's lanes, clamped; auto: NUM_CLANES): the lowest-indexed such lane with
// no segment, else the lowest-indexed one whose other segment has started its front side (a lane
// runs up to two segments); a lane the job does not hold only while it holds fewer than r. The
// start carries the job's prime forwarding length F. Collects the lanes' segment
// results and stop events per slot (abort of the job's tag, read error, write error, overflow from
// the placement block): a stop is raised to the lanes and the placement block and cancels the job's
// segments not yet issued. A job's result (status by priority abort, read error, write error,
// overflow; byte counts; combined checksum) is formed when all its issued segments are done;
// results of the slots go round robin into the done register, which holds tag and result until
// done.ready. job.ready is high when the job can be taken.
// Latency: segment 0 ten cycles after the job is taken, each next one five cycles after the
// previous issue; a result reaches done one cycle after it is complete.
module amp_seg_sched
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned CWIN_BYTES = 32768,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned JOB_SLOTS  = 2 * NUM_CLANES,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned LIM_W      = $clog2(NUM_CLANES + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  // Jobs from the queue manager
  amp_job_if.dst job,
  // Results to the queue manager
  amp_done_if.src done,
  // Abort from the queue manager: bit t high while job tag t is being aborted
  input logic [DCACHE_ENTRIES-1:0] job_abort_i,
  // Segment start
  input logic [NUM_CLANES-1:0] lane_idle_i,  // free for a segment
  input logic [NUM_CLANES-1:0] lane_empty_i,  // no segment at all
  input logic [NUM_CLANES-1:0][1:0] lane_ctx_valid_i,  // the lanes' contexts and their slots
  input logic [NUM_CLANES-1:0][1:0][SLOT_W-1:0] lane_ctx_slot_i,
  output logic [NUM_CLANES-1:0] lane_start_o,
  output seg_cmd_t start_cmd_o,
  output logic [SLOT_W-1:0] start_slot_o,
  output logic [LEN_W-1:0] start_after_o,
  output logic [SEG_IDX_W-1:0] start_seg_o,
  output logic [PFWD_LEN_W-1:0] start_fwd_o,
  // Lane limit of each job slot (for the bound checker)
  output logic [JOB_SLOTS-1:0][LIM_W-1:0] slot_lim_o,
  // Segment results (valid/ready) and read errors (pulse) of the lanes
  input logic [NUM_CLANES-1:0] lane_res_valid_i,
  output logic [NUM_CLANES-1:0] lane_res_ready_o,
  input logic [NUM_CLANES-1:0][SLOT_W-1:0] lane_res_slot_i,
  input logic [NUM_CLANES-1:0][LEN_W-1:0] lane_res_bytes_i,
  input logic [NUM_CLANES-1:0][7:0] lane_res_status_i,
  input logic [NUM_CLANES-1:0][7:0] lane_res_err_i,
  input logic [NUM_CLANES-1:0] lane_rderr_i,
  input logic [NUM_CLANES-1:0][SLOT_W-1:0] lane_rderr_slot_i,
  input logic [NUM_CLANES-1:0][1:0] lane_rderr_resp_i,
  // Job slots: start (segment count to the combine unit), stop, overflow, combined checksums
  output logic [JOB_SLOTS-1:0] slot_start_o,
  output logic [SEG_CNT_W-1:0] slot_seg_cnt_o,
  output logic [JOB_SLOTS-1:0] slot_stop_o,
  input logic [JOB_SLOTS-1:0] slot_full_i,
  input logic [JOB_SLOTS-1:0][SEG_CNT_W-1:0] comb_cnt_i,
  input logic [JOB_SLOTS-1:0][31:0] comb_crc32_i,
  input logic [JOB_SLOTS-1:0][31:0] comb_adler32_i
);
  localparam int unsigned LANE_W = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1;
  localparam int unsigned PBUF_BYTES = (CWIN_BYTES < PFWD_MAX_BYTES) ? CWIN_BYTES : PFWD_MAX_BYTES;
  localparam int unsigned LD = $clog2(DATA_BYTES);

  if ((DATA_BYTES & (DATA_BYTES - 1)) != 0 || DATA_BYTES > PBUF_BYTES) begin : g_bad_data_bytes
    $error("amp_seg_sched: DATA_BYTES must be a power of two no larger than the prime entry");
  end

  // Job slots
  logic        [ JOB_SLOTS-1:0]                slot_valid_q;
  logic        [ JOB_SLOTS-1:0]                slot_split_q;  // first segment issued: n is known
  logic        [ JOB_SLOTS-1:0][    TAG_W-1:0] slot_tag_q;
  logic        [ JOB_SLOTS-1:0][          1:0] slot_fmt_q;
  logic        [ JOB_SLOTS-1:0][    LEN_W-1:0] slot_len_q;
  logic        [ JOB_SLOTS-1:0][    LEN_W-1:0] slot_cap_q;
  logic        [ JOB_SLOTS-1:0][SEG_CNT_W-1:0] slot_n_q;
  logic        [ JOB_SLOTS-1:0][SEG_CNT_W-1:0] slot_issued_q;
  logic        [ JOB_SLOTS-1:0][SEG_CNT_W-1:0] slot_done_q;
  logic        [ JOB_SLOTS-1:0]                slot_rderr_q;
  logic        [ JOB_SLOTS-1:0][          1:0] slot_rdresp_q;
  logic        [ JOB_SLOTS-1:0]                slot_wrerr_q;
  logic        [ JOB_SLOTS-1:0][          7:0] slot_wrcode_q;
  logic        [ JOB_SLOTS-1:0]                slot_ovf_q;
  logic        [ JOB_SLOTS-1:0]                slot_abort_q;
  logic        [ JOB_SLOTS-1:0][    LEN_W-1:0] slot_bytes_q;
  logic        [ JOB_SLOTS-1:0]                slot_stop;
  logic        [ JOB_SLOTS-1:0]                slot_complete;
  logic        [ JOB_SLOTS-1:0]                slot_free;
  logic        [ JOB_SLOTS-1:0]                slot_first_free;
  logic        [    SLOT_W-1:0]                slot_first_idx;
  // Current job (being split and issued)
  logic        [    SLOT_W-1:0]                cur_slot_q;
  desc_t                                       cur_desc_q;
  logic        [     TAG_W-1:0]                cur_tag_q;
  logic        [     LIM_W-1:0]                cur_lim_q;  // lane limit r
  logic        [     LEN_W-1:0]                cur_p_q;  // min(prime, CWIN_BYTES)
  logic        [PFWD_LEN_W-1:0]                cur_fwd_q;  // forwarding length F
  logic        [     LIM_W-1:0]                job_lim;
  logic        [ JOB_SLOTS-1:0][    LIM_W-1:0] slot_lim_q;
  // Lane limit: lanes holding the current job, their count
  logic        [NUM_CLANES-1:0]                lane_held;
  logic        [     LIM_W-1:0]                held_cnt;
  logic        [     LIM_W-1:0]                held_q;
  logic        [NUM_CLANES-1:0]                lane_elig;
  // Split
  logic                                        split_busy;
  logic        [ SEG_CNT_W-1:0]                split_cnt;
  logic                                        seg_valid;
  logic                                        seg_next;
  logic                                        seg_cancel;
  logic        [     LEN_W-1:0]                seg_start;
  logic        [     LEN_W-1:0]                seg_len;
  logic        [     LEN_W-1:0]                seg_prime;
  logic        [     LEN_W-1:0]                seg_after;
  logic        [ SEG_IDX_W-1:0]                seg_idx;
  logic                                        seg_first;
  logic                                        seg_last;
  // Job intake
  logic                                        take_job;
  logic        [NUM_CLANES-1:0]                first_idle;
  logic        [NUM_CLANES-1:0]                free_empty;
  logic        [NUM_CLANES-1:0]                pick_set;
  // Lane results
  logic        [NUM_CLANES-1:0]                res_gnt;
  logic        [    LANE_W-1:0]                res_idx;
  logic                                        res_valid;
  logic        [    SLOT_W-1:0]                res_slot;
  // Result selection
  logic        [ JOB_SLOTS-1:0]                src_req;
  logic        [ JOB_SLOTS-1:0]                src_gnt;
  logic        [    SLOT_W-1:0]                src_idx;
  logic                                        src_valid;
  logic                                        load_done;
  logic                                        done_valid_q;
  logic        [     TAG_W-1:0]                done_tag_q;
  job_result_t                                 done_result_q;
  logic        [     TAG_W-1:0]                sel_tag;
  job_result_t                                 sel_result;
  job_result_t [ JOB_SLOTS-1:0]                slot_result;
  logic        [     QID_W-1:0]                unused_qid;

  assign unused_qid = job.qid;
  // Descriptor fields that do not enter the segment command (job id, completion and context
  // addresses, prime and lanes after the split, flags of decompress jobs, reserved, the
  // dictionary address bits above the bus).
  logic unused_desc;
  assign unused_desc = ^{cur_desc_q.dict_addr[ADDR_W-1:AXI_ADDR_W],
                         cur_desc_q.ctx_addr, cur_desc_q.cmpl_addr, cur_desc_q.job_id,
                         cur_desc_q.ctrl.rsvd_hi, cur_desc_q.ctrl.flag_irq,
                         cur_desc_q.ctrl.flag_last, cur_desc_q.ctrl.flag_first,
                         cur_desc_q.ctrl.rsvd_lo, cur_desc_q.ctrl.lanes, cur_desc_q.ctrl.opcode};

  // -------------------------------------------------------------------------------------------
  // Job intake
  // -------------------------------------------------------------------------------------------
  assign slot_free = ~slot_valid_q;
  assign slot_first_free = slot_free & (~slot_free + 1'b1);

  always_comb begin
    slot_first_idx = '0;
    for (int s = JOB_SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        slot_first_idx = SLOT_W'(s);
      end
    end
  end

  assign job.ready = ~split_busy & (slot_free != '0);
  assign take_job  = job.valid & job.ready;

  // Lane limit r: auto is NUM_CLANES, any other value is clamped to NUM_CLANES.
  always_comb begin
    if (job.desc.ctrl.lanes == LANES_AUTO || 32'(job.desc.ctrl.lanes) > NUM_CLANES) begin
      job_lim = LIM_W'(NUM_CLANES);
    end else begin
      job_lim = LIM_W'(job.desc.ctrl.lanes);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_job) begin
      cur_slot_q <= slot_first_idx;
      cur_desc_q <= job.desc;
      cur_tag_q  <= job.tag;
      cur_lim_q  <= job_lim;
    end
  end

  // Forwarding length F of the job (prime forwarding): p = min(prime, CWIN_BYTES) one cycle
  // after the take, F the next; the first segment is offered ten cycles after the take.
  // F = 0 for p < D, p up to an entry, else the entry less (-p mod D), so that p - F is a
  // multiple of D.
  logic take_d1_q;
  logic take_d2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      take_d1_q <= 1'b0;
      take_d2_q <= 1'b0;
    end else begin
      take_d1_q <= take_job;
      take_d2_q <= take_d1_q;
    end
  end

  // (-p) mod D: the bytes that round p up to a multiple of D.
  logic [LD-1:0] p_pad;
  assign p_pad = LD'(0) - cur_p_q[LD-1:0];

  always_ff @(posedge clk_i) begin
    if (take_d1_q) begin
      cur_p_q <= (cur_desc_q.prime > CWIN_BYTES) ? LEN_W'(CWIN_BYTES) : cur_desc_q.prime;
    end
    if (take_d2_q) begin
      if (cur_p_q < LEN_W'(DATA_BYTES)) begin
        cur_fwd_q <= '0;
      end else if (cur_p_q <= LEN_W'(PBUF_BYTES)) begin
        cur_fwd_q <= PFWD_LEN_W'(cur_p_q);
      end else begin
        cur_fwd_q <= PFWD_LEN_W'(PBUF_BYTES) - PFWD_LEN_W'(p_pad);
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Split and segment issue
  // -------------------------------------------------------------------------------------------
  amp_seg_split #(
    .NUM_CLANES(NUM_CLANES),
    .CWIN_BYTES(CWIN_BYTES)
  ) u_split (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .load_i     (take_job),
    .src_len_i  (job.desc.src_len),
    .lanes_i    (job.desc.ctrl.lanes),
    .prime_i    (job.desc.prime),
    .busy_o     (split_busy),
    .seg_cnt_o  (split_cnt),
    .seg_valid_o(seg_valid),
    .seg_next_i (seg_next),
    .cancel_i   (seg_cancel),
    .seg_start_o(seg_start),
    .seg_len_o  (seg_len),
    .seg_prime_o(seg_prime),
    .seg_after_o(seg_after),
    .seg_idx_o  (seg_idx),
    .seg_first_o(seg_first),
    .seg_last_o (seg_last)
  );

  // A lane with no segment first, so that a job's first segments spread over the lanes; else a
  // lane that already runs one segment (the new one starts its feed once that one's reads are
  // issued and its search once that one's search is over).
  // Lane limit: a lane holds the current job while a context of it holds one of its segments.
  // The count is registered; a start enters the lane's context in the next cycle and the job's
  // next segment is offered five cycles after it, so the count includes every earlier start.
  always_comb begin
    held_cnt = '0;
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      lane_held[l] = (lane_ctx_valid_i[l][0] && lane_ctx_slot_i[l][0] == cur_slot_q) ||
          (lane_ctx_valid_i[l][1] && lane_ctx_slot_i[l][1] == cur_slot_q);
      held_cnt = held_cnt + LIM_W'(lane_held[l]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_cnt;
    end
  end

  assign lane_elig = lane_idle_i & (lane_held | {NUM_CLANES{held_q < cur_lim_q}});
  assign free_empty = lane_elig & lane_empty_i;
  assign pick_set = (free_empty != '0) ? free_empty : lane_elig;
  assign first_idle = pick_set & (~pick_set + 1'b1);
  // A stopped job issues no more segments; the rest of its split is dropped.
  assign seg_cancel = seg_valid & slot_stop[cur_slot_q];
  assign seg_next = seg_valid & ~slot_stop[cur_slot_q] & (lane_elig != '0);
  assign lane_start_o = seg_next ? first_idle : '0;

  always_comb begin
    start_cmd_o            = '0;
    start_cmd_o.tag        = cur_tag_q;
    start_cmd_o.fmt        = cur_desc_q.ctrl.fmt;
    start_cmd_o.level      = cur_desc_q.ctrl.level;
    start_cmd_o.huff       = cur_desc_q.ctrl.huff;
    start_cmd_o.first_seg  = seg_first;
    start_cmd_o.last_seg   = seg_last;
    start_cmd_o.gather     = cur_desc_q.ctrl.flag_gather;
    start_cmd_o.gather_cnt = cur_desc_q.gather_cnt;
    start_cmd_o.src_addr   = cur_desc_q.src_addr;
    start_cmd_o.job_len    = cur_desc_q.src_len;
    start_cmd_o.seg_start  = seg_start;
    start_cmd_o.seg_len    = seg_len;
    start_cmd_o.prime_len  = seg_prime;
    start_cmd_o.dst_addr   = cur_desc_q.dst_addr;
    start_cmd_o.dst_cap    = cur_desc_q.dst_cap;
    // A preset dictionary is segment 0's whole prime (the split gives segment 0 none); a later
    // segment's prime never reaches it (seg_start >= SEG_MIN >= the window, compression page).
    if (seg_first && cur_desc_q.ctrl.flag_dict) begin
      start_cmd_o.dict      = 1'b1;
      start_cmd_o.dict_addr = cur_desc_q.dict_addr[AXI_ADDR_W-1:0];
      start_cmd_o.prime_len = LEN_W'(cur_desc_q.dict_len);
    end
  end

  assign start_slot_o  = cur_slot_q;
  assign start_after_o = seg_after;
  assign start_seg_o   = seg_idx;
  assign start_fwd_o   = cur_fwd_q;
  assign slot_lim_o    = slot_lim_q;

  // The slot starts with its first segment, or with the cancel of its first segment (a job
  // aborted before any segment was issued): the combine unit and the placement block clear it.
  always_comb begin
    slot_start_o = '0;
    if ((seg_next || seg_cancel) && seg_first) begin
      slot_start_o[cur_slot_q] = 1'b1;
    end
  end
  assign slot_seg_cnt_o = split_cnt;

  // -------------------------------------------------------------------------------------------
  // Lane results, one per cycle
  // -------------------------------------------------------------------------------------------
  amp_rr_arb #(
    .N(NUM_CLANES)
  ) u_res_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (lane_res_valid_i),
    .advance_i  (res_valid),
    .gnt_o      (res_gnt),
    .gnt_idx_o  (res_idx),
    .gnt_valid_o(res_valid)
  );

  assign lane_res_ready_o = res_gnt;
  assign res_slot = lane_res_slot_i[res_idx];

  // -------------------------------------------------------------------------------------------
  // Slot state
  // -------------------------------------------------------------------------------------------
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    logic rderr_evt;
    logic [1:0] rderr_resp;
    logic res_here;
    logic issue_here;

    assign slot_stop[s] = slot_abort_q[s] | slot_rderr_q[s] | slot_wrerr_q[s] | slot_ovf_q[s];
    assign res_here = res_valid & (res_slot == SLOT_W'(s));
    assign issue_here = seg_next & (cur_slot_q == SLOT_W'(s));

    always_comb begin
      rderr_evt  = 1'b0;
      rderr_resp = AXI_RESP_SLVERR;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        if (lane_rderr_i[l] && lane_rderr_slot_i[l] == SLOT_W'(s) && !rderr_evt) begin
          rderr_evt  = 1'b1;
          rderr_resp = lane_rderr_resp_i[l];
        end
      end
    end

    // Every issued segment's checksum has been accumulated (also for a stopped job, so that no
    // contribution of this job is still in the combine pipeline when the slot is reused).
    assign slot_complete[s] = slot_valid_q[s] & slot_split_q[s] &
        (slot_issued_q[s] == slot_n_q[s]) & (slot_done_q[s] == slot_issued_q[s]) &
        (comb_cnt_i[s] == slot_issued_q[s]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        slot_valid_q[s]  <= 1'b0;
        slot_split_q[s]  <= 1'b0;
        slot_issued_q[s] <= '0;
        slot_done_q[s]   <= '0;
        slot_rderr_q[s]  <= 1'b0;
        slot_wrerr_q[s]  <= 1'b0;
        slot_ovf_q[s]    <= 1'b0;
        slot_abort_q[s]  <= 1'b0;
        slot_n_q[s]      <= '0;
      end else if (take_job && slot_first_free[s]) begin
        slot_valid_q[s]  <= 1'b1;
        slot_split_q[s]  <= 1'b0;
        slot_issued_q[s] <= '0;
        slot_done_q[s]   <= '0;
        slot_rderr_q[s]  <= 1'b0;
        slot_wrerr_q[s]  <= 1'b0;
        slot_ovf_q[s]    <= 1'b0;
        slot_abort_q[s]  <= 1'b0;
      end else begin
        if (load_done && src_gnt[s]) begin
          slot_valid_q[s] <= 1'b0;
        end
        if (issue_here) begin
          slot_issued_q[s] <= slot_issued_q[s] + 1'b1;
          if (seg_first) begin
            slot_split_q[s] <= 1'b1;
            slot_n_q[s]     <= split_cnt;
          end
        end
        // A cancelled job's count becomes the number of segments it issued (none when it was
        // aborted before its first segment; its split is then known to be over as well).
        if (seg_cancel && cur_slot_q == SLOT_W'(s)) begin
          slot_n_q[s] <= slot_issued_q[s];
          if (seg_first) begin
            slot_split_q[s] <= 1'b1;
          end
        end
        // The abort line of the slot's tag stays high until the slot's done is taken.
        if (slot_valid_q[s] && job_abort_i[slot_tag_q[s]]) begin
          slot_abort_q[s] <= 1'b1;
        end
        if (res_here) begin
          slot_done_q[s] <= slot_done_q[s] + 1'b1;
        end
        if (rderr_evt || (res_here && lane_res_status_i[res_idx] == ST_AXI_RD_ERR)) begin
          slot_rderr_q[s] <= 1'b1;
        end
        if (res_here && lane_res_status_i[res_idx] == ST_AXI_WR_ERR) begin
          slot_wrerr_q[s] <= 1'b1;
        end
        if (slot_full_i[s] || (res_here && lane_res_status_i[res_idx] == ST_OUTPUT_OVERFLOW)) begin
          slot_ovf_q[s] <= 1'b1;
        end
      end
    end

    // Datapath of the slot
    always_ff @(posedge clk_i) begin
      if (take_job && slot_first_free[s]) begin
        slot_tag_q[s]   <= job.tag;
        slot_lim_q[s]   <= job_lim;
        slot_fmt_q[s]   <= job.desc.ctrl.fmt;
        slot_len_q[s]   <= job.desc.src_len;
        slot_cap_q[s]   <= job.desc.dst_cap;
        slot_bytes_q[s] <= '0;
      end else if (res_here) begin
        slot_bytes_q[s] <= slot_bytes_q[s] + lane_res_bytes_i[res_idx];
      end
      if (rderr_evt && !slot_rderr_q[s]) begin
        slot_rdresp_q[s] <= rderr_resp;
      end else if (res_here && lane_res_status_i[res_idx] == ST_AXI_RD_ERR && !slot_rderr_q[s])
      begin
        slot_rdresp_q[s] <= (lane_res_err_i[res_idx] == ERR_AXI_DECERR) ? AXI_RESP_DECERR
                                                                           : AXI_RESP_SLVERR;
      end
      if (res_here && lane_res_status_i[res_idx] == ST_AXI_WR_ERR && !slot_wrerr_q[s]) begin
        slot_wrcode_q[s] <= lane_res_err_i[res_idx];
      end
    end

    always_comb begin
      slot_result[s] = '0;
      slot_result[s].bytes_consumed = slot_len_q[s];
      slot_result[s].bytes_produced = slot_bytes_q[s];
      slot_result[s].checksum = (slot_fmt_q[s] == FMT_ZLIB) ? comb_adler32_i[s] : comb_crc32_i[s];
      if (slot_abort_q[s]) begin
        slot_result[s].status = ST_ABORTED;
        slot_result[s].err    = ERR_ABORTED;
      end else if (slot_rderr_q[s]) begin
        slot_result[s].status = ST_AXI_RD_ERR;
        slot_result[s].err    = (slot_rdresp_q[s] == AXI_RESP_DECERR) ? ERR_AXI_DECERR
                                                                      : ERR_AXI_SLVERR;
      end else if (slot_wrerr_q[s]) begin
        slot_result[s].status = ST_AXI_WR_ERR;
        slot_result[s].err    = slot_wrcode_q[s];
      end else if (slot_ovf_q[s]) begin
        slot_result[s].status         = ST_OUTPUT_OVERFLOW;
        slot_result[s].err            = ERR_OUTPUT_FULL;
        slot_result[s].bytes_produced = slot_cap_q[s];
      end else begin
        slot_result[s].status = ST_OK;
        slot_result[s].err    = ERR_NONE;
      end
    end
  end

  assign slot_stop_o = slot_stop;

  // -------------------------------------------------------------------------------------------
  // Result selection into the done register
  // -------------------------------------------------------------------------------------------
  assign src_req = slot_complete;
  assign load_done = src_valid & (~done_valid_q | done.ready);

  amp_rr_arb #(
    .N(JOB_SLOTS)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (src_req),
    .advance_i  (load_done),
    .gnt_o      (src_gnt),
    .gnt_idx_o  (src_idx),
    .gnt_valid_o(src_valid)
  );

  assign sel_tag    = slot_tag_q[src_idx];
  assign sel_result = slot_result[src_idx];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      if (load_done) begin
        done_valid_q <= 1'b1;
      end else if (done.ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_done) begin
      done_tag_q    <= sel_tag;
      done_result_q <= sel_result;
    end
  end

  assign done.valid  = done_valid_q;
  assign done.tag    = done_tag_q;
  assign done.result = done_result_q;
endmodule : amp_seg_sched
