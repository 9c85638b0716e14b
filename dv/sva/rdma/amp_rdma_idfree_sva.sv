// amp_rdma_idfree_sva: checker of the read DMA's ID free list and shared credit pool (bound to
// amp_rdma_idfree). An allocation takes a free ID for a port with a credit; a release returns an
// allocated ID, never one ID twice in a cycle; a port's credits stay within its cap; the shared
// credits in use equal the sum of the ports' use above their minimums and stay within the pool
// (OUTSTANDING less the minimums); a port below its minimum always has a credit; IDs held and
// free IDs add up to OUTSTANDING. Covers: a port at its cap, a port above its minimum, the pool
// fully in use, a port at its minimum with the pool full.
module amp_rdma_idfree_sva #(
  parameter  int unsigned NUM_PORTS              = 4,
  parameter  int unsigned OUTSTANDING            = 64,
  parameter  int unsigned PORT_MIN   [NUM_PORTS] = '{default: OUTSTANDING / NUM_PORTS},
  parameter  int unsigned PORT_CAP   [NUM_PORTS] = '{default: OUTSTANDING / NUM_PORTS},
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
  input logic [      USE_W-1:0] in_use_q     [NUM_PORTS],
  input logic [      USE_W-1:0] shared_use_q
);
  function automatic int unsigned pool_size();
    int unsigned s = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      s += PORT_MIN[p];
    end
    return (s < OUTSTANDING) ? OUTSTANDING - s : 0;
  endfunction

  localparam int unsigned POOL = pool_size();

  int unsigned used_sum;
  int unsigned free_sum;
  int unsigned above_min_sum;
  logic        double_free;

  always_comb begin
    used_sum = 0;
    above_min_sum = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      used_sum += int'(in_use_q[p]);
      if (int'(in_use_q[p]) > PORT_MIN[p]) begin
        above_min_sum += int'(in_use_q[p]) - PORT_MIN[p];
      end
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
  a_shared_is_sum_above_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(shared_use_q) == above_min_sum);
  a_shared_within_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(shared_use_q) <= POOL);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_free_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_valid_q[p] |-> 32'(free_id_q[p]) < OUTSTANDING &&
        !free_map_q[IDX_W'(free_id_q[p])] && in_use_q[p] != '0);
    a_credit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[p] <= USE_W'(PORT_CAP[p]));
    // The reserved minimum: a port below it may always allocate.
    a_min_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(in_use_q[p]) < PORT_MIN[p] |-> credit_ok_o[p]);
    // A port at its cap, or above its minimum with the pool full, may not allocate.
    a_cap_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (int'(in_use_q[p]) >= PORT_CAP[p] ||
         (int'(in_use_q[p]) >= PORT_MIN[p] && int'(shared_use_q) >= POOL)) |-> !credit_ok_o[p]);
    c_at_cap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) in_use_q[p] == USE_W'(PORT_CAP[p]));
    c_above_min :
    cover property (@(posedge clk_i) disable iff (!rst_ni) int'(in_use_q[p]) > PORT_MIN[p]);
    c_min_with_pool_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        POOL > 0 && int'(shared_use_q) == POOL && int'(in_use_q[p]) == PORT_MIN[p]);
  end

  c_pool_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) POOL > 0 && int'(shared_use_q) == POOL);
endmodule : amp_rdma_idfree_sva
