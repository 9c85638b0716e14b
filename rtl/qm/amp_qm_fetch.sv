// amp_qm_fetch: descriptor fetch pipeline and receive path of the queue manager.
// The eligibility vector is registered (elig_q, one cycle old), and so is the start condition
// (start_ok_q: a free cache credit and command queue room, from the previous cycle's state);
// stage A grants a queue eligible in elig_q (amp_qm_fetch_arb, classes and weighted round robin),
// stage B takes the queue's snapshot and QoS credit and reads its ring base, stage C sizes the
// fetch (at most 4 descriptors, never past the wrap, the tail, the free cache credits or the
// queue's QoS credits) and checks the live eligibility, reserves cache credits, uses QoS
// credits, advances the fetch pointer and queues the command.
// A queue in stage B, C or the cycle after C (D, while elig_q still shows the state before the
// update) is kept out of stage A, so each grant sees the previous fetch's update. The QoS
// round-robin pointer moves at the issue in C; a fetch dropped in C also cancels the younger
// grants behind it (in B, and the grant of that cycle in the next B), so no later grant is
// issued ahead of a dropped one.
// Commands leave through a 4-entry queue to desc_rd (valid/ready); their {queue, index, count}
// wait in a 16-entry return queue. Returned beats (DATA_BYTES each, rsp_ready always high) are
// assembled into 64-byte descriptors; the cycle after a descriptor's last beat (R1) it is
// presented for allocation with its queue, ring index and check code (no handshake: the cache
// always takes it). An error beat ends the command and reports the first index not received.
// Latency: elig_i to grant 1 cycle, grant to cmd_valid 3 cycles; last beat to allocation 1 cycle.
module amp_qm_fetch
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned PTR_W      = RING_LOG2_MAX,
  localparam int unsigned RB_W       = AXI_ADDR_W - 6,
  localparam int unsigned CREDIT_W   = $clog2(DCACHE_ENTRIES + 1)
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  // Queue state (amp_qm_regs)
  input  logic         [NUM_QUEUES-1:0]                     elig_i,
  input  logic         [NUM_QUEUES-1:0]                     class_i,
  input  logic         [NUM_QUEUES-1:0][QCTRL_WEIGHT_W-1:0] weight_i,
  input  logic                                              rb_hold_i,
  output logic         [    QIDX_W-1:0]                     snap_q_o,
  input  logic         [     PTR_W-1:0]                     snap_mask_i,
  input  logic         [     PTR_W-1:0]                     snap_tail_i,
  input  logic         [     PTR_W-1:0]                     snap_fptr_i,
  output logic                                              rb_re_o,
  input  logic         [      RB_W-1:0]                     rb_base_i,
  output logic         [NUM_QUEUES-1:0]                     hold_o,
  // Fetch issued (stage C): pointer advance and credit reservation
  output logic                                              issue_o,
  output logic         [    QIDX_W-1:0]                     issue_q_o,
  output logic         [           2:0]                     issue_n_o,
  input  logic         [  CREDIT_W-1:0]                     credits_i,
  // Return events
  output logic                                              fret_o,
  output logic         [    QIDX_W-1:0]                     fret_q_o,
  output logic                                              ferr_o,
  output logic         [    QIDX_W-1:0]                     ferr_q_o,
  output logic         [           1:0]                     ferr_resp_o,
  output logic         [     PTR_W-1:0]                     ferr_idx_o,
  output logic         [           2:0]                     release_n_o,
  // Read DMA requester port
         amp_rd_if.req                                      desc_rd,
  // Descriptor for allocation (R1)
  output logic                                              alloc_valid_o,
  output logic         [    QIDX_W-1:0]                     alloc_q_o,
  output logic         [     PTR_W-1:0]                     alloc_idx_o,
  output desc_t                                             alloc_desc_o,
  output logic         [           7:0]                     alloc_err_o,
  // Pipeline occupancy (stages B and C)
  output logic                                              busy_o
);
  localparam int unsigned DESC_BEATS = DESC_BYTES / DATA_BYTES;
  localparam int unsigned BEAT_W = (DESC_BEATS > 1) ? $clog2(DESC_BEATS) : 1;
  localparam int unsigned DATA_W = DATA_BYTES * 8;
  localparam int unsigned MAX_FETCH = 4;
  localparam int unsigned CMDQ_DEPTH = 4;
  localparam int unsigned CMDQ_LVL_W = $clog2(CMDQ_DEPTH + 1);
  localparam int unsigned RETQ_DEPTH = DCACHE_ENTRIES;
  localparam int unsigned RETQ_LVL_W = $clog2(RETQ_DEPTH + 1);

  // Parameter checks at elaboration
  if (DATA_BYTES != 16 && DATA_BYTES != 32 && DATA_BYTES != 64) begin : g_check_data_bytes
    $error("amp_qm_fetch: DATA_BYTES must be 16, 32 or 64");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : g_check_queues
    $error("amp_qm_fetch: NUM_QUEUES must be 1 to 64");
  end

  // Command queue entry: address, count, queue, first index
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [2:0]            n;
    logic [QIDX_W-1:0]     q;
    logic [PTR_W-1:0]      idx;
  } cmd_t;

  // Return queue entry
  typedef struct packed {
    logic [2:0]        n;
    logic [QIDX_W-1:0] q;
    logic [PTR_W-1:0]  idx;
  } ret_t;

  // Stage A
  logic [  NUM_QUEUES-1:0] elig_q;
  logic [  NUM_QUEUES-1:0] arb_hold;
  logic [  NUM_QUEUES-1:0] arb_req;
  logic                    arb_gnt_valid;
  logic [      QIDX_W-1:0] arb_gnt_q;
  logic [  NUM_QUEUES-1:0] arb_gnt_onehot;
  logic                    arb_gnt_cls;
  logic [QCTRL_WEIGHT_W:0] arb_rd_credit;
  logic                    start_ok_q;
  logic                    start_ok_d;
  logic [             2:0] stages_busy;
  // Stage B
  logic                    fb_valid_q;
  logic [      QIDX_W-1:0] fb_q_q;
  logic                    fb_cls_q;  // class of the grant
  // One-hot queue of stages B, C and D (zero when the stage is empty)
  logic [  NUM_QUEUES-1:0] fb_oh_q;
  logic [  NUM_QUEUES-1:0] fc_oh_q;
  logic [  NUM_QUEUES-1:0] fd_oh_q;
  // Stage C
  logic                    fc_valid_q;
  logic [      QIDX_W-1:0] fc_q_q;
  logic                    fc_cls_q;
  logic                    fc_drop;  // the fetch in C is not issued
  logic                    fc_drop_q;
  logic [       PTR_W-1:0] fc_mask_q;
  logic [       PTR_W-1:0] fc_tail_q;
  logic [       PTR_W-1:0] fc_fptr_q;
  logic [QCTRL_WEIGHT_W:0] fc_cred_q;
  logic [             2:0] fc_n_qos;
  logic [       PTR_W-1:0] fc_avail;
  logic [       PTR_W-1:0] fc_wrap_m1;
  logic [             2:0] fc_n_avail;
  logic [             2:0] fc_n_wrap;
  logic [             2:0] fc_n_cred;
  logic [             2:0] fc_n;
  logic [        RB_W-1:0] fc_base_sum;
  cmd_t                    cmdq_push_data;
  logic                    cmdq_push_ready;
  // Command and return queues
  cmd_t                    cmdq_head;
  logic                    cmdq_pop_valid;
  logic [  CMDQ_LVL_W-1:0] cmdq_level;
  logic                    cmd_fire;
  ret_t                    retq_push_data;
  logic                    retq_push_ready;
  ret_t                    retq_head;
  logic                    retq_valid;
  logic [  RETQ_LVL_W-1:0] retq_level;
  logic                    retq_pop;
  // Receive
  logic                    rsp_fire;
  logic [      BEAT_W-1:0] beat_q;
  logic [             2:0] dcnt_q;
  logic                    beat_last;
  logic                    desc_end;
  logic [      DATA_W-1:0] asm_q                                    [DESC_BEATS];
  logic                    r1_valid_q;
  logic [      QIDX_W-1:0] r1_q_q;
  logic [       PTR_W-1:0] r1_idx_q;

  // ---------------------------------------------------------------------------------------------
  // Stage A: arbitration
  // ---------------------------------------------------------------------------------------------
  // hold_o: queues in stage B or C (the register unit delays a ring size write to them). The
  // stages keep their queue one-hot as well, so no index decoder sits before the arbiter.
  assign hold_o = fb_oh_q | fc_oh_q;

  // Eligibility registered before the arbiter: it is one cycle old in stage A. A queue's fetch
  // pointer advance (issued in C) is visible in elig_i in D and in elig_q one cycle after D, so
  // arb_hold keeps the queue out of stage A through B, C and D; a grant on stale eligibility
  // therefore cannot repeat a fetch past QTAIL or the wrap. Any other loss of eligibility since
  // elig_q was taken (error, disable, drain, abort, register write) is caught by the live check
  // of elig_i in stage C, as before.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      elig_q <= '0;
    end else begin
      elig_q <= elig_i;
    end
  end

  assign arb_hold = fb_oh_q | fc_oh_q | fd_oh_q;

  // Start condition, registered so that the cache's credit count and the command queue level
  // do not reach the arbiter in the same cycle. Room: the command queue must be able to take
  // every fetch in stages B and C plus a grant in the next cycle. In the next cycle stage C
  // holds this cycle's stage B, stage B this cycle's grant, and the command queue at most this
  // cycle's level plus this cycle's stage C, so level + B + C + grant of this cycle bounds the
  // next cycle's level + B + C. Credits are seen one cycle late; stage C sizes the fetch with
  // the live credits and drops it when there is none. The ring-base hold (decoded from the
  // register access state) stays live, as before.
  assign stages_busy = 3'(fb_valid_q) + 3'(fc_valid_q);
  assign start_ok_d = (credits_i != '0) &
                      ((32'(cmdq_level) + 32'(stages_busy) + 32'(arb_gnt_valid)) < CMDQ_DEPTH);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_ok_q <= 1'b0;
    end else begin
      start_ok_q <= start_ok_d;
    end
  end

  assign arb_req = (start_ok_q & ~rb_hold_i) ? (elig_q & ~arb_hold) : '0;

  amp_qm_fetch_arb #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (arb_req),
    .busy_i      (elig_q & arb_hold),
    .class_i     (class_i),
    .weight_i    (weight_i),
    .gnt_valid_o (arb_gnt_valid),
    .gnt_q_o     (arb_gnt_q),
    .gnt_onehot_o(arb_gnt_onehot),
    .gnt_cls_o   (arb_gnt_cls),
    .rd_q_i      (fb_q_q),
    .rd_credit_o (arb_rd_credit),
    .use_i       (issue_o),
    .use_q_i     (fc_q_q),
    .use_n_i     (fc_n),
    .use_cls_i   (fc_cls_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage B: snapshot and ring-base read
  // ---------------------------------------------------------------------------------------------
  assign snap_q_o = fb_q_q;
  assign rb_re_o = fb_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Stage C: fetch size, address, issue
  // ---------------------------------------------------------------------------------------------
  assign fc_avail = (fc_tail_q - fc_fptr_q) & fc_mask_q;
  assign fc_wrap_m1 = fc_mask_q - fc_fptr_q;  // descriptors to the wrap, minus 1
  assign fc_n_avail = (fc_avail >= PTR_W'(MAX_FETCH)) ? 3'(MAX_FETCH) : fc_avail[2:0];
  assign fc_n_wrap  = (fc_wrap_m1 >= PTR_W'(MAX_FETCH - 1)) ? 3'(MAX_FETCH) :
                      (fc_wrap_m1[2:0] + 3'd1);
  assign fc_n_cred = (credits_i >= CREDIT_W'(MAX_FETCH)) ? 3'(MAX_FETCH) : credits_i[2:0];
  // The queue's QoS credit as granted in stage A (read in B): a queue in stages B and C with
  // credit keeps its class from being reloaded, so the value is still the queue's credit here.
  assign fc_n_qos = (fc_cred_q >= (QCTRL_WEIGHT_W + 1)'(MAX_FETCH)) ? 3'(MAX_FETCH) :
                    fc_cred_q[2:0];

  always_comb begin
    fc_n = fc_n_avail;
    if (fc_n_wrap < fc_n) begin
      fc_n = fc_n_wrap;
    end
    if (fc_n_cred < fc_n) begin
      fc_n = fc_n_cred;
    end
    if (fc_n_qos < fc_n) begin
      fc_n = fc_n_qos;
    end
  end

  assign fc_base_sum = rb_base_i + RB_W'(fc_fptr_q);

  // A queue that lost its eligibility since stage A (error, disable, register write) is dropped,
  // and so is a fetch that gets no cache credit (the start condition is a cycle old).
  assign issue_o = fc_valid_q & elig_i[fc_q_q] & (fc_n != '0);
  assign fc_drop = fc_valid_q & ~issue_o;
  assign issue_q_o = fc_q_q;
  assign issue_n_o = fc_n;

  assign cmdq_push_data.addr = {fc_base_sum, 6'd0};
  assign cmdq_push_data.n = fc_n;
  assign cmdq_push_data.q = fc_q_q;
  assign cmdq_push_data.idx = fc_fptr_q;

  // A drop in C cancels the grants younger than it, which the arbiter made with the pointer
  // still before the dropped queue: the one in B now (kept out of C by fc_drop) and the one made
  // in this cycle (in B in the next cycle, kept out of C by fc_drop_q). The grant's own path into
  // B stays free of the issue logic; the cancelled grant in B only holds its queue out of stage
  // A and blocks its class's reload for that cycle. Cancelled grants use no credit and move no
  // pointer, so the next grant is again the dropped queue or the next queue after it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fb_valid_q <= 1'b0;
      fc_valid_q <= 1'b0;
      fc_drop_q  <= 1'b0;
      fb_oh_q    <= '0;
      fc_oh_q    <= '0;
      fd_oh_q    <= '0;
    end else begin
      fb_valid_q <= arb_gnt_valid;
      fc_valid_q <= fb_valid_q & ~fc_drop & ~fc_drop_q;
      fc_drop_q  <= fc_drop;
      fb_oh_q    <= arb_gnt_onehot;
      fc_oh_q    <= (fc_drop | fc_drop_q) ? '0 : fb_oh_q;
      fd_oh_q    <= fc_oh_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_gnt_valid) begin
      fb_q_q   <= arb_gnt_q;
      fb_cls_q <= arb_gnt_cls;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fb_valid_q) begin
      fc_q_q <= fb_q_q;
      fc_cls_q <= fb_cls_q;
      fc_mask_q <= snap_mask_i;
      fc_tail_q <= snap_tail_i;
      fc_fptr_q <= snap_fptr_i;
      fc_cred_q <= arb_rd_credit;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Command queue and return queue
  // ---------------------------------------------------------------------------------------------
  amp_fifo_sync #(
    .WIDTH($bits(cmd_t)),
    .DEPTH(CMDQ_DEPTH)
  ) u_cmdq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(issue_o),
    .push_ready_o(cmdq_push_ready),
    .push_data_i (cmdq_push_data),
    .pop_valid_o (cmdq_pop_valid),
    .pop_ready_i (desc_rd.cmd_ready),
    .pop_data_o  (cmdq_head),
    .level_o     (cmdq_level)
  );

  assign desc_rd.cmd_valid = cmdq_pop_valid;
  assign desc_rd.cmd_addr = cmdq_head.addr;
  assign desc_rd.cmd_len = LEN_W'(cmdq_head.n) << $clog2(DESC_BYTES);
  assign desc_rd.cmd_tag = '0;
  assign desc_rd.cmd_gather = 1'b0;
  assign desc_rd.cmd_gather_cnt = '0;
  assign desc_rd.cmd_skip = '0;
  assign desc_rd.abort = 1'b0;
  assign cmd_fire = desc_rd.cmd_valid & desc_rd.cmd_ready;

  assign retq_push_data.n = cmdq_head.n;
  assign retq_push_data.q = cmdq_head.q;
  assign retq_push_data.idx = cmdq_head.idx;

  amp_fifo_sync #(
    .WIDTH($bits(ret_t)),
    .DEPTH(RETQ_DEPTH)
  ) u_retq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(cmd_fire),
    .push_ready_o(retq_push_ready),
    .push_data_i (retq_push_data),
    .pop_valid_o (retq_valid),
    .pop_ready_i (retq_pop),
    .pop_data_o  (retq_head),
    .level_o     (retq_level)
  );

  // ---------------------------------------------------------------------------------------------
  // Receive: beat assembly, command end, error
  // ---------------------------------------------------------------------------------------------
  assign desc_rd.rsp_ready = 1'b1;
  assign rsp_fire = desc_rd.rsp_valid & desc_rd.rsp_ready;
  assign beat_last = (beat_q == BEAT_W'(DESC_BEATS - 1));
  assign desc_end = rsp_fire & ~desc_rd.rsp_err & beat_last;
  assign retq_pop = rsp_fire & desc_rd.rsp_last;

  assign fret_o = retq_pop;
  assign fret_q_o = retq_head.q;
  assign ferr_o = rsp_fire & desc_rd.rsp_err;
  assign ferr_q_o = retq_head.q;
  assign ferr_resp_o = desc_rd.rsp_resp;
  assign ferr_idx_o = retq_head.idx + PTR_W'(dcnt_q);
  // Credits of the descriptors that will never arrive
  assign release_n_o = ferr_o ? (retq_head.n - dcnt_q) : 3'd0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= '0;
      dcnt_q <= '0;
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= desc_end;
      if (rsp_fire) begin
        if (desc_rd.rsp_err || beat_last) begin
          beat_q <= '0;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
        if (desc_rd.rsp_last) begin
          dcnt_q <= '0;
        end else if (desc_end) begin
          dcnt_q <= dcnt_q + 1'b1;
        end
      end
    end
  end

  // The assembly register is read in R1 while the next descriptor's beats overwrite it from the
  // end of that cycle on, so one register suffices.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < DESC_BEATS; b++) begin
      if (rsp_fire && !desc_rd.rsp_err && beat_q == BEAT_W'(b)) begin
        asm_q[b] <= desc_rd.rsp_data;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_end) begin
      r1_q_q   <= retq_head.q;
      r1_idx_q <= retq_head.idx + PTR_W'(dcnt_q);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R1: descriptor and check code to the cache
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic [DESC_W-1:0] flat;
    for (int unsigned b = 0; b < DESC_BEATS; b++) begin
      flat[b*DATA_W+:DATA_W] = asm_q[b];
    end
    alloc_desc_o = desc_t'(flat);
  end

  amp_qm_desc_check u_check (
    .desc_i(alloc_desc_o),
    .err_o (alloc_err_o)
  );

  assign alloc_valid_o = r1_valid_q;
  assign alloc_q_o = r1_q_q;
  assign alloc_idx_o = r1_idx_q;
  assign busy_o = fb_valid_q | fc_valid_q;
endmodule : amp_qm_fetch
