// amp_ram_1p_chk: checker bound to every amp_ram_1p. No user access while the debug port is
// used, and addresses in range. The RAM has no reset: the first cycles are not checked.
module amp_ram_1p_chk #(
  parameter  int unsigned DEPTH  = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk_i,
  // User port
  input logic              req_i,
  input logic [ADDR_W-1:0] addr_i,
  // Debug read port
  input logic              dbg_req_i,
  input logic [ADDR_W-1:0] dbg_addr_i
);
  // The RAM has no reset and its users are random before their reset takes effect: the checks
  // start on the third clock edge. This checker-only flag has an initial value.
  logic [1:0] warm_q;
  logic       active;

  initial warm_q = '0;

  always @(posedge clk_i) begin
    warm_q <= {warm_q[0], 1'b1};
  end

  assign active = warm_q[1];

  a_no_user_in_debug :
  assert property (@(posedge clk_i) disable iff (!active) dbg_req_i |-> !req_i);

  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!active) req_i |-> 32'(addr_i) < DEPTH);

  a_dbg_addr_range :
  assert property (@(posedge clk_i) disable iff (!active) dbg_req_i |-> 32'(dbg_addr_i) < DEPTH);
endmodule : amp_ram_1p_chk
