// amp_rr_arb_chk: checker bound to every amp_rr_arb. The grant is one-hot or zero, goes only to
// a requester, is given whenever one requests, matches gnt_idx_o, and a requester that keeps
// requesting sees at most N-1 used grants to others before its own, and the grant is the first
// requester at or after a reference pointer that moves past each used grant. These are the SVA
// twins of the formal proof dv/formal/rr_arb.sby.
module amp_rr_arb_chk #(
  parameter  int unsigned N     = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic             clk_i,
  input logic             rst_ni,
  // Arbiter ports
  input logic [    N-1:0] req_i,
  input logic             advance_i,
  input logic [    N-1:0] gnt_o,
  input logic [IDX_W-1:0] gnt_idx_o,
  input logic             gnt_valid_o
);
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [WAIT_W-1:0] wait_q[N];

  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_grant_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_grant_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0));

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o == (req_i != '0));

  a_grant_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> gnt_o[gnt_idx_o]);

  // Used grants to others while requester i keeps requesting.
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i]) begin
        wait_q[i] <= '0;
      end else if (advance_i && gnt_o[i]) begin
        wait_q[i] <= '0;
      end else if (advance_i && gnt_valid_o && (wait_q[i] < WAIT_W'(N))) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[i] < WAIT_W'(N));
  end

  // Reference pointer: the requester after the last used grant (0 after reset).
  logic [IDX_W-1:0] ptr_q;
  logic [    N-1:0] pick;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (advance_i && gnt_valid_o) begin
      ptr_q <= (32'(gnt_idx_o) == N - 1) ? '0 : gnt_idx_o + 1'b1;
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

  a_rr_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o == pick);
endmodule : amp_rr_arb_chk
