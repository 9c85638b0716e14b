// amp_fv_qm_wrr_arb: formal harness of the queue manager's class and weighted round-robin
// arbiter (amp_qm_wrr_arb; SymbiYosys, qm_wrr_arb.sby). The reference is the register map's
// rule ("Queue QoS") as the queue manager page details it ("Fetch arbitration"), written here as
// plain loops: per queue a credit (0 .. 16) and the class taken at its last reload, per class a
// round-robin pointer (the queue after the last grant); class 1 wins when a queue of class 1
// requests; a reload of the winning class when it has a request and none of its requesting or
// busy queues has credit; the grant is the first requesting queue of the class with credit (all
// of them on a reload) at or after the pointer; the grant's credit is the reloaded one on a
// reload; a grant moves no pointer: a use (a grant the queue manager took) takes n credits,
// saturating at 0, and moves the pointer of the class it names past its queue. Inputs free
// (requests, busy, classes, weights, uses with their queue and class); reset in the first cycle
// and at any later time. 4 and 5 queues.
// Properties (SVA twins in amp_qm_wrr_arb_chk): f_ref_grant (grant, index and credit equal the
// reference's), f_onehot, f_grant_requester, f_grant_class, f_grant_cls (the class output),
// f_grant_credit, f_credit_max; f_ptr_hold (a class's pointer moves only in the cycle after a
// use of that class), f_ptr_use (after a use the pointer is past the used queue), f_reload
// (a reload exactly when the winning class has a request and no requesting or busy queue of it
// has credit, from the arbiter's own state); the arbiter's state equal to the reference's
// (f_state_*, the inductive invariants).
module amp_fv_qm_wrr_arb #(
  parameter  int unsigned NUM_QUEUES = 4,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned WEIGHT_W   = 4,
  localparam int unsigned CRED_W     = WEIGHT_W + 1
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic [NUM_QUEUES-1:0]               req_i,
  input logic [NUM_QUEUES-1:0]               busy_i,
  input logic [NUM_QUEUES-1:0]               class_i,
  input logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight_i,
  input logic                                use_i,
  input logic [    QIDX_W-1:0]               use_q_i,
  input logic [    CRED_W-1:0]               use_n_i,
  input logic                                use_cls_i,
  input logic [    QIDX_W-1:0]               rd_q_i
);
  logic                  gnt_valid;
  logic [    QIDX_W-1:0] gnt_q;
  logic [NUM_QUEUES-1:0] gnt_onehot;
  logic                  gnt_cls;
  logic [    CRED_W-1:0] rd_credit;

  amp_qm_wrr_arb #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (req_i),
    .busy_i      (busy_i),
    .class_i     (class_i),
    .weight_i    (weight_i),
    .gnt_valid_o (gnt_valid),
    .gnt_q_o     (gnt_q),
    .gnt_onehot_o(gnt_onehot),
    .gnt_cls_o   (gnt_cls),
    .rd_q_i      (rd_q_i),
    .rd_credit_o (rd_credit),
    .use_i       (use_i),
    .use_q_i     (use_q_i),
    .use_n_i     (use_n_i),
    .use_cls_i   (use_cls_i)
  );

  logic f_init_q = 1'b1;
  logic f_rst_prev_q = 1'b1;  // reset in the previous cycle
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
    f_rst_prev_q <= !rst_ni;
  end
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
    // The credit read port names a queue of the arbiter (the queue manager reads a granted one).
    assume (32'(rd_q_i) < NUM_QUEUES);
  end

  // Reference
  logic [NUM_QUEUES-1:0][CRED_W-1:0] ref_credit_q;
  logic [NUM_QUEUES-1:0] ref_cls_q;
  logic [1:0][QIDX_W-1:0] ref_ptr_q;
  logic ref_win;
  logic ref_reload;
  logic ref_valid;
  logic [QIDX_W-1:0] ref_gnt;
  logic [CRED_W-1:0] ref_gnt_credit;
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
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        ref_credit_q[q] <= '0;
      end
      ref_cls_q <= '0;
      ref_ptr_q[0] <= '0;
      ref_ptr_q[1] <= '0;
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

  // The arbiter's state against the reference: credits, classes, and each class's mask (the
  // queues at or after the pointer; no queue, or all, for pointer 0).
  logic [NUM_QUEUES-1:0] credit_eq;
  logic [1:0] mask_eq;
  logic credit_max;
  always_comb begin
    credit_max = 1'b1;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      credit_eq[q] = (u_dut.credit_q[q] == ref_credit_q[q]);
      credit_max &= (32'(ref_credit_q[q]) <= (1 << WEIGHT_W));
    end
    for (int unsigned c = 0; c < 2; c++) begin
      logic [NUM_QUEUES-1:0] m;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        m[q] = (q >= 32'(ref_ptr_q[c]));
      end
      mask_eq[c] = (u_dut.mask_q[c] == m) || (ref_ptr_q[c] == '0 && u_dut.mask_q[c] == '0);
    end
  end

  // The pointer rule on the arbiter's own masks: unchanged without a use of the class; after a
  // use, the queues above the used one.
  logic [NUM_QUEUES-1:0] mask_prev_q     [2];
  logic                  use_prev_q;
  logic                  use_cls_prev_q;
  logic [NUM_QUEUES-1:0] mask_past_use_q;
  logic [NUM_QUEUES-1:0] mask_past_use;
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      mask_past_use[q] = (q > 32'(use_q_i));
    end
  end
  always_ff @(posedge clk_i) begin
    mask_prev_q[0]  <= u_dut.mask_q[0];
    mask_prev_q[1]  <= u_dut.mask_q[1];
    use_prev_q      <= use_i;
    use_cls_prev_q  <= use_cls_i;
    mask_past_use_q <= mask_past_use;
  end
  logic [1:0] ptr_hold;
  logic       ptr_use;
  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      ptr_hold[c] = (use_prev_q && 32'(use_cls_prev_q) == c) || (u_dut.mask_q[c] == mask_prev_q[c]);
    end
    ptr_use = !use_prev_q || (u_dut.mask_q[use_cls_prev_q] == mask_past_use_q);
  end

  // The reload rule on the arbiter's own state: the winning class (class 1 when a requesting
  // queue's class is 1), its requests, and its requesting or busy queues with credit.
  logic reload_rule;
  always_comb begin
    logic win;
    logic any_req;
    logic any_credit;
    win = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      win |= req_i[q] && u_dut.cls_q[q];
    end
    any_req = 1'b0;
    any_credit = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (u_dut.cls_q[q] == win) begin
        any_req |= req_i[q];
        any_credit |= (req_i[q] || busy_i[q]) && (u_dut.credit_q[q] != '0);
      end
    end
    reload_rule = (u_dut.reload == (any_req && !any_credit));
  end

  // The last grant: its queue, its credit, and whether a use of that queue fell in its cycle
  // (the arbiter's rd_credit_o then gives that credit in the next cycle).
  logic              prev_valid_q;
  logic [QIDX_W-1:0] prev_q_q;
  logic [CRED_W-1:0] prev_credit_q;
  logic              prev_use_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= ref_valid;
    end
    prev_q_q      <= ref_gnt;
    prev_credit_q <= ref_gnt_credit;
    prev_use_q    <= use_i && use_q_i == ref_gnt;
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_state_credit : assert (credit_eq == '1);
      f_state_class : assert (u_dut.cls_q == ref_cls_q);
      f_state_mask :
      assert (mask_eq == '1 && 32'(ref_ptr_q[0]) < NUM_QUEUES && 32'(ref_ptr_q[1]) < NUM_QUEUES);
      f_ref_grant :
      assert (gnt_valid == ref_valid && (!ref_valid || (gnt_q == ref_gnt &&
                            gnt_onehot == (NUM_QUEUES'(1) << ref_gnt))));
      f_rd_credit : assert (rd_credit == ref_credit_q[rd_q_i]);
      f_rd_grant_credit :
      assert (!(prev_valid_q && rd_q_i == prev_q_q && !prev_use_q) ||
              (rd_credit == prev_credit_q && rd_credit != '0));
      f_onehot : assert ((gnt_onehot & (gnt_onehot - 1'b1)) == '0);
      f_grant_requester : assert ((gnt_onehot & ~req_i) == '0);
      f_grant_class : assert (!gnt_valid || ref_cls_q[gnt_q] == ref_win);
      f_grant_cls : assert (!gnt_valid || gnt_cls == ref_win);
      f_grant_credit : assert (!ref_valid || ref_gnt_credit != '0);
      f_credit_max : assert (credit_max);
      f_reload : assert (reload_rule);
    end
    // The previous cycle's registers are valid after one cycle out of reset.
    if (rst_ni && !f_init_q && !f_rst_prev_q) begin
      f_ptr_hold : assert (ptr_hold == '1);
      f_ptr_use : assert (ptr_use);
    end
  end
endmodule : amp_fv_qm_wrr_arb
