// amp_rdma_idle_sva: checker of the read DMA's idle outputs against its credit counters, bound
// into amp_rdma (passive). A port that is idle holds no credit, except the one ID whose release
// is registered in that cycle (amp_rdma_idfree frees one cycle after the return control): a
// requester that waits for idle before it lets another port of its unit read (the inflate
// lane's read order, read DMA page "Read credits and waits") leaves that port every credit it
// held. Covers: a port idle in the cycle its last release is registered.
module amp_rdma_idle_sva #(
  parameter  int unsigned NUM_PORTS   = 4,
  parameter  int unsigned OUTSTANDING = 64,
  localparam int unsigned USE_W       = $clog2(OUTSTANDING + 1)
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic [NUM_PORTS-1:0] port_idle,
  input logic [    USE_W-1:0] in_use     [NUM_PORTS],
  input logic                 release_reg[NUM_PORTS]
);
  logic chk_off;

  assign chk_off = !rst_ni || ($realtime == 0.0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_idle_no_credit :
    assert property (@(posedge clk_i) disable iff (chk_off)
      port_idle[p] |-> (in_use[p] == '0) || ((in_use[p] == USE_W'(1)) && release_reg[p]));
    c_idle_release :
    cover property (@(posedge clk_i) disable iff (chk_off)
      port_idle[p] && (in_use[p] == USE_W'(1)) && release_reg[p]);
  end
endmodule : amp_rdma_idle_sva
