// amp_qm_fetch_arb: choice of the queue that fetches next (register map, "Queue QoS").
// req_i holds the queues that may start a fetch in this cycle (eligible and not already in the
// fetch pipeline), busy_i the eligible queues in fetch stages B, C and D. The grant is
// combinational: gnt_valid_o with the queue index gnt_q_o and its class gnt_cls_o; it enters
// stage B in the same cycle. The granted queue's credit (the most descriptors the fetch may
// take) is read in the next cycle, stage B, as rd_credit_o for rd_q_i, so the credit
// multiplexer is not behind the grant. Strict priority between the two classes, weighted round
// robin with WEIGHT + 1 credits per round inside a class (amp_qm_wrr_arb); a fetch issued in
// stage C (use_i, with the class of its grant) uses one credit per descriptor and moves the
// class's round-robin pointer past its queue; a grant dropped in C moves nothing. With one class
// and WEIGHT 0 everywhere it is a plain round robin: a requesting queue waits for at most
// NUM_QUEUES - 1 issued fetches of other queues.
module amp_qm_fetch_arb
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned CRED_W     = QCTRL_WEIGHT_W + 1
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // Requests, queues in the pipeline, QCTRL.CLASS and QCTRL.WEIGHT
  input  logic [NUM_QUEUES-1:0]                     req_i,
  input  logic [NUM_QUEUES-1:0]                     busy_i,
  input  logic [NUM_QUEUES-1:0]                     class_i,
  input  logic [NUM_QUEUES-1:0][QCTRL_WEIGHT_W-1:0] weight_i,
  // Grant, into stage B in the cycle it is given
  output logic                                      gnt_valid_o,
  output logic [    QIDX_W-1:0]                     gnt_q_o,
  output logic [NUM_QUEUES-1:0]                     gnt_onehot_o,
  output logic                                      gnt_cls_o,
  // Credit of the queue in stage B (its grant's credit, after that grant's reload)
  input  logic [    QIDX_W-1:0]                     rd_q_i,
  output logic [    CRED_W-1:0]                     rd_credit_o,
  // Fetch issued: descriptors taken from the queue's credit, pointer of the grant's class
  input  logic                                      use_i,
  input  logic [    QIDX_W-1:0]                     use_q_i,
  input  logic [           2:0]                     use_n_i,
  input  logic                                      use_cls_i
);
  // Parameter checks at elaboration
  if (NUM_QUEUES < 1) begin : g_check_queues
    $error("amp_qm_fetch_arb: NUM_QUEUES must be at least 1");
  end

  logic [NUM_QUEUES-1:0] gnt_onehot;

  amp_qm_wrr_arb #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_wrr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (req_i),
    .busy_i      (busy_i),
    .class_i     (class_i),
    .weight_i    (weight_i),
    .gnt_valid_o (gnt_valid_o),
    .gnt_q_o     (gnt_q_o),
    .gnt_onehot_o(gnt_onehot),
    .gnt_cls_o   (gnt_cls_o),
    .rd_q_i      (rd_q_i),
    .rd_credit_o (rd_credit_o),
    .use_i       (use_i),
    .use_q_i     (use_q_i),
    .use_n_i     (CRED_W'(use_n_i)),
    .use_cls_i   (use_cls_i)
  );

  assign gnt_onehot_o = gnt_onehot;
endmodule : amp_qm_fetch_arb
