// amp_qm_wrr_arb_chk: bound checker of every QoS arbiter (amp_qm_wrr_arb: fetch and dispatch),
// passive. The SVA twins of the formal proof dv/formal/qm_wrr_arb.sby: a reference of the
// register map's rule ("Queue QoS", detailed on the queue manager page, "Fetch arbitration"),
// with per queue a credit (0 .. 16) and the class taken at its last reload and per class a
// round-robin pointer that only a use (a grant the queue manager took) moves; the grant and its
// index equal the reference's, the credit read port gives the reference's credit (the granted
// queue's own in the cycle after its grant); the grant is one-hot or zero, only of a requester of
// the winning class, with credit, and gnt_cls_o is that class; credits at most 16; a class's
// pointer changes only in the cycle after a use of that class, and then to the queues after the
// used one; a reload exactly when the winning class has a request and no requesting or busy
// queue of it has credit (on the arbiter's own state); the arbiter's credits, classes and masks
// equal the reference's.
module amp_qm_wrr_arb_chk #(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned WEIGHT_W   = 4,
  localparam int unsigned CRED_W     = WEIGHT_W + 1
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  // Arbiter ports
  input logic [NUM_QUEUES-1:0]               req_i,
  input logic [NUM_QUEUES-1:0]               busy_i,
  input logic [NUM_QUEUES-1:0]               class_i,
  input logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight_i,
  input logic                                gnt_valid_o,
  input logic [    QIDX_W-1:0]               gnt_q_o,
  input logic [NUM_QUEUES-1:0]               gnt_onehot_o,
  input logic                                gnt_cls_o,
  input logic [    QIDX_W-1:0]               rd_q_i,
  input logic [    CRED_W-1:0]               rd_credit_o,
  input logic                                use_i,
  input logic [    QIDX_W-1:0]               use_q_i,
  input logic [    CRED_W-1:0]               use_n_i,
  input logic                                use_cls_i,
  // Arbiter state
  input logic [NUM_QUEUES-1:0][  CRED_W-1:0] credit_q,
  input logic [NUM_QUEUES-1:0]               cls_q,
  input logic [NUM_QUEUES-1:0]               mask_q      [2],
  input logic                                reload
);
  logic [NUM_QUEUES-1:0][CRED_W-1:0] ref_credit_q;
  logic [NUM_QUEUES-1:0]             ref_cls_q;
  logic [           1:0][QIDX_W-1:0] ref_ptr_q;
  logic                              ref_win;
  logic                              ref_reload;
  logic                              ref_valid;
  logic [    QIDX_W-1:0]             ref_gnt;
  logic [    CRED_W-1:0]             ref_gnt_credit;
  logic [NUM_QUEUES-1:0][CRED_W-1:0] ref_base;

  always_comb begin
    logic any_req;
    logic any_credit;
    ref_win = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      ref_win |= req_i[q] && ref_cls_q[q];
    end
    any_req = 1'b0;
    any_credit = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (ref_cls_q[q] == ref_win) begin
        any_req |= req_i[q];
        any_credit |= (req_i[q] || busy_i[q]) && (ref_credit_q[q] != '0);
      end
    end
    ref_reload = any_req && !any_credit;
    ref_valid = 1'b0;
    ref_gnt = '0;
    for (int unsigned k = 0; k < NUM_QUEUES; k++) begin
      int unsigned q;
      q = (32'(ref_ptr_q[ref_win]) + k) % NUM_QUEUES;
      if (!ref_valid && req_i[q] && ref_cls_q[q] == ref_win &&
          (ref_reload || ref_credit_q[q] != '0)) begin
        ref_valid = 1'b1;
        ref_gnt   = QIDX_W'(q);
      end
    end
    ref_gnt_credit = ref_reload ? CRED_W'(weight_i[ref_gnt]) + 1'b1 : ref_credit_q[ref_gnt];
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      ref_base[q] = (ref_reload && ref_cls_q[q] == ref_win) ? CRED_W'(weight_i[q]) + 1'b1 :
          ref_credit_q[q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_credit_q <= '0;
      ref_cls_q    <= '0;
      ref_ptr_q    <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        ref_credit_q[q] <= ref_base[q];
        if (use_i && 32'(use_q_i) == q) begin
          ref_credit_q[q] <= (ref_base[q] > use_n_i) ? ref_base[q] - use_n_i : '0;
        end
        if (ref_reload && ref_cls_q[q] == ref_win) begin
          ref_cls_q[q] <= class_i[q];
        end
      end
      // The pointer of the use's class moves past the used queue (a queue number at or past
      // the last queue wraps to 0); a grant alone moves nothing.
      if (use_i) begin
        ref_ptr_q[use_cls_i] <= (32'(use_q_i) >= NUM_QUEUES - 1) ? '0 : use_q_i + 1'b1;
      end
    end
  end

  logic [NUM_QUEUES-1:0] credit_eq;
  logic [           1:0] mask_eq;
  logic                  credit_max;
  always_comb begin
    credit_max = 1'b1;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      credit_eq[q] = (credit_q[q] == ref_credit_q[q]);
      credit_max &= (32'(ref_credit_q[q]) <= (1 << WEIGHT_W));
    end
    for (int unsigned c = 0; c < 2; c++) begin
      logic [NUM_QUEUES-1:0] m;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        m[q] = (q >= 32'(ref_ptr_q[c]));
      end
      mask_eq[c] = (mask_q[c] == m) || (ref_ptr_q[c] == '0 && mask_q[c] == '0);
    end
  end

  // The pointer rule on the arbiter's own masks, and the reload rule on its own state.
  logic [NUM_QUEUES-1:0] mask_past_use;
  logic                  reload_rule;
  always_comb begin
    logic win;
    logic any_req;
    logic any_credit;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      mask_past_use[q] = (q > 32'(use_q_i));
    end
    win = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      win |= req_i[q] && cls_q[q];
    end
    any_req = 1'b0;
    any_credit = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (cls_q[q] == win) begin
        any_req |= req_i[q];
        any_credit |= (req_i[q] || busy_i[q]) && (credit_q[q] != '0);
      end
    end
    reload_rule = (reload == (any_req && !any_credit));
  end

  // The previous cycle's masks and use, in registers (valid from the second cycle out of reset).
  logic [NUM_QUEUES-1:0] mask_prev_q     [2];
  logic [NUM_QUEUES-1:0] mask_past_use_q;
  logic                  use_prev_q;
  logic                  use_cls_prev_q;
  logic                  prev_valid_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= 1'b1;
    end
    mask_prev_q[0]  <= mask_q[0];
    mask_prev_q[1]  <= mask_q[1];
    mask_past_use_q <= mask_past_use;
    use_prev_q      <= use_i;
    use_cls_prev_q  <= use_cls_i;
  end

  a_ptr_hold0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prev_valid_q && !(use_prev_q && !use_cls_prev_q) |-> mask_q[0] == mask_prev_q[0]);
  a_ptr_hold1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prev_valid_q && !(use_prev_q && use_cls_prev_q) |-> mask_q[1] == mask_prev_q[1]);
  a_ptr_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prev_valid_q && use_prev_q |-> (use_cls_prev_q ? mask_q[1] : mask_q[0]) == mask_past_use_q);
  a_reload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reload_rule);
  a_grant_cls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> gnt_cls_o == ref_win);
  a_state_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_eq == '1);
  a_state_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cls_q == ref_cls_q);
  a_state_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_eq == '1);
  a_ref_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid_o == ref_valid && (!ref_valid || (gnt_q_o == ref_gnt &&
      gnt_onehot_o == (NUM_QUEUES'(1) << ref_gnt))));
  a_rd_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rd_q_i) < NUM_QUEUES |-> rd_credit_o == ref_credit_q[rd_q_i]);
  // In the cycle after a grant the granted queue reads the credit it was granted with, unless a
  // use of that queue fell in the grant cycle.
  a_rd_grant_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid && !(use_i && use_q_i == ref_gnt) ##1 rd_q_i == $past(
      ref_gnt
  ) |-> rd_credit_o == $past(
      ref_gnt_credit
  ) && rd_credit_o != '0);
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_onehot_o));
  a_grant_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_onehot_o & ~req_i) == '0);
  a_grant_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid_o |-> ref_cls_q[gnt_q_o] == ref_win);
  a_grant_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_valid |-> ref_gnt_credit != '0);
  a_credit_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_max);
endmodule : amp_qm_wrr_arb_chk
