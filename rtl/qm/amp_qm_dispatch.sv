// amp_qm_dispatch: job dispatch of the queue manager.
// Port 0 is the compress port (segment scheduler), ports 1 .. NUM_ILANES the inflate lanes. Each
// port has an output register (valid, tag, queue, descriptor) held until ready. A queue has at
// most one dispatchable entry (its jobs go in ring order), so dispatch picks a queue. P1: the
// vector of queues with a dispatchable entry whose port kind has a free register is registered.
// P2: the QoS arbiter (amp_qm_wrr_arb: classes, weighted round robin) picks a queue of that
// vector other than the one in P3 and the one taken in the previous cycle (both busy for the
// reload); the pick is registered. P3: the queue's dispatchable entry is looked up again in
// this cycle's state (the vector is two cycles old); if it still fits a free register, it is
// taken (reserving the register, using one QoS credit and moving the round-robin pointer past
// the queue), else the pick is dropped and moves nothing. D1: descriptor RAM read. D2: the
// register is loaded and valid rises.
// The port handshake moves the entry to running (run_o) and queues a JOB_DISPATCH event; a port
// is free again once its event has been sent. While halt_i is high nothing is taken, except one
// job per step_i pulse. Latency: 5 cycles from a dispatchable entry to valid.
module amp_qm_dispatch
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned NUM_ILANES = 2,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned NENT       = DCACHE_ENTRIES,
  localparam int unsigned NPORT      = 1 + NUM_ILANES
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  // Cache: candidates and entry queues
  input  logic  [      NENT-1:0]                     disp_ok_i,
  input  logic  [      NENT-1:0]                     disp_comp_i,
  input  logic  [      NENT-1:0][        QIDX_W-1:0] ent_queue_i,
  output logic                                       take_o,
  output logic  [     TAG_W-1:0]                     take_tag_o,
  output logic  [      NENT-1:0]                     run_o,
  output logic  [      NENT-1:0][               7:0] ent_ilane_o,
  // QoS class and weight per queue
  input  logic  [NUM_QUEUES-1:0]                     class_i,
  input  logic  [NUM_QUEUES-1:0][QCTRL_WEIGHT_W-1:0] weight_i,
  // Dispatch halt and step (debug unit)
  input  logic                                       halt_i,
  input  logic                                       step_i,
  // Descriptor RAM read
  output logic                                       desc_re_o,
  output logic  [     TAG_W-1:0]                     desc_raddr_o,
  input  desc_t                                      desc_rdata_i,
  // Job ports: 0 compress, 1 + l inflate lane l
  output logic  [     NPORT-1:0]                     job_valid_o,
  input  logic  [     NPORT-1:0]                     job_ready_i,
  output logic  [     NPORT-1:0][         TAG_W-1:0] job_tag_o,
  output logic  [     NPORT-1:0][         QID_W-1:0] job_queue_o,
  output desc_t [     NPORT-1:0]                     job_desc_o,
  // JOB_DISPATCH event (one cycle after its handshake, or later when several coincide)
  output logic                                       evt_disp_o,
  output logic  [     TAG_W-1:0]                     evt_disp_tag_o,
  output logic  [     QID_W-1:0]                     evt_disp_qid_o,
  output logic  [          31:0]                     evt_disp_job_id_o,
  output logic  [           3:0]                     evt_disp_opcode_o,
  output logic  [           7:0]                     evt_disp_ilane_o
);
  // Parameter checks at elaboration
  if (NUM_ILANES < 1 || NUM_ILANES > 4) begin : g_check_ilanes
    $error("amp_qm_dispatch: NUM_ILANES must be 1 to 4");
  end

  localparam int unsigned PORT_W = $clog2(NPORT);
  localparam int unsigned CRED_W = QCTRL_WEIGHT_W + 1;

  // Port registers
  logic  [     NPORT-1:0]             slot_valid_q;
  logic  [     NPORT-1:0]             slot_pend_q;
  logic  [     NPORT-1:0][ TAG_W-1:0] slot_tag_q;
  logic  [     NPORT-1:0][QIDX_W-1:0] slot_queue_q;
  desc_t [     NPORT-1:0]             slot_desc_q;
  logic  [     NPORT-1:0]             slot_fire;
  logic  [     NPORT-1:0]             slot_evt_q;  // handshake done, event not yet sent
  // Free registers
  logic                               comp_free;
  logic  [NUM_ILANES-1:0]             lane_free;
  logic  [    PORT_W-1:0]             lane_port;
  // P1
  logic  [      NENT-1:0]             ent_fits;
  logic  [NUM_QUEUES-1:0]             qreq;
  logic  [NUM_QUEUES-1:0]             qreq_q;
  // P2
  logic                               step_q;
  logic                               may_take;
  logic  [NUM_QUEUES-1:0]             p2_hold;
  logic  [NUM_QUEUES-1:0]             p2_busy;
  logic  [NUM_QUEUES-1:0]             arb_req;
  logic                               pick_valid;
  logic  [    QIDX_W-1:0]             pick_q;
  logic  [NUM_QUEUES-1:0]             pick_onehot;
  logic                               pick_cls;
  logic  [    CRED_W-1:0]             pick_credit;
  // P3
  logic                               p3_valid_q;
  logic  [    QIDX_W-1:0]             p3_q_q;
  logic                               p3_cls_q;  // class the pick was made in
  logic  [      NENT-1:0]             arb_gnt;  // entry taken (one-hot)
  logic  [     TAG_W-1:0]             arb_idx;
  logic                               arb_valid;
  // One-hot queue of P3 and of the take of the previous cycle (zero when empty)
  logic  [NUM_QUEUES-1:0]             p3_oh_q;
  logic  [NUM_QUEUES-1:0]             tk_oh_q;
  logic  [    PORT_W-1:0]             d0_port;
  // D1, D2
  logic                               d1_valid_q;
  logic  [     TAG_W-1:0]             d1_tag_q;
  logic  [    PORT_W-1:0]             d1_port_q;
  logic                               d2_valid_q;
  logic  [     TAG_W-1:0]             d2_tag_q;
  logic  [    PORT_W-1:0]             d2_port_q;
  logic  [    QIDX_W-1:0]             d2_queue_q;
  // Per-entry port of the last dispatch
  logic  [    PORT_W-1:0]             ent_port_q                                        [NENT];
  // Event
  logic  [     NPORT-1:0]             evt_sel;
  logic  [    PORT_W-1:0]             evt_port;

  // ---------------------------------------------------------------------------------------------
  // Free port registers
  // ---------------------------------------------------------------------------------------------
  assign comp_free = ~slot_valid_q[0] & ~slot_pend_q[0] & ~slot_evt_q[0];

  always_comb begin
    for (int unsigned l = 0; l < NUM_ILANES; l++) begin
      lane_free[l] = ~slot_valid_q[1+l] & ~slot_pend_q[1+l] & ~slot_evt_q[1+l] & job_ready_i[1+l];
    end
  end

  always_comb begin
    lane_port = PORT_W'(1);
    for (int l = NUM_ILANES - 1; l >= 0; l--) begin
      if (lane_free[l]) begin
        lane_port = PORT_W'(1 + l);
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      ent_fits[e] = disp_ok_i[e] & (disp_comp_i[e] ? comp_free : (lane_free != '0));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P1: queues with a dispatchable entry that fits a free register
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    qreq = '0;
    for (int unsigned e = 0; e < NENT; e++) begin
      if (ent_fits[e]) begin
        qreq[ent_queue_i[e]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      qreq_q <= '0;
    end else begin
      qreq_q <= qreq;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P2: QoS pick. The queue in P3 and the queue taken in the previous cycle still show in the
  // two-cycle-old vector, so they are held out; both count as busy for the reload (the one in
  // P3 has its use pending, the one taken may have credit left), so that holding them out never
  // reloads their class while they have credit. The two queues are kept one-hot in registers,
  // so no index decoder sits before the arbiter. The pointer moves at the take in P3 (use_i), so
  // the picks of one free-port window that P3 drops (the register is already reserved) do not
  // pass over the queues between.
  // ---------------------------------------------------------------------------------------------
  assign may_take = ~halt_i | step_q;
  assign p2_hold  = p3_oh_q | tk_oh_q;
  assign p2_busy  = p3_oh_q | tk_oh_q;

  assign arb_req  = may_take ? (qreq_q & ~p2_hold) : '0;

  amp_qm_wrr_arb #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_qos (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (arb_req),
    .busy_i      (p2_busy),
    .class_i     (class_i),
    .weight_i    (weight_i),
    .gnt_valid_o (pick_valid),
    .gnt_q_o     (pick_q),
    .gnt_onehot_o(pick_onehot),
    .gnt_cls_o   (pick_cls),
    .rd_q_i      (p3_q_q),
    .rd_credit_o (pick_credit),
    .use_i       (arb_valid),
    .use_q_i     (p3_q_q),
    .use_n_i     (CRED_W'(1)),
    .use_cls_i   (p3_cls_q)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p3_oh_q    <= '0;
      tk_oh_q    <= '0;
    end else begin
      p3_valid_q <= pick_valid;
      p3_oh_q    <= pick_onehot;
      tk_oh_q    <= arb_valid ? p3_oh_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid) begin
      p3_q_q   <= pick_q;
      p3_cls_q <= pick_cls;
    end
  end

  // Step: one job taken per pulse while halted; cleared when the halt ends.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
    end else if (!halt_i) begin
      step_q <= 1'b0;
    end else if (step_i) begin
      step_q <= 1'b1;
    end else if (arb_valid) begin
      step_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P3: the picked queue's entry, checked again in this cycle's state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      arb_gnt[e] = 1'b0;
    end
    arb_idx = '0;
    for (int e = NENT - 1; e >= 0; e--) begin
      if (ent_fits[e] && ent_queue_i[e] == p3_q_q) begin
        arb_idx = TAG_W'(e);
      end
    end
    arb_valid = p3_valid_q & may_take & ent_fits[arb_idx] & (ent_queue_i[arb_idx] == p3_q_q);
    arb_gnt[arb_idx] = arb_valid;
  end

  assign d0_port    = disp_comp_i[arb_idx] ? PORT_W'(0) : lane_port;
  assign take_o     = arb_valid;
  assign take_tag_o = arb_idx;

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NENT; e++) begin
      if (arb_valid && arb_idx == TAG_W'(e)) begin
        ent_port_q[e] <= d0_port;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      ent_ilane_o[e] = (ent_port_q[e] == '0) ? 8'hFF : 8'(ent_port_q[e] - 1'b1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D1: descriptor read; D2: port register load
  // ---------------------------------------------------------------------------------------------
  assign desc_re_o    = d1_valid_q;
  assign desc_raddr_o = d1_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= arb_valid;
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_valid) begin
      d1_tag_q  <= arb_idx;
      d1_port_q <= d0_port;
    end
    if (d1_valid_q) begin
      d2_tag_q   <= d1_tag_q;
      d2_port_q  <= d1_port_q;
      d2_queue_q <= ent_queue_i[d1_tag_q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------------------------
  assign slot_fire = slot_valid_q & job_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_pend_q  <= '0;
      slot_evt_q   <= '0;
    end else begin
      for (int unsigned p = 0; p < NPORT; p++) begin
        if (arb_valid && d0_port == PORT_W'(p)) begin
          slot_pend_q[p] <= 1'b1;
        end else if (d2_valid_q && d2_port_q == PORT_W'(p)) begin
          slot_pend_q[p] <= 1'b0;
        end
        if (d2_valid_q && d2_port_q == PORT_W'(p)) begin
          slot_valid_q[p] <= 1'b1;
        end else if (slot_fire[p]) begin
          slot_valid_q[p] <= 1'b0;
        end
        if (slot_fire[p]) begin
          slot_evt_q[p] <= 1'b1;
        end else if (evt_sel[p]) begin
          slot_evt_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (d2_valid_q && d2_port_q == PORT_W'(p)) begin
        slot_tag_q[p]   <= d2_tag_q;
        slot_queue_q[p] <= d2_queue_q;
        slot_desc_q[p]  <= desc_rdata_i;
      end
    end
  end

  always_comb begin
    run_o = '0;
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (slot_fire[p]) begin
        run_o[slot_tag_q[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NPORT; p++) begin
      job_valid_o[p] = slot_valid_q[p];
      job_tag_o[p]   = slot_tag_q[p];
      job_queue_o[p] = QID_W'(slot_queue_q[p]);
      job_desc_o[p]  = slot_desc_q[p];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // JOB_DISPATCH events: the lowest port with a handshake not yet reported. The register keeps
  // the job until the event is sent, since the port is not free before that.
  // ---------------------------------------------------------------------------------------------
  assign evt_sel = slot_evt_q & (~slot_evt_q + 1'b1);

  always_comb begin
    evt_port = '0;
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (evt_sel[p]) begin
        evt_port = PORT_W'(p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_disp_o <= 1'b0;
    end else begin
      evt_disp_o <= (slot_evt_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_evt_q != '0) begin
      evt_disp_tag_o    <= slot_tag_q[evt_port];
      evt_disp_qid_o    <= QID_W'(slot_queue_q[evt_port]);
      evt_disp_job_id_o <= slot_desc_q[evt_port].job_id;
      evt_disp_opcode_o <= slot_desc_q[evt_port].ctrl.opcode;
      evt_disp_ilane_o  <= (evt_port == '0) ? 8'hFF : 8'(evt_port - 1'b1);
    end
  end

  logic unused_pick;
  assign unused_pick = ^pick_credit;
endmodule : amp_qm_dispatch
