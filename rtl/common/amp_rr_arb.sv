// amp_rr_arb: round-robin arbiter of N requesters. Combinational grant: gnt_o is one-hot (or
// zero when nothing requests) and picks the first requester at or after the priority pointer.
// The pointer moves past the granted requester when advance_i is high (the grant was used), so
// a requester that keeps requesting waits for at most N-1 others.
module amp_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [    N-1:0] req_i,
  input  logic             advance_i,
  output logic [    N-1:0] gnt_o,
  output logic [IDX_W-1:0] gnt_idx_o,
  output logic             gnt_valid_o
);
  // Parameter checks at elaboration
  if (N < 1) begin : g_param_check0
    $error("amp_rr_arb: N must be at least 1");
  end

  logic [N-1:0] mask_q;  // requesters at or after the pointer
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_unmasked;
  logic [N-1:0] gnt_shl;

  assign req_masked = req_i & mask_q;

  // Lowest set bit of each vector: x & -x.
  assign gnt_masked = req_masked & (~req_masked + 1'b1);
  assign gnt_unmasked = req_i & (~req_i + 1'b1);
  assign gnt_o = (req_masked != '0) ? gnt_masked : gnt_unmasked;
  assign gnt_valid_o = (req_i != '0);
  if (N > 1) begin : g_shl
    assign gnt_shl = {gnt_o[N-2:0], 1'b0};
  end else begin : g_shl_one
    assign gnt_shl = 1'b0;
  end

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IDX_W'(i);
      end
    end
  end

  // Next mask: every requester above the granted one (empty after the last, which wraps).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= ~(gnt_shl - 1'b1);
    end
  end
endmodule : amp_rr_arb
