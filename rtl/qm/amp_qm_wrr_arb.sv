// amp_qm_wrr_arb: queue QoS arbiter of the queue manager (register map, "Queue QoS"), used by
// descriptor fetch and by dispatch. Two classes with strict priority (class 1 wins); inside the
// winning class a weighted round robin: each queue holds WEIGHT + 1 credits per round, and the
// first requesting queue with credit at or after the class's round-robin pointer is granted.
// When no queue of the class that requests or is busy (granted, its use still pending) has
// credit, every queue of the class is reloaded in the same cycle, taking CLASS and WEIGHT as
// they are then. The grant is combinational, with its class (gnt_cls_o); the user may drop it.
// A grant that is used is reported later through use_i (fetch: issued in stage C; dispatch:
// taken in P3) with the queue, the credits it takes and the class of its grant: only then does
// that class's pointer move past the queue, so a dropped grant moves nothing. A busy queue with
// credit blocks the reload, so the use always applies to the credit the queue was granted with.
// rd_credit_o is the credit of queue rd_q_i from the register: in the cycle after a grant it is
// the granted queue's credit (after that grant's reload), as long as no use of that queue fell
// in the grant cycle. Timing: one stage; the lowest-set-bit picks share log-depth prefix ORs (6
// levels for 64 queues), the grant index is an OR of the one-hot grant and the pointer is
// loaded from a decode of the registered use index, so no carry chain runs across the vector.
module amp_qm_wrr_arb #(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned WEIGHT_W   = 4,
  localparam int unsigned CRED_W     = WEIGHT_W + 1
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Requests, busy queues and their QCTRL.CLASS and QCTRL.WEIGHT
  input  logic [NUM_QUEUES-1:0]               req_i,
  input  logic [NUM_QUEUES-1:0]               busy_i,
  input  logic [NUM_QUEUES-1:0]               class_i,
  input  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight_i,
  // Grant, with the winning class (used or dropped by the user later)
  output logic                                gnt_valid_o,
  output logic [    QIDX_W-1:0]               gnt_q_o,
  output logic [NUM_QUEUES-1:0]               gnt_onehot_o,
  output logic                                gnt_cls_o,
  // Credit of a queue, from the register (read in the cycle after its grant)
  input  logic [    QIDX_W-1:0]               rd_q_i,
  output logic [    CRED_W-1:0]               rd_credit_o,
  // Use of an earlier grant: its credits, and the pointer of its grant's class past its queue
  input  logic                                use_i,
  input  logic [    QIDX_W-1:0]               use_q_i,
  input  logic [    CRED_W-1:0]               use_n_i,
  input  logic                                use_cls_i
);
  // Parameter checks at elaboration
  if (NUM_QUEUES < 1 || NUM_QUEUES > 64) begin : g_check_queues
    $error("amp_qm_wrr_arb: NUM_QUEUES must be 1 to 64");
  end

  localparam int unsigned NUM_CLASSES = 2;

  logic [NUM_QUEUES-1:0][CRED_W-1:0] credit_q;
  logic [NUM_QUEUES-1:0][CRED_W-1:0] credit_d;
  logic [NUM_QUEUES-1:0] cls_q;  // class as taken at the queue's last reload
  logic [NUM_QUEUES-1:0] cls_d;
  logic [NUM_QUEUES-1:0] mask_q[NUM_CLASSES];  // at or after the pointer
  logic [NUM_QUEUES-1:0] has_credit;
  logic win_cls;
  logic [NUM_QUEUES-1:0] in_cls;
  logic [NUM_QUEUES-1:0] cls_req;
  logic reload;
  logic [NUM_QUEUES-1:0] cand;
  logic [NUM_QUEUES-1:0] cand_masked;
  logic [NUM_QUEUES-1:0] por_masked;
  logic [NUM_QUEUES-1:0] por_unmasked;
  logic [NUM_QUEUES-1:0] gnt_masked;
  logic [NUM_QUEUES-1:0] gnt_unmasked;
  logic [NUM_QUEUES-1:0] mask_use;

  // Bit i of the result is the OR of bits 0 .. i of x (log-depth, NUM_QUEUES <= 64).
  function automatic logic [NUM_QUEUES-1:0] prefix_or(input logic [NUM_QUEUES-1:0] x);
    logic [NUM_QUEUES-1:0] y;
    y = x;
    for (int unsigned k = 1; k < NUM_QUEUES; k = k * 2) begin
      y = y | (y << k);
    end
    return y;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Class, reload and candidates
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      has_credit[q] = (credit_q[q] != '0);
    end
  end

  assign win_cls = ((req_i & cls_q) != '0);
  assign in_cls = win_cls ? cls_q : ~cls_q;
  assign cls_req = req_i & in_cls;
  assign reload = (cls_req != '0) & (((req_i | busy_i) & in_cls & has_credit) == '0);
  assign cand = reload ? cls_req : (cls_req & has_credit);

  // ---------------------------------------------------------------------------------------------
  // Round robin inside the class: lowest candidate at or after the pointer, else lowest. The
  // lowest set bit of x is x & ~(prefix_or(x) << 1).
  // ---------------------------------------------------------------------------------------------
  assign cand_masked = cand & mask_q[win_cls];
  assign por_masked = prefix_or(cand_masked);
  assign por_unmasked = prefix_or(cand);
  assign gnt_masked = cand_masked & ~(por_masked << 1);
  assign gnt_unmasked = cand & ~(por_unmasked << 1);
  assign gnt_onehot_o = (cand_masked != '0) ? gnt_masked : gnt_unmasked;
  assign gnt_valid_o = (cand != '0);
  assign gnt_cls_o = win_cls;

  // The grant is one-hot or zero: its index is the OR of the granted queue's number (0 without
  // a grant).
  always_comb begin
    gnt_q_o = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      gnt_q_o = gnt_q_o | (gnt_onehot_o[q] ? QIDX_W'(q) : '0);
    end
  end

  assign rd_credit_o = credit_q[rd_q_i];

  // Pointer after a use: the queues above the used one (none after the last queue, so the next
  // grant of the class takes the lowest candidate). A constant compare per bit of a register.
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      mask_use[q] = (QIDX_W'(q) > use_q_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Credits: reload of the winning class, then the use (saturating at 0)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      logic [CRED_W-1:0] base;
      base = credit_q[q];
      cls_d[q] = cls_q[q];
      if (reload && in_cls[q]) begin
        base = CRED_W'(weight_i[q]) + 1'b1;
        cls_d[q] = class_i[q];
      end
      credit_d[q] = base;
      if (use_i && use_q_i == QIDX_W'(q)) begin
        credit_d[q] = (base > use_n_i) ? (base - use_n_i) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= '0;
      cls_q <= '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        mask_q[c] <= '1;
      end
    end else begin
      credit_q <= credit_d;
      cls_q <= cls_d;
      if (use_i) begin
        mask_q[use_cls_i] <= mask_use;
      end
    end
  end
endmodule : amp_qm_wrr_arb
