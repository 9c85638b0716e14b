// amp_qm_order_chk: completion order of the queue manager with several records and MSIs of a
// queue in flight (register map, "Queue behaviour"; queue manager page, "Completion engine",
// "Errors"), passive, bound into amp_qm. The checker keeps its own copies of the record and
// MSI streams open on cmpl_wr and msi_wr (tags in open order; the write DMA returns a port's
// statuses in open order), so the tag of every status is known without the design's queues.
// Checks: a record is selected only for a done, not flushed entry that is the oldest of its
// queue or whose predecessor has issued its record; it opens in ENT_REC; per queue, outside
// the ERROR window, each open's ring index is one past the previous open's and equals QHEAD
// when the entry is the oldest; issued entries (ENT_REC, ENT_MSI, ENT_FIN) have issued
// predecessors; at most DCACHE_ENTRIES record and MSI streams in flight, no status without an
// open stream; an MSI is requested exactly at an OKAY record status of a not flushed entry
// with MSI_ENABLE and flag_irq, opens in request order for an ENT_MSI entry whose own record
// status came back OKAY, and only a flushed entry's MSI is skipped; retirement only of the
// oldest entry at its final status, of an ENT_FIN oldest entry or of a flushed oldest entry
// waiting or done; QHEAD changes only at a retirement without flush or write error (to its
// ring index plus 1, the retired index being QHEAD) or by a RING_SIZE write; a queue error
// exactly at an error status of a not flushed entry, and every later entry of the queue
// flushed from the next cycle. Reset disables every property.
module amp_qm_order_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned PTR_W      = RING_LOG2_MAX,
  localparam int unsigned NENT       = DCACHE_ENTRIES
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  // Register window (RING_SIZE writes)
  input logic                              req_valid,
  input logic                              req_ready,
  input logic                              req_we,
  input logic [CSR_ADDR_W-1:0]             req_addr,
  input logic                              rsp_valid,
  input logic                              rsp_err,
  // Entry state, order links and fields
  input logic [      NENT-1:0][       2:0] state,
  input logic [      NENT-1:0]             has_prev,
  input logic [     TAG_W-1:0]             prev         [      NENT],
  input logic [      NENT-1:0]             flush,
  input logic [      NENT-1:0]             werr,
  input logic [      NENT-1:0]             age          [      NENT],
  input logic [      NENT-1:0][QIDX_W-1:0] queue,
  input logic [      NENT-1:0][ PTR_W-1:0] index,
  input logic [      NENT-1:0]             irq,
  // Allocation
  input logic                              alloc_do,
  input logic [     TAG_W-1:0]             alloc_tag,
  input logic [    QIDX_W-1:0]             alloc_q,
  // Completion engine to cache and queue state
  input logic                              rec_take,
  input logic [     TAG_W-1:0]             rec_take_tag,
  input logic                              msi_wait,
  input logic [     TAG_W-1:0]             msi_wait_tag,
  input logic                              msi_skip,
  input logic [     TAG_W-1:0]             msi_skip_tag,
  input logic                              retire,
  input logic [     TAG_W-1:0]             retire_tag,
  input logic                              cerr,
  input logic [    QIDX_W-1:0]             cerr_q,
  input logic [     TAG_W-1:0]             cerr_tag,
  // Queue state
  input logic [NUM_QUEUES-1:0]             msien,
  input logic [     PTR_W-1:0]             qhead        [NUM_QUEUES],
  input logic [     PTR_W-1:0]             mask         [NUM_QUEUES],
  input logic [MAX_QUEUES-1:0]             qerr,
  // Record and MSI writer ports
  input logic                              cw_open_valid,
  input logic                              cw_open_ready,
  input logic [     TAG_W-1:0]             cw_open_tag,
  input logic                              cw_sts_valid,
  input logic                              cw_sts_ready,
  input logic                              cw_sts_err,
  input logic                              mw_open_valid,
  input logic                              mw_open_ready,
  input logic [     TAG_W-1:0]             mw_open_tag,
  input logic                              mw_sts_valid,
  input logic                              mw_sts_ready,
  input logic                              mw_sts_err
);
  // Entry states (ent_state_e of amp_qm_dcache, in its order).
  localparam logic [2:0] S_FREE = 3'd0;
  localparam logic [2:0] S_WAIT = 3'd1;
  localparam logic [2:0] S_DONE = 3'd4;
  localparam logic [2:0] S_REC = 3'd5;
  localparam logic [2:0] S_MSI = 3'd6;
  localparam logic [2:0] S_FIN = 3'd7;
  localparam int unsigned CNT_W = TAG_W + 1;
  localparam int unsigned QSTRIDE_LOG2 = $clog2(QREG_STRIDE);
  localparam int unsigned QREG_END = 32'(QREG_BASE) + NUM_QUEUES * 32'(QREG_STRIDE);

  function automatic logic issued(logic [2:0] s);
    return (s == S_REC) || (s == S_MSI) || (s == S_FIN);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // RING_SIZE writes and the ERROR window of each queue. A RING_SIZE write sets QHEAD to 0 while
  // its access is in flight; the ring-order checks are off for a queue from its entry into
  // ERROR (or from the cycle after a write error is reported for it, which may come before the
  // ERROR bit) until an accepted RING_SIZE write: after a write error QHEAD stays at the
  // failing job while the records of dropped jobs may still open, and software may clear
  // ERROR alone, so the queue fetches past the dropped jobs.
  // ---------------------------------------------------------------------------------------------
  logic                  csr_fire;
  logic                  req_is_ring_size;
  logic [    QIDX_W-1:0] req_queue;
  logic                  csr_busy_q;
  logic                  rs_write_q;
  logic [    QIDX_W-1:0] rs_queue_q;
  logic [NUM_QUEUES-1:0] qerr_d_q;
  logic [NUM_QUEUES-1:0] ring_free_q;
  logic [NUM_QUEUES-1:0] ring_reset;

  assign csr_fire = req_valid & req_ready;
  assign req_is_ring_size = req_we && (req_addr >= QREG_BASE) && (32'(req_addr) < QREG_END) &&
                            (req_addr[QSTRIDE_LOG2-1:0] == QREG_RING_SIZE[QSTRIDE_LOG2-1:0]);
  assign req_queue = QIDX_W'((req_addr - QREG_BASE) >> QSTRIDE_LOG2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      csr_busy_q <= 1'b0;
      rs_write_q <= 1'b0;
      rs_queue_q <= '0;
    end else if (csr_fire) begin
      csr_busy_q <= 1'b1;
      rs_write_q <= req_is_ring_size;
      rs_queue_q <= req_queue;
    end else if (rsp_valid) begin
      csr_busy_q <= 1'b0;
      rs_write_q <= 1'b0;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ring_reset[q] = rsp_valid && !rsp_err && rs_write_q && (rs_queue_q == QIDX_W'(q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      qerr_d_q    <= '0;
      ring_free_q <= '1;
    end else begin
      qerr_d_q <= qerr[NUM_QUEUES-1:0];
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if ((qerr[q] && !qerr_d_q[q]) || (cerr && cerr_q == QIDX_W'(q))) begin
          ring_free_q[q] <= 1'b0;
        end else if (ring_reset[q]) begin
          ring_free_q[q] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Streams in flight on the record and MSI ports (tags in open order) and MSI requests
  // ---------------------------------------------------------------------------------------------
  logic cw_open_fire;
  logic cw_sts_fire;
  logic mw_open_fire;
  logic mw_sts_fire;
  logic [TAG_W-1:0] rq_tag_q[NENT];
  logic [CNT_W-1:0] rq_wp_q;
  logic [CNT_W-1:0] rq_rp_q;
  logic [CNT_W-1:0] rq_cnt;
  logic [TAG_W-1:0] rs_tag;  // tag of the record status of this cycle
  logic [TAG_W-1:0] mq_tag_q[NENT];
  logic [CNT_W-1:0] mq_wp_q;
  logic [CNT_W-1:0] mq_rp_q;
  logic [CNT_W-1:0] mq_cnt;
  logic [TAG_W-1:0] ms_tag;  // tag of the MSI status of this cycle
  // MSI requests not yet opened or skipped, with their order. An MSI leaves the request queue
  // at its issue, before its open, so a later request may be skipped while an earlier one waits
  // to open; opens follow the request order.
  logic [NENT-1:0] req_pend_q;
  logic [31:0] req_seq_q[NENT];
  logic [31:0] req_next_q;
  logic open_oldest;  // no pending request older than the one opened
  logic [NENT-1:0] rec_ok_q;  // the entry's record status came back OKAY, no MSI opened since

  assign cw_open_fire = cw_open_valid & cw_open_ready;
  assign cw_sts_fire = cw_sts_valid & cw_sts_ready;
  assign mw_open_fire = mw_open_valid & mw_open_ready;
  assign mw_sts_fire = mw_sts_valid & mw_sts_ready;
  assign rq_cnt = rq_wp_q - rq_rp_q;
  assign mq_cnt = mq_wp_q - mq_rp_q;
  assign rs_tag = rq_tag_q[rq_rp_q[TAG_W-1:0]];
  assign ms_tag = mq_tag_q[mq_rp_q[TAG_W-1:0]];

  always_comb begin
    open_oldest = 1'b1;
    for (int e = 0; e < NENT; e++) begin
      if (req_pend_q[e]) begin
        if (TAG_W'(e) != mw_open_tag && req_seq_q[e] < req_seq_q[mw_open_tag]) begin
          open_oldest = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rq_wp_q <= '0;
      rq_rp_q <= '0;
      mq_wp_q <= '0;
      mq_rp_q <= '0;
      req_pend_q <= '0;
      req_next_q <= '0;
      rec_ok_q <= '0;
    end else begin
      if (cw_open_fire) begin
        rq_wp_q <= rq_wp_q + 1'b1;
      end
      if (cw_sts_fire) begin
        rq_rp_q <= rq_rp_q + 1'b1;
      end
      if (mw_open_fire) begin
        mq_wp_q <= mq_wp_q + 1'b1;
      end
      if (mw_sts_fire) begin
        mq_rp_q <= mq_rp_q + 1'b1;
      end
      if (msi_wait) begin
        req_next_q <= req_next_q + 1;
      end
      for (int e = 0; e < NENT; e++) begin
        if (msi_wait && msi_wait_tag == TAG_W'(e)) begin
          req_pend_q[e] <= 1'b1;
        end else if ((mw_open_fire && mw_open_tag == TAG_W'(e)) ||
                     (msi_skip && msi_skip_tag == TAG_W'(e))) begin
          req_pend_q[e] <= 1'b0;
        end
      end
      for (int e = 0; e < NENT; e++) begin
        if (cw_open_fire && cw_open_tag == TAG_W'(e)) begin
          rec_ok_q[e] <= 1'b0;
        end else if (cw_sts_fire && !cw_sts_err && rs_tag == TAG_W'(e)) begin
          rec_ok_q[e] <= 1'b1;
        end else if ((mw_open_fire && mw_open_tag == TAG_W'(e)) ||
                     (retire && retire_tag == TAG_W'(e))) begin
          rec_ok_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cw_open_fire) begin
      rq_tag_q[rq_wp_q[TAG_W-1:0]] <= cw_open_tag;
    end
    if (mw_open_fire) begin
      mq_tag_q[mq_wp_q[TAG_W-1:0]] <= mw_open_tag;
    end
    if (msi_wait) begin
      req_seq_q[msi_wait_tag] <= req_next_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Records: selection, open, ring order
  // ---------------------------------------------------------------------------------------------
  logic [    QIDX_W-1:0] open_q;
  logic [NUM_QUEUES-1:0] last_valid_q;
  logic [     PTR_W-1:0] last_idx_q   [NUM_QUEUES];

  assign open_q = queue[cw_open_tag];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (ring_reset[q]) begin
          last_valid_q[q] <= 1'b0;
        end else if (cw_open_fire && open_q == QIDX_W'(q)) begin
          last_valid_q[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cw_open_fire) begin
      last_idx_q[open_q] <= index[cw_open_tag];
    end
  end

  a_rec_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_take |-> (state[rec_take_tag] == S_DONE) && !flush[rec_take_tag] &&
                                (!has_prev[rec_take_tag] || issued(
      state[prev[rec_take_tag]]
  )));
  a_rec_open_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cw_open_fire |-> state[cw_open_tag] == S_REC);
  a_rec_open_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cw_open_fire && ring_free_q[open_q] && last_valid_q[open_q] |->
                   index[cw_open_tag] == ((last_idx_q[open_q] + 1'b1) & mask[open_q]));
  a_rec_open_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cw_open_fire && ring_free_q[open_q] && !has_prev[cw_open_tag] |->
                   index[cw_open_tag] == qhead[open_q]);
  for (genvar e = 0; e < NENT; e++) begin : g_ent
    a_issued_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issued(
        state[e]
    ) && has_prev[e] |-> issued(
        state[prev[e]]
    ));
  end

  // At most one stream per cache entry in flight on each port; a status only for an open one.
  a_cw_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rq_cnt) <= NENT);
  a_cw_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cw_open_fire && !cw_sts_fire |-> 32'(rq_cnt) < NENT);
  a_cw_sts_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_sts_fire |-> rq_cnt != '0);
  a_cw_sts_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_sts_fire |-> state[rs_tag] == S_REC);
  a_mw_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(mq_cnt) <= NENT);
  a_mw_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mw_open_fire && !mw_sts_fire |-> 32'(mq_cnt) < NENT);
  a_mw_sts_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mw_sts_fire |-> mq_cnt != '0);
  a_mw_sts_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mw_sts_fire |-> state[ms_tag] == S_MSI);

  // ---------------------------------------------------------------------------------------------
  // MSI: requested exactly when the rule says, opened in request order after its own record
  // ---------------------------------------------------------------------------------------------
  logic rs_wants_msi;

  assign rs_wants_msi = cw_sts_fire && !cw_sts_err && !flush[rs_tag] && irq[rs_tag] &&
                        msien[queue[rs_tag]];

  a_msi_req_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   msi_wait |-> rs_wants_msi && (msi_wait_tag == rs_tag));
  a_msi_req_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_wants_msi |-> msi_wait);
  a_msi_req_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msi_wait |-> !req_pend_q[msi_wait_tag]);
  a_msi_open_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mw_open_fire |-> req_pend_q[mw_open_tag] && open_oldest);
  a_msi_open_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mw_open_fire |-> state[mw_open_tag] == S_MSI);
  a_msi_own_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mw_open_fire |-> rec_ok_q[mw_open_tag]);
  a_msi_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   msi_skip |-> req_pend_q[msi_skip_tag] && flush[msi_skip_tag] &&
                                (state[msi_skip_tag] == S_MSI));

  // ---------------------------------------------------------------------------------------------
  // Retirement and QHEAD
  // ---------------------------------------------------------------------------------------------
  logic              own_rec_final;  // the retiring entry's record status, no MSI to follow
  logic              own_msi_final;  // the retiring entry's MSI status
  logic              own_err;
  logic              adv_ok;
  logic [QIDX_W-1:0] ret_q;

  assign own_rec_final = (state[retire_tag] == S_REC) && cw_sts_fire && (rs_tag == retire_tag) &&
                         !msi_wait;
  assign own_msi_final = (state[retire_tag] == S_MSI) && mw_sts_fire && (ms_tag == retire_tag);
  assign own_err = (own_rec_final && cw_sts_err) || (own_msi_final && mw_sts_err);
  assign adv_ok = retire && !flush[retire_tag] && !werr[retire_tag] && !own_err &&
                  ((state[retire_tag] == S_FIN) || own_rec_final || own_msi_final);
  assign ret_q = queue[retire_tag];

  a_retire_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire |-> !has_prev[retire_tag] &&
                              ((state[retire_tag] == S_FIN) || own_rec_final || own_msi_final ||
                               (flush[retire_tag] &&
                                ((state[retire_tag] == S_WAIT) || (state[retire_tag] == S_DONE)))));
  a_retire_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   adv_ok && ring_free_q[ret_q] |-> index[retire_tag] == qhead[ret_q]);
  // The advance of the previous cycle and each queue's QHEAD of the previous cycle.
  logic adv_q;
  logic [QIDX_W-1:0] adv_queue_q;
  logic [PTR_W-1:0] adv_head_q;
  logic size_wr_q;
  logic [QIDX_W-1:0] size_wr_queue_q;
  logic [PTR_W-1:0] qhead_q[NUM_QUEUES];

  logic live_q;  // one cycle out of reset: qhead_q holds a value from then on

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      adv_q     <= 1'b0;
      size_wr_q <= 1'b0;
      live_q    <= 1'b0;
    end else begin
      adv_q     <= adv_ok;
      size_wr_q <= rs_write_q;
      live_q    <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    adv_queue_q     <= ret_q;
    adv_head_q      <= (index[retire_tag] + 1'b1) & mask[ret_q];
    size_wr_queue_q <= rs_queue_q;
    qhead_q         <= qhead;
  end

  a_retire_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   adv_q |-> qhead[adv_queue_q] == adv_head_q);
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_q
    a_qhead_change :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !live_q)
                     qhead[q] != qhead_q[q] |->
                     (adv_q && (adv_queue_q == QIDX_W'(q))) ||
                     (size_wr_q && (size_wr_queue_q == QIDX_W'(q)) && (qhead[q] == '0)));
  end

  // ---------------------------------------------------------------------------------------------
  // Write errors: reported exactly for an entry that is not flushed; later entries flushed
  // ---------------------------------------------------------------------------------------------
  logic             err_now;
  logic [TAG_W-1:0] err_tag;
  logic [ NENT-1:0] flush_due;

  // One status per cycle (a record status is not taken in a cycle with an MSI status).
  assign err_now = (mw_sts_fire && mw_sts_err && !flush[ms_tag]) ||
                   (cw_sts_fire && cw_sts_err && !flush[rs_tag]);
  assign err_tag = mw_sts_fire ? ms_tag : rs_tag;

  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      flush_due[e] = cerr && (((state[e] != S_FREE) && (queue[e] == cerr_q) &&
                               age[e][cerr_tag] && (TAG_W'(e) != cerr_tag)) ||
                              (alloc_do && (alloc_tag == TAG_W'(e)) && (alloc_q == cerr_q)));
    end
  end

  a_one_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cw_sts_fire && mw_sts_fire));
  a_cerr_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cerr |-> err_now && (cerr_tag == err_tag) && (cerr_q == queue[err_tag]));
  a_cerr_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_now |-> cerr);
  for (genvar e = 0; e < NENT; e++) begin : g_flush
    a_flush_later :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flush_due[e] |=> flush[e] || (state[e] == S_FREE));
  end
endmodule : amp_qm_order_chk
