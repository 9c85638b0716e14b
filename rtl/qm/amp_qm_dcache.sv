// amp_qm_dcache: shared descriptor cache of the queue manager (DCACHE_ENTRIES entries; the entry
// index is the job tag). Holds the entry states and per-entry fields in flops, the descriptors,
// meta data (start cycle, record address, job id) and job results in three 1R1W RAMs, the
// per-queue order lists (each entry links to its queue's previous entry; an entry without a link
// is the oldest outstanding job of its queue), the per-queue entry counts and the credit count
// (entries neither allocated nor reserved for an outstanding fetch).
// Allocation (R1, no handshake): lowest free entry, always present because a credit was
// reserved. Done intake: round robin over the done ports (ready = grant), registered, then the
// result RAM is written and the entry becomes done one cycle after the handshake.
// Completion order: a record is issued for an entry that is the oldest of its queue or whose
// predecessor has issued its record (rec_cand_o), so records open in ring order with several
// in flight per queue; an entry whose record and MSI are done while an earlier entry of its
// queue is still allocated waits in ENT_FIN until it is the oldest, so QHEAD advances in ring
// order. Abort: entries of an aborted queue waiting for dispatch (and those
// allocated while it is aborted) complete at once as cancelled; entries handed to a unit get
// their tag's job_abort_o line until their done is accepted.
// RAM reads return data the cycle after the read enable.
module amp_qm_dcache
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned NUM_SRC    = 3,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned PTR_W      = RING_LOG2_MAX,
  localparam int unsigned NENT       = DCACHE_ENTRIES,
  localparam int unsigned CREDIT_W   = $clog2(DCACHE_ENTRIES + 1)
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic        [   CYCLE_W-1:0]             cycle_i,
  // Allocation (R1)
  input  logic                                     alloc_valid_i,
  input  logic        [    QIDX_W-1:0]             alloc_q_i,
  input  logic        [     PTR_W-1:0]             alloc_idx_i,
  input  desc_t                                    alloc_desc_i,
  input  logic        [           7:0]             alloc_err_i,
  input  logic                                     alloc_drop_i,
  // Queues being aborted (QCTRL.ABORT)
  input  logic        [NUM_QUEUES-1:0]             qabort_i,
  // Credits: reservation at fetch issue, release of descriptors that never arrive
  input  logic                                     reserve_i,
  input  logic        [           2:0]             reserve_n_i,
  input  logic        [           2:0]             release_n_i,
  output logic        [  CREDIT_W-1:0]             credits_o,
  // Per-queue occupancy
  output logic        [NUM_QUEUES-1:0]             q_busy_o,
  // Dispatch
  output logic        [      NENT-1:0]             disp_ok_o,
  output logic        [      NENT-1:0]             disp_comp_o,
  input  logic                                     disp_take_i,
  input  logic        [     TAG_W-1:0]             disp_take_tag_i,
  input  logic        [      NENT-1:0]             disp_run_i,
  input  logic                                     desc_re_i,
  input  logic        [     TAG_W-1:0]             desc_raddr_i,
  output desc_t                                    desc_rdata_o,
  // Done ports
  input  logic        [   NUM_SRC-1:0]             done_valid_i,
  output logic        [   NUM_SRC-1:0]             done_ready_o,
  input  logic        [   NUM_SRC-1:0][ TAG_W-1:0] done_tag_i,
  input  job_result_t [   NUM_SRC-1:0]             done_result_i,
  // Completion engine
  output logic        [      NENT-1:0]             rec_cand_o,
  output logic        [      NENT-1:0]             flush_cand_o,
  input  logic                                     rec_take_i,
  input  logic        [     TAG_W-1:0]             rec_take_tag_i,
  input  logic                                     msi_wait_i,
  input  logic        [     TAG_W-1:0]             msi_wait_tag_i,
  input  logic                                     fin_rs_i,
  input  logic        [     TAG_W-1:0]             fin_rs_tag_i,
  input  logic                                     fin_rs_err_i,
  input  logic                                     fin_ms_i,
  input  logic        [     TAG_W-1:0]             fin_ms_tag_i,
  input  logic                                     fin_ms_err_i,
  input  logic                                     fin_skip_i,
  input  logic        [     TAG_W-1:0]             fin_skip_tag_i,
  output logic        [      NENT-1:0]             fin_cand_o,
  output logic        [      NENT-1:0]             ent_oldest_o,
  output logic        [      NENT-1:0]             ent_adv_o,
  input  logic                                     retire_i,
  input  logic        [     TAG_W-1:0]             retire_tag_i,
  input  logic                                     cerr_i,
  input  logic        [    QIDX_W-1:0]             cerr_q_i,
  input  logic        [     TAG_W-1:0]             cerr_tag_i,
  // Entry fields
  output logic        [      NENT-1:0][QIDX_W-1:0] ent_queue_o,
  output logic        [      NENT-1:0][ PTR_W-1:0] ent_index_o,
  output logic        [      NENT-1:0]             ent_irq_o,
  output logic        [      NENT-1:0]             ent_local_o,
  output logic        [      NENT-1:0][       7:0] ent_err_o,
  output logic        [      NENT-1:0]             ent_cancel_o,
  output logic        [      NENT-1:0]             ent_flush_o,
  output logic        [      NENT-1:0][       3:0] ent_opcode_o,
  // Meta and result RAM read (record engine)
  input  logic                                     meta_re_i,
  input  logic        [     TAG_W-1:0]             meta_raddr_i,
  output logic        [   CYCLE_W-1:0]             meta_start_o,
  output logic        [AXI_ADDR_W-1:0]             meta_cmpl_addr_o,
  output logic        [          31:0]             meta_job_id_o,
  output job_result_t                              res_rdata_o,
  // Every entry free and no credit reserved
  output logic                                     all_free_o,
  // Abort lines per job tag, jobs selected for or handed to a unit
  output logic        [      NENT-1:0]             job_abort_o,
  output logic                                     running_o,
  // Debug events: descriptor cached, unit done accepted
  output logic                                     evt_cached_o,
  output logic        [     TAG_W-1:0]             evt_cached_tag_o,
  output logic        [     QID_W-1:0]             evt_cached_qid_o,
  output logic        [          31:0]             evt_cached_job_id_o,
  output logic        [           3:0]             evt_cached_opcode_o,
  output logic                                     evt_done_o,
  output logic        [     TAG_W-1:0]             evt_done_tag_o,
  output logic        [     QID_W-1:0]             evt_done_qid_o,
  output logic        [           3:0]             evt_done_opcode_o,
  output logic        [           7:0]             evt_done_status_o
);
  // Parameter checks at elaboration
  if (NUM_SRC < 2) begin : g_check_src
    $error("amp_qm_dcache: NUM_SRC must be at least 2");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : g_check_queues
    $error("amp_qm_dcache: NUM_QUEUES must be 1 to 64");
  end

  localparam int unsigned SRC_W = $clog2(NUM_SRC);
  localparam int unsigned META_W = CYCLE_W + AXI_ADDR_W + 32;
  localparam int unsigned RES_W = $bits(job_result_t);

  typedef enum logic [2:0] {
    ENT_FREE,  // unallocated
    ENT_WAIT,  // waiting for dispatch
    ENT_DISP,  // selected for dispatch, not yet accepted by its unit
    ENT_RUN,   // accepted by its unit
    ENT_DONE,  // result known
    ENT_REC,   // record issued, status pending
    ENT_MSI,   // MSI pending or issued, status pending
    ENT_FIN    // record (and MSI) status received, waiting to be the oldest of its queue
  } ent_state_e;

  // Entry control state (reset)
  ent_state_e  [    NENT-1:0] state_q;
  ent_state_e  [    NENT-1:0] state_d;
  logic        [    NENT-1:0] has_prev_q;
  logic        [    NENT-1:0] issued;
  logic        [    NENT-1:0] has_prev_d;
  logic        [    NENT-1:0] flush_q;
  logic        [    NENT-1:0] flush_d;
  logic        [    NENT-1:0] passed_q;
  logic        [    NENT-1:0] passed_d;
  logic        [    NENT-1:0] prev_passed;
  logic        [    NENT-1:0] cancel_now;
  logic        [    NENT-1:0] ent_aborting;
  logic        [    NENT-1:0] age_q          [      NENT];  // bit f: entry f is older
  logic        [    NENT-1:0] fin_err_q;
  logic        [    NENT-1:0] fin_err_d;
  logic        [    NENT-1:0] cancel_q;
  logic        [         3:0] opcode_q       [      NENT];
  logic        [    NENT-1:0] running_d;
  logic        [    NENT-1:0] job_abort_d;
  // Entry fields (loaded at allocation)
  logic        [  QIDX_W-1:0] queue_q        [      NENT];
  logic        [   PTR_W-1:0] index_q        [      NENT];
  logic        [   TAG_W-1:0] prev_q         [      NENT];
  logic        [    NENT-1:0] comp_q;
  logic        [    NENT-1:0] cont_q;
  logic        [    NENT-1:0] irq_q;
  logic        [    NENT-1:0] local_q;
  logic        [         7:0] err_q          [      NENT];
  // Per-queue order list
  logic        [CREDIT_W-1:0] cnt_q          [NUM_QUEUES];
  logic        [CREDIT_W-1:0] cnt_d          [NUM_QUEUES];
  logic        [   TAG_W-1:0] tail_tag_q     [NUM_QUEUES];
  // Credits
  logic        [CREDIT_W-1:0] credits_q;
  logic        [CREDIT_W-1:0] credits_d;
  // Allocation
  logic        [    NENT-1:0] free_vec;
  logic        [   TAG_W-1:0] alloc_tag;
  logic                       alloc_do;
  logic                       alloc_local;
  logic                       alloc_has_prev;
  logic        [  QIDX_W-1:0] retire_q;
  // Done intake
  logic        [ NUM_SRC-1:0] dn_gnt;
  logic        [   SRC_W-1:0] dn_gnt_idx;
  logic                       dn_gnt_valid;
  logic                       dn_valid_q;
  logic        [   TAG_W-1:0] dn_tag_q;
  job_result_t                dn_res_q;
  // RAM data
  logic        [  META_W-1:0] meta_wdata;
  logic        [  META_W-1:0] meta_rdata;
  logic        [   RES_W-1:0] res_rdata;

  // ---------------------------------------------------------------------------------------------
  // Allocation: lowest free entry
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      free_vec[e] = (state_q[e] == ENT_FREE);
    end
  end

  always_comb begin
    alloc_tag = '0;
    for (int i = NENT - 1; i >= 0; i--) begin
      if (free_vec[i]) begin
        alloc_tag = TAG_W'(i);
      end
    end
  end

  assign alloc_do = alloc_valid_i & ~alloc_drop_i;
  // A descriptor of an aborted queue (from a fetch in flight at the abort) is cancelled too.
  assign alloc_local = (alloc_desc_i.ctrl.opcode == OP_NOP) | (alloc_err_i != ERR_NONE) |
                       qabort_i[alloc_q_i];
  assign retire_q = queue_q[retire_tag_i];
  // The new entry links to its queue's tail unless that tail is freed in this same cycle (it is
  // then the queue's only entry, and the new entry starts a new list).
  assign alloc_has_prev = (cnt_q[alloc_q_i] != '0) &
                          ~(retire_i & (retire_tag_i == tail_tag_q[alloc_q_i]));

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      state_d[e] = state_q[e];
      if (retire_i && retire_tag_i == TAG_W'(e)) begin
        state_d[e] = ENT_FREE;
      end
      if (alloc_do && alloc_tag == TAG_W'(e)) begin
        state_d[e] = alloc_local ? ENT_DONE : ENT_WAIT;
      end
      if (disp_take_i && disp_take_tag_i == TAG_W'(e)) begin
        state_d[e] = ENT_DISP;
      end
      if (disp_run_i[e]) begin
        state_d[e] = ENT_RUN;
      end
      if (dn_valid_q && dn_tag_q == TAG_W'(e)) begin
        state_d[e] = ENT_DONE;
      end
      if (rec_take_i && rec_take_tag_i == TAG_W'(e)) begin
        state_d[e] = ENT_REC;
      end
      if (msi_wait_i && msi_wait_tag_i == TAG_W'(e)) begin
        state_d[e] = ENT_MSI;
      end
      if ((fin_rs_i && fin_rs_tag_i == TAG_W'(e)) || (fin_ms_i && fin_ms_tag_i == TAG_W'(e)) ||
          (fin_skip_i && fin_skip_tag_i == TAG_W'(e))) begin
        state_d[e] = ENT_FIN;
      end
      if (cancel_now[e]) begin
        state_d[e] = ENT_DONE;
      end
    end
  end

  // Abort: an entry of an aborted queue waiting for dispatch completes at once (it is not
  // dispatchable, so no selection coincides with this). A flushed one is freed by the flush.
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      ent_aborting[e] = qabort_i[queue_q[e]];
      cancel_now[e]   = (state_q[e] == ENT_WAIT) & ent_aborting[e] & ~flush_q[e];
    end
  end

  // A record or MSI write error marks the job itself (no QHEAD advance at its retirement).
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      fin_err_d[e] = fin_err_q[e];
      if (alloc_do && alloc_tag == TAG_W'(e)) begin
        fin_err_d[e] = 1'b0;
      end else if (fin_rs_i && fin_rs_tag_i == TAG_W'(e)) begin
        fin_err_d[e] = fin_rs_err_i;
      end else if (fin_ms_i && fin_ms_tag_i == TAG_W'(e)) begin
        fin_err_d[e] = fin_ms_err_i;
      end
    end
  end

  // Order links: freeing an entry makes its successor the oldest of the queue.
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      has_prev_d[e] = has_prev_q[e];
      if (alloc_do && alloc_tag == TAG_W'(e)) begin
        has_prev_d[e] = alloc_has_prev;
      end else if (retire_i && prev_q[e] == retire_tag_i) begin
        has_prev_d[e] = 1'b0;
      end
    end
  end

  // Flush: every later entry of a queue whose record or MSI write failed (younger than the
  // failing job by the age bits), including one allocated in the cycle of the error. Earlier
  // entries of the queue (records already durable, MSIs pending) complete normally.
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      flush_d[e] = flush_q[e];
      if (alloc_do && alloc_tag == TAG_W'(e)) begin
        flush_d[e] = cerr_i & (cerr_q_i == alloc_q_i);
      end else if (cerr_i && state_q[e] != ENT_FREE && queue_q[e] == cerr_q_i &&
                   age_q[e][cerr_tag_i]) begin
        flush_d[e] = 1'b1;
      end
    end
  end

  // Age bits: at allocation every allocated entry is older; an entry allocated again is
  // younger than every other entry, so its bit is cleared everywhere.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NENT; e++) begin
        age_q[e] <= '0;
      end
    end else if (alloc_do) begin
      for (int unsigned e = 0; e < NENT; e++) begin
        if (alloc_tag == TAG_W'(e)) begin
          age_q[e] <= ~free_vec;
        end else begin
          age_q[e][alloc_tag] <= 1'b0;
        end
      end
    end
  end

  // Dispatch order: an entry has *passed* when it and every earlier entry of its queue have been
  // handed to their units or need no unit (NOP, invalid). Only a successor of a passed entry may
  // be dispatched, so a NOP between two jobs does not let the later job overtake the earlier one.
  // A chain of NOPs passes one entry per cycle.
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      prev_passed[e] = ~has_prev_q[e] | passed_q[prev_q[e]];
      if (alloc_do && alloc_tag == TAG_W'(e)) begin
        passed_d[e] = 1'b0;
      end else begin
        passed_d[e] = passed_q[e] | (prev_passed[e] & (local_q[e] | (state_q[e] == ENT_RUN)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NENT; e++) begin
        state_q[e] <= ENT_FREE;
      end
      has_prev_q <= '0;
      flush_q <= '0;
      passed_q <= '0;
      fin_err_q <= '0;
      job_abort_o <= '0;
      running_o <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < NENT; e++) begin
        state_q[e] <= state_d[e];
      end
      has_prev_q <= has_prev_d;
      flush_q <= flush_d;
      passed_q <= passed_d;
      fin_err_q <= fin_err_d;
      job_abort_o <= job_abort_d;
      running_o <= (running_d != '0);
    end
  end

  // Abort line of tag t: from the cycle after the handshake with the unit (or the abort) up to
  // the cycle of the unit's done handshake.
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      job_abort_d[e] = (state_d[e] == ENT_RUN) & ent_aborting[e] &
                       ~(dn_gnt_valid & (done_tag_i[dn_gnt_idx] == TAG_W'(e))) &
                       ~(dn_valid_q & (dn_tag_q == TAG_W'(e)));
      running_d[e] = (state_d[e] == ENT_DISP) | (state_d[e] == ENT_RUN);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NENT; e++) begin
      if (alloc_do && alloc_tag == TAG_W'(e)) begin
        queue_q[e] <= alloc_q_i;
        index_q[e] <= alloc_idx_i;
        prev_q[e] <= tail_tag_q[alloc_q_i];
        comp_q[e] <= (alloc_desc_i.ctrl.opcode == OP_COMPRESS);
        cont_q[e] <= (alloc_desc_i.ctrl.opcode == OP_DECOMPRESS) & ~alloc_desc_i.ctrl.flag_first;
        irq_q[e] <= alloc_desc_i.ctrl.flag_irq;
        local_q[e] <= alloc_local;
        err_q[e] <= alloc_err_i;
        opcode_q[e] <= alloc_desc_i.ctrl.opcode;
      end else if (cancel_now[e]) begin
        // An entry cancelled while waiting needs no unit.
        local_q[e] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cancel_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NENT; e++) begin
        if (alloc_do && alloc_tag == TAG_W'(e)) begin
          cancel_q[e] <= qabort_i[alloc_q_i];
        end else if (cancel_now[e]) begin
          cancel_q[e] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-queue counts and tail tags
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      logic inc;
      logic dec;
      inc = alloc_do & (alloc_q_i == QIDX_W'(q));
      dec = retire_i & (retire_q == QIDX_W'(q));
      cnt_d[q] = cnt_q[q];
      if (inc && !dec) begin
        cnt_d[q] = cnt_q[q] + 1'b1;
      end else if (dec && !inc) begin
        cnt_d[q] = cnt_q[q] - 1'b1;
      end
      q_busy_o[q] = (cnt_q[q] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        cnt_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        cnt_q[q] <= cnt_d[q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_do) begin
      tail_tag_q[alloc_q_i] <= alloc_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------------------------
  // The result is always 0 .. DCACHE_ENTRIES (a reservation never exceeds the credits), so the
  // arithmetic needs no extra bit.
  assign credits_d = credits_q - (reserve_i ? CREDIT_W'(reserve_n_i) : '0) +
                     CREDIT_W'(release_n_i) + CREDIT_W'(alloc_valid_i & alloc_drop_i) +
                     CREDIT_W'(retire_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(NENT);
    end else begin
      credits_q <= credits_d;
    end
  end

  assign credits_o  = credits_q;
  assign all_free_o = (credits_q == CREDIT_W'(NENT));

  // ---------------------------------------------------------------------------------------------
  // Dispatch and completion candidates
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    // Record issued: ENT_REC, ENT_MSI or ENT_FIN.
    for (int unsigned e = 0; e < NENT; e++) begin
      issued[e] = (state_q[e] == ENT_REC) | (state_q[e] == ENT_MSI) | (state_q[e] == ENT_FIN);
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      // In fetch order per queue; a stateful continuation waits until it is the oldest.
      disp_ok_o[e] = (state_q[e] == ENT_WAIT) & ~flush_q[e] & prev_passed[e] &
                     ~(cont_q[e] & has_prev_q[e]) & ~ent_aborting[e];
      disp_comp_o[e] = comp_q[e];
      // Oldest of its queue, or the predecessor has issued its record (ENT_REC or later), so
      // the queue's records are selected in ring order.
      rec_cand_o[e] = (state_q[e] == ENT_DONE) & ~flush_q[e] & (~has_prev_q[e] | issued[prev_q[e]]);
      flush_cand_o[e] = ~has_prev_q[e] & flush_q[e] &
                        ((state_q[e] == ENT_WAIT) | (state_q[e] == ENT_DONE));
      fin_cand_o[e] = ~has_prev_q[e] & (state_q[e] == ENT_FIN);
      ent_oldest_o[e] = ~has_prev_q[e];
      ent_adv_o[e] = ~flush_q[e] & ~fin_err_q[e];
      ent_queue_o[e] = queue_q[e];
      ent_index_o[e] = index_q[e];
      ent_irq_o[e] = irq_q[e];
      ent_local_o[e] = local_q[e];
      ent_err_o[e] = err_q[e];
      ent_cancel_o[e] = cancel_q[e];
      ent_flush_o[e] = flush_q[e];
      ent_opcode_o[e] = opcode_q[e];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Done intake
  // ---------------------------------------------------------------------------------------------
  amp_rr_arb #(
    .N(NUM_SRC)
  ) u_done_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (done_valid_i),
    .advance_i  (dn_gnt_valid),
    .gnt_o      (dn_gnt),
    .gnt_idx_o  (dn_gnt_idx),
    .gnt_valid_o(dn_gnt_valid)
  );

  assign done_ready_o = dn_gnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dn_valid_q <= 1'b0;
    end else begin
      dn_valid_q <= dn_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dn_gnt_valid) begin
      dn_tag_q <= done_tag_i[dn_gnt_idx];
      dn_res_q <= done_result_i[dn_gnt_idx];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Debug events (one cycle after the allocation; two cycles after the done handshake)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_cached_o <= 1'b0;
      evt_done_o   <= 1'b0;
    end else begin
      evt_cached_o <= alloc_do;
      evt_done_o   <= dn_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_do) begin
      evt_cached_tag_o    <= alloc_tag;
      evt_cached_qid_o    <= QID_W'(alloc_q_i);
      evt_cached_job_id_o <= alloc_desc_i.job_id;
      evt_cached_opcode_o <= alloc_desc_i.ctrl.opcode;
    end
    if (dn_valid_q) begin
      evt_done_tag_o    <= dn_tag_q;
      evt_done_qid_o    <= QID_W'(queue_q[dn_tag_q]);
      evt_done_opcode_o <= opcode_q[dn_tag_q];
      evt_done_status_o <= dn_res_q.status;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------------------------
  amp_ram_1r1w #(
    .DEPTH(NENT),
    .WIDTH(DESC_W)
  ) u_desc_ram (
    .clk_i     (clk_i),
    .we_i      (alloc_do),
    .waddr_i   (alloc_tag),
    .wdata_i   (alloc_desc_i),
    .re_i      (desc_re_i),
    .raddr_i   (desc_raddr_i),
    .rdata_o   (desc_rdata_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  // Meta: start cycle (the cycle the descriptor enters the cache), record address, job id
  assign meta_wdata = {cycle_i, alloc_desc_i.cmpl_addr[AXI_ADDR_W-1:0], alloc_desc_i.job_id};

  amp_ram_1r1w #(
    .DEPTH(NENT),
    .WIDTH(META_W)
  ) u_meta_ram (
    .clk_i     (clk_i),
    .we_i      (alloc_do),
    .waddr_i   (alloc_tag),
    .wdata_i   (meta_wdata),
    .re_i      (meta_re_i),
    .raddr_i   (meta_raddr_i),
    .rdata_o   (meta_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  assign meta_start_o = meta_rdata[META_W-1-:CYCLE_W];
  assign meta_cmpl_addr_o = meta_rdata[32+:AXI_ADDR_W];
  assign meta_job_id_o = meta_rdata[31:0];

  amp_ram_1r1w #(
    .DEPTH(NENT),
    .WIDTH(RES_W)
  ) u_res_ram (
    .clk_i     (clk_i),
    .we_i      (dn_valid_q),
    .waddr_i   (dn_tag_q),
    .wdata_i   (dn_res_q),
    .re_i      (meta_re_i),
    .raddr_i   (meta_raddr_i),
    .rdata_o   (res_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  assign res_rdata_o = job_result_t'(res_rdata);
endmodule : amp_qm_dcache
