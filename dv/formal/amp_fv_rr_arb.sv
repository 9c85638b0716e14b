// amp_fv_rr_arb: formal harness of amp_rr_arb (SymbiYosys, rr_arb.sby), used as the table
// builder's request arbiter (advance = a request taken) and elsewhere. Written from the cell's
// header and the table builder page ("Requests and arbitration"): the grant is one-hot or zero,
// only to a requester, given whenever one requests, gnt_idx_o names it, it is the first
// requester at or after the priority pointer (a reference pointer that moves past each used
// grant), and a requester that keeps requesting sees at most N-1 used grants to others. Inputs
// (requests, advance) free; reset in the first cycle and at any later time.
// Properties (SVA twins in amp_rr_arb_chk): f_onehot, f_grant_requester, f_grant_any,
// f_grant_valid, f_grant_index, f_rr_pick, f_bounded_wait.
module amp_fv_rr_arb #(
  parameter  int unsigned N     = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic [N-1:0] req_i,
  input logic         advance_i
);
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;

  amp_rr_arb #(
    .N(N)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (advance_i),
    .gnt_o      (gnt),
    .gnt_idx_o  (gnt_idx),
    .gnt_valid_o(gnt_valid)
  );

  logic f_init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
  end
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
  end

  // Reference pointer: the requester after the last used grant (0 after reset), and the first
  // requester at or after it.
  logic [IDX_W-1:0] ptr_q;
  logic [    N-1:0] pick;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (advance_i && gnt_valid) begin
      ptr_q <= (32'(gnt_idx) == N - 1) ? '0 : gnt_idx + 1'b1;
    end
  end
  always_comb begin
    pick = '0;
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned j;
      j = (32'(ptr_q) + k) % N;
      if (pick == '0 && req_i[j]) begin
        pick[j] = 1'b1;
      end
    end
  end

  // Used grants to others while requester i keeps requesting
  logic [WAIT_W-1:0] wait_q  [N];
  logic [     N-1:0] wait_ok;
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i]) begin
        wait_q[i] <= '0;
      end else if (advance_i && gnt[i]) begin
        wait_q[i] <= '0;
      end else if (advance_i && gnt_valid && (wait_q[i] < WAIT_W'(N))) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end
    assign wait_ok[i] = (wait_q[i] < WAIT_W'(N));
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      f_grant_requester : assert ((gnt & ~req_i) == '0);
      f_grant_any : assert (req_i == '0 || gnt != '0);
      f_grant_valid : assert (gnt_valid == (req_i != '0));
      f_grant_index : assert (!gnt_valid || gnt[gnt_idx]);
      f_rr_pick : assert (gnt == pick);
      f_bounded_wait : assert (wait_ok == '1);
    end
  end
endmodule : amp_fv_rr_arb
