// amp_rdma_idfree_sva: checker of the read DMA's ID free list and per-port burst credits (bound
// to amp_rdma_idfree). An allocation takes a free ID for a port with a credit; a release returns
// an allocated ID, never one ID twice in a cycle; credit counters stay within the port's share;
// IDs held by the ports and free IDs always add up to OUTSTANDING. Covers: a port reaches its
// share; all shares in use at once.
module amp_rdma_idfree_sva #(
  parameter  int unsigned NUM_PORTS              = 4,
  parameter  int unsigned OUTSTANDING            = 64,
  parameter  int unsigned PORT_BURSTS[NUM_PORTS] = '{default: OUTSTANDING / NUM_PORTS},
  localparam int unsigned PORT_W                 = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned USE_W                  = $clog2(OUTSTANDING + 1),
  localparam int unsigned IDX_W                  = (OUTSTANDING > 1) ? $clog2(OUTSTANDING) : 1
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   alloc_i,
  input logic [            5:0] alloc_id_o,
  input logic [     PORT_W-1:0] alloc_port_i,
  input logic                   alloc_avail_o,
  input logic                   credit_ok_o  [NUM_PORTS],
  input logic [OUTSTANDING-1:0] free_map_q,
  input logic                   free_valid_q [NUM_PORTS],
  input logic [            5:0] free_id_q    [NUM_PORTS],
  input logic [      USE_W-1:0] in_use_q     [NUM_PORTS]
);
  function automatic int unsigned share_sum();
    int unsigned s = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      s += PORT_BURSTS[p];
    end
    return s;
  endfunction

  int unsigned used_sum;
  int unsigned free_sum;
  logic        double_free;

  always_comb begin
    used_sum = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      used_sum += int'(in_use_q[p]);
    end
    free_sum = 0;
    for (int unsigned i = 0; i < OUTSTANDING; i++) begin
      free_sum += int'(free_map_q[i]);
    end
    double_free = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned q = p + 1; q < NUM_PORTS; q++) begin
        if (free_valid_q[p] && free_valid_q[q] && free_id_q[p] == free_id_q[q]) begin
          double_free = 1'b1;
        end
      end
    end
  end

  a_alloc_free_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> alloc_avail_o && 32'(alloc_id_o) < OUTSTANDING &&
      free_map_q[IDX_W'(alloc_id_o)]);
  a_alloc_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> credit_ok_o[alloc_port_i]);
  a_no_double_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !double_free);
  a_ids_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_sum + free_sum == OUTSTANDING);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_free_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_valid_q[p] |-> 32'(free_id_q[p]) < OUTSTANDING &&
        !free_map_q[IDX_W'(free_id_q[p])] && in_use_q[p] != '0);
    a_credit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[p] <= USE_W'(PORT_BURSTS[p]));
    c_share_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[p] == USE_W'(PORT_BURSTS[p]));
  end

  c_all_shares_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) used_sum == share_sum());
endmodule : amp_rdma_idfree_sva
