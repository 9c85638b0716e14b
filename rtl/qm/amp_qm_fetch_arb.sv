// amp_qm_fetch_arb: choice of the queue that fetches next.
// req_i holds the queues that may start a fetch in this cycle (eligible and not already in the
// fetch pipeline). The grant is combinational: gnt_valid_o with the queue index gnt_q_o, and it
// is taken in the same cycle (the fetch pipeline always accepts a grant). Round robin: the
// priority moves past the granted queue, so a requesting queue waits for at most NUM_QUEUES - 1
// grants of other queues. Priority classes and weights are added inside this module.
module amp_qm_fetch_arb #(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // Requests
  input  logic [NUM_QUEUES-1:0] req_i,
  // Grant, taken in the cycle it is given
  output logic                  gnt_valid_o,
  output logic [    QIDX_W-1:0] gnt_q_o
);
  // Parameter checks at elaboration
  if (NUM_QUEUES < 1) begin : g_check_queues
    $error("amp_qm_fetch_arb: NUM_QUEUES must be at least 1");
  end

  logic [NUM_QUEUES-1:0] gnt_onehot;

  amp_rr_arb #(
    .N(NUM_QUEUES)
  ) u_rr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (gnt_valid_o),
    .gnt_o      (gnt_onehot),
    .gnt_idx_o  (gnt_q_o),
    .gnt_valid_o(gnt_valid_o)
  );
endmodule : amp_qm_fetch_arb
