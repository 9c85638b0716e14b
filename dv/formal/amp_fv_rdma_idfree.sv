// amp_fv_rdma_idfree: formal harness of the read DMA's ID free list and credit pool
// (amp_rdma_idfree; SymbiYosys, rdma_idfree.sby). Written from the read DMA page ("Parameters",
// "amp_rdma_issue and amp_rdma_idfree") and the module header. Ghost: the owner of every ID,
// taken at an allocation and given back two cycles after the port's release (the release is
// registered, then the ID is free). Environment (assumed, the issue logic's and return
// control's side): an allocation only while an ID is offered and the port has a credit; a port
// releases only an ID it holds and has not released yet. Small parameters: 3 ports, 6 IDs,
// minimums 1, 2, 0 and caps 3, 3, 2 (pool 3; a port without a minimum, a cap below the
// minimum plus the pool, a cap at it). pool_hold_i is free.
// Properties (SVA twins in amp_rdma_idfree_sva): f_lowest_free (alloc_id_o is the lowest ID no
// port holds, alloc_avail_o whether there is one), f_credit_rule (credit_ok_o is the page's rule
// on the ghost's counts), f_within_cap, f_shared_within_pool, f_credit_finds_id (a port with a
// credit finds a free ID).
module amp_fv_rdma_idfree #(
  parameter  int unsigned NUM_PORTS   = 3,
  parameter  int unsigned OUTSTANDING = 6,
  localparam int unsigned PORT_W      = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned ID_W        = 6
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 alloc_i,
  input logic [   PORT_W-1:0] alloc_port_i,
  input logic [NUM_PORTS-1:0] free_valid_i,
  input logic [     ID_W-1:0] free_id_i   [NUM_PORTS],
  input logic [NUM_PORTS-1:0] pool_hold_i
);
  localparam int unsigned PORT_MIN[NUM_PORTS] = '{1, 2, 0};
  localparam int unsigned PORT_CAP[NUM_PORTS] = '{3, 3, 2};
  localparam int unsigned POOL = 3;  // OUTSTANDING less the minimums
  localparam int unsigned OWN_W = $clog2(NUM_PORTS + 1);  // 0: free, p + 1: held by port p
  localparam int unsigned CNT_W = $clog2(OUTSTANDING + 1);

  logic            alloc_avail;
  logic [ID_W-1:0] alloc_id;
  logic            free_valid  [NUM_PORTS];
  logic            credit_ok   [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign free_valid[p] = free_valid_i[p];
  end

  amp_rdma_idfree #(
    .NUM_PORTS  (NUM_PORTS),
    .OUTSTANDING(OUTSTANDING),
    .PORT_MIN   (PORT_MIN),
    .PORT_CAP   (PORT_CAP)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_avail_o(alloc_avail),
    .alloc_id_o   (alloc_id),
    .alloc_i      (alloc_i),
    .alloc_port_i (alloc_port_i),
    .free_valid_i (free_valid),
    .free_id_i    (free_id_i),
    .pool_hold_i  (pool_hold_i),
    .credit_ok_o  (credit_ok)
  );

  logic f_init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
  end

  // Ghost: owner of each ID, released flag (between the release and the ID's return), and the
  // derived counts.
  logic [OWN_W-1:0] own_q[OUTSTANDING];
  logic [OUTSTANDING-1:0] ret_q;  // released last cycle: free again at the end of this one
  logic [CNT_W-1:0] cnt[NUM_PORTS];
  logic [CNT_W-1:0] shared;
  logic [ID_W-1:0] low_free;
  logic any_free;
  logic [NUM_PORTS-1:0] rule;
  logic [NUM_PORTS-1:0] credit;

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
          ret_q[free_id_i[p]] <= 1'b1;
        end
      end
      if (alloc_i && 32'(alloc_id) < OUTSTANDING) begin
        own_q[alloc_id] <= OWN_W'(alloc_port_i) + 1'b1;
      end
    end
  end

  always_comb begin
    shared = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cnt[p] = '0;
      for (int unsigned i = 0; i < OUTSTANDING; i++) begin
        cnt[p] += CNT_W'(own_q[i] == OWN_W'(p + 1));
      end
      if (32'(cnt[p]) > PORT_MIN[p]) begin
        shared += cnt[p] - CNT_W'(PORT_MIN[p]);
      end
    end
    any_free = 1'b0;
    low_free = '0;
    for (int i = OUTSTANDING - 1; i >= 0; i--) begin
      if (own_q[i] == '0) begin
        any_free = 1'b1;
        low_free = ID_W'(i);
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rule[p] = (32'(cnt[p]) < PORT_MIN[p]) ||
          ((32'(cnt[p]) < PORT_CAP[p]) && (32'(shared) < POOL) && !pool_hold_i[p]);
      credit[p] = credit_ok[p];
    end
  end

  // Environment
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && !f_init_q) begin
      if (alloc_i) begin
        assume (32'(alloc_port_i) < NUM_PORTS && alloc_avail && credit_ok[alloc_port_i]);
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (free_valid_i[p]) begin
          assume (32'(free_id_i[p]) < OUTSTANDING);
          assume (own_q[free_id_i[p]] == OWN_W'(p + 1) && !ret_q[free_id_i[p]]);
        end
      end
    end
  end

  // The free list's state against the ghost (the invariants that make the properties inductive):
  // the bitmap, the registered releases, the counters.
  logic [OUTSTANDING-1:0] ghost_free;
  logic [OUTSTANDING-1:0] dut_ret;
  logic [NUM_PORTS-1:0] cnt_ok;
  logic owners_ok;
  always_comb begin
    owners_ok = 1'b1;
    for (int unsigned i = 0; i < OUTSTANDING; i++) begin
      ghost_free[i] = (own_q[i] == '0);
      owners_ok &= (32'(own_q[i]) <= NUM_PORTS) && (!ret_q[i] || own_q[i] != '0);
    end
    dut_ret = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (u_dut.free_valid_q[p]) begin
        dut_ret[u_dut.free_id_q[p]] = 1'b1;
        owners_ok &= (32'(u_dut.free_id_q[p]) < OUTSTANDING) &&
            (own_q[u_dut.free_id_q[p]] == OWN_W'(p + 1));
      end
      cnt_ok[p] = (u_dut.in_use_q[p] == cnt[p]);
    end
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_state_map : assert (u_dut.free_map_q == ghost_free);
      f_state_release : assert (dut_ret == ret_q && owners_ok);
      f_state_counts : assert (cnt_ok == '1 && u_dut.shared_use_q == shared);
      f_lowest_free : assert (alloc_avail == any_free && (!any_free || alloc_id == low_free));
      f_credit_rule : assert (credit == rule);
      f_within_cap :
      assert (32'(cnt[0]) <= PORT_CAP[0] && 32'(cnt[1]) <= PORT_CAP[1] &&
                             32'(cnt[2]) <= PORT_CAP[2]);
      f_shared_within_pool : assert (32'(shared) <= POOL);
      f_credit_finds_id : assert (credit == '0 || alloc_avail);
    end
  end
endmodule : amp_fv_rdma_idfree
