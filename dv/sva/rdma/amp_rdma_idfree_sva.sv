// amp_rdma_idfree_sva: checker of the read DMA's ID free list and shared credit pool (bound to
// amp_rdma_idfree). An allocation takes a free ID for a port with a credit; a release returns an
// allocated ID, never one ID twice in a cycle; a port's credits stay within its cap; the shared
// credits in use equal the sum of the ports' use above their minimums and stay within the pool
// (OUTSTANDING less the minimums); a port below its minimum always has a credit; IDs held and
// free IDs add up to OUTSTANDING. Covers: a port at its cap, a port above its minimum, the pool
// fully in use, a port at its minimum with the pool full.
// On a ghost owner of every ID (taken at an allocation, given back two cycles after the port's
// release), the SVA twins of the formal proof dv/formal/rdma_idfree.sby: a port releases only an
// ID it holds and has not released yet; alloc_id_o is the lowest ID no port holds and
// alloc_avail_o whether there is one; the bitmap is the ghost's; credit_ok_o is the page's rule
// on the ghost's counts; a port with a credit finds a free ID.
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
  input logic [      USE_W-1:0] shared_use_q,
  input logic                   free_valid_i [NUM_PORTS],
  input logic [            5:0] free_id_i    [NUM_PORTS],
  input logic [  NUM_PORTS-1:0] pool_hold_i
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

  // Ghost owner of each ID (0 free, p + 1 held by port p) and the IDs released last cycle.
  localparam int unsigned OWN_W = $clog2(NUM_PORTS + 1);

  logic        [      OWN_W-1:0] own_q      [OUTSTANDING];
  logic        [OUTSTANDING-1:0] ret_q;
  logic        [OUTSTANDING-1:0] ghost_free;
  int unsigned                   g_cnt      [  NUM_PORTS];
  int unsigned                   g_shared;
  logic        [  NUM_PORTS-1:0] g_rule;
  logic        [  NUM_PORTS-1:0] credit_vec;
  logic        [            5:0] g_low_free;
  logic        [  NUM_PORTS-1:0] free_owned;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < OUTSTANDING; i++) begin
        own_q[i] <= '0;
      end
      ret_q <= '0;
    end else begin
      ret_q <= '0;
      for (int unsigned i = 0; i < OUTSTANDING; i++) begin
        if (ret_q[i]) begin
          own_q[i] <= '0;
        end
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (free_valid_i[p] && 32'(free_id_i[p]) < OUTSTANDING) begin
          ret_q[IDX_W'(free_id_i[p])] <= 1'b1;
        end
      end
      if (alloc_i && 32'(alloc_id_o) < OUTSTANDING) begin
        own_q[IDX_W'(alloc_id_o)] <= OWN_W'(alloc_port_i) + 1'b1;
      end
    end
  end

  always_comb begin
    g_shared = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      g_cnt[p] = 0;
      for (int unsigned i = 0; i < OUTSTANDING; i++) begin
        g_cnt[p] += 32'(own_q[i] == OWN_W'(p + 1));
      end
      if (g_cnt[p] > PORT_MIN[p]) begin
        g_shared += g_cnt[p] - PORT_MIN[p];
      end
    end
    g_low_free = '0;
    for (int i = OUTSTANDING - 1; i >= 0; i--) begin
      ghost_free[i] = (own_q[i] == '0);
      if (own_q[i] == '0) begin
        g_low_free = 6'(i);
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      g_rule[p] = (g_cnt[p] < PORT_MIN[p]) ||
          ((g_cnt[p] < PORT_CAP[p]) && (g_shared < POOL) && !pool_hold_i[p]);
      credit_vec[p] = credit_ok_o[p];
      free_owned[p] = !free_valid_i[p] || (32'(free_id_i[p]) < OUTSTANDING &&
          own_q[IDX_W'(free_id_i[p])] == OWN_W'(p + 1) && !ret_q[IDX_W'(free_id_i[p])]);
    end
  end

  a_free_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_owned == '1);
  a_lowest_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_avail_o == (ghost_free != '0) && (!alloc_avail_o || alloc_id_o == g_low_free));
  a_map_ghost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_map_q == ghost_free);
  a_credit_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_vec == g_rule);
  a_credit_finds_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_vec != '0 |-> alloc_avail_o);

  c_pool_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) POOL > 0 && int'(shared_use_q) == POOL);
endmodule : amp_rdma_idfree_sva
