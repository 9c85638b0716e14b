// amp_rdma_idfree: AXI ID free list and per-port burst credits of the read DMA.
// The free list is a bitmap of OUTSTANDING IDs (reset: all free). alloc_id_o is the lowest free
// ID (combinational from the bitmap); alloc_i takes it for port alloc_port_i at the end of the
// cycle. Each port frees at most one ID per cycle (free_valid_i/free_id_i); frees are registered
// and take effect one cycle later, so a freed ID is offered again no earlier than two cycles
// after its release (margin for the reorder-buffer read of its last beat).
// Credits: in_use[p] counts the IDs held by port p, shared_use the IDs held above the ports'
// minimums. credit_ok_o[p]: in_use < PORT_MIN[p], or in_use < PORT_CAP[p] and shared_use below
// the pool (OUTSTANDING - sum of PORT_MIN), and the port's pool_hold_i is low (a requester that
// cannot use more data soon gives its shared credits back as it drains). At most OUTSTANDING
// IDs are ever held, so a port with a credit always finds a free ID. Counters are registered;
// credit_ok_o is combinational from them and pool_hold_i (a registered signal of the requester).
module amp_rdma_idfree
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_PORTS              = 4,
  parameter  int unsigned OUTSTANDING            = 64,
  parameter  int unsigned PORT_MIN   [NUM_PORTS] = '{default: OUTSTANDING / NUM_PORTS},
  parameter  int unsigned PORT_CAP   [NUM_PORTS] = '{default: OUTSTANDING / NUM_PORTS},
  localparam int unsigned PORT_W                 = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned USE_W                  = $clog2(OUTSTANDING + 1)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Allocation
  output logic                 alloc_avail_o,
  output logic [ AXI_ID_W-1:0] alloc_id_o,
  input  logic                 alloc_i,
  input  logic [   PORT_W-1:0] alloc_port_i,
  // Release, one per port and cycle
  input  logic                 free_valid_i [NUM_PORTS],
  input  logic [ AXI_ID_W-1:0] free_id_i    [NUM_PORTS],
  // Credits: no shared credit for a port while its hold is high
  input  logic [NUM_PORTS-1:0] pool_hold_i,
  output logic                 credit_ok_o  [NUM_PORTS]
);
  initial begin
    if (OUTSTANDING < 1 || OUTSTANDING > 64) $error("amp_rdma_idfree: OUTSTANDING 1..64");
  end

  localparam int unsigned IDX_W = (OUTSTANDING > 1) ? $clog2(OUTSTANDING) : 1;

  function automatic int unsigned pool_size();
    int unsigned s = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      s += PORT_MIN[p];
    end
    return (s < OUTSTANDING) ? OUTSTANDING - s : 0;
  endfunction

  localparam int unsigned POOL = pool_size();

  logic [OUTSTANDING-1:0] free_map_q;
  logic [OUTSTANDING-1:0] alloc_mask;
  logic [OUTSTANDING-1:0] release_mask;
  logic free_valid_q[NUM_PORTS];
  logic [AXI_ID_W-1:0] free_id_q[NUM_PORTS];
  logic [USE_W-1:0] in_use_q[NUM_PORTS];
  logic [USE_W-1:0] shared_use_q;
  logic [NUM_PORTS-1:0] alloc_port;  // this cycle's allocation, one-hot by port
  logic [NUM_PORTS-1:0] take_shared;  // this cycle's allocation is above the port's minimum
  logic [NUM_PORTS-1:0] give_shared;  // this cycle's release is above the port's minimum
  logic [USE_W-1:0] shared_inc;
  logic [USE_W-1:0] shared_dec;

  // Lowest free ID
  always_comb begin
    alloc_id_o = '0;
    for (int i = OUTSTANDING - 1; i >= 0; i--) begin
      if (free_map_q[i]) begin
        alloc_id_o = AXI_ID_W'(i);
      end
    end
  end

  assign alloc_avail_o = (free_map_q != '0);

  always_comb begin
    alloc_mask = '0;
    if (alloc_i) begin
      alloc_mask[IDX_W'(alloc_id_o)] = 1'b1;
    end
  end

  always_comb begin
    release_mask = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (free_valid_q[p]) begin
        release_mask[IDX_W'(free_id_q[p])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_map_q <= '1;
    end else begin
      free_map_q <= (free_map_q & ~alloc_mask) | release_mask;
    end
  end

  // Registered release
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        free_valid_q[p] <= 1'b0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        free_valid_q[p] <= free_valid_i[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (free_valid_i[p]) begin
        free_id_q[p] <= free_id_i[p];
      end
    end
  end

  // Per-port credit counters
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        in_use_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        in_use_q[p] <= in_use_q[p] + USE_W'(alloc_i && (alloc_port_i == PORT_W'(p))) -
            USE_W'(free_valid_q[p]);
      end
    end
  end

  // Shared credits: an allocation or a release of port p moves a shared credit when the port's
  // count is above its minimum after the allocation, or before the release. With both in one
  // cycle the count of the port does not change, and neither does its shared use.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      alloc_port[p]  = alloc_i && (alloc_port_i == PORT_W'(p));
      take_shared[p] = alloc_port[p] & ~free_valid_q[p] & (in_use_q[p] >= USE_W'(PORT_MIN[p]));
      give_shared[p] = free_valid_q[p] & ~alloc_port[p] & (in_use_q[p] > USE_W'(PORT_MIN[p]));
    end
  end

  always_comb begin
    shared_inc = '0;
    shared_dec = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      shared_inc = shared_inc + USE_W'(take_shared[p]);
      shared_dec = shared_dec + USE_W'(give_shared[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shared_use_q <= '0;
    end else begin
      shared_use_q <= shared_use_q + shared_inc - shared_dec;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      credit_ok_o[p] = (in_use_q[p] < USE_W'(PORT_MIN[p])) |
          ((in_use_q[p] < USE_W'(PORT_CAP[p])) & (shared_use_q < USE_W'(POOL)) &
           ~pool_hold_i[p]);
    end
  end

endmodule : amp_rdma_idfree
