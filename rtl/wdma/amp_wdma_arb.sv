// amp_wdma_arb: burst arbiter of the write DMA, one grant per cycle at burst granularity.
// Ports in PRIORITY_PORTS win over the others whenever one of them requests; inside each class
// the grant is round robin (amp_rr_arb), so a port that keeps requesting waits for at most one
// burst of every other requesting port of its class. RESERVED_IDS IDs are kept for the priority
// class: a non-priority port is granted only while more than RESERVED_IDS IDs are free, so a
// long data stream never holds the ID a record or MSI write needs.
// Combinational: gnt_o (one-hot or zero) and fire_o are valid in the cycle of the request;
// the round-robin pointer of the granted class moves when fire_o is high. fire_o needs
// issue_ok_i (AW register and W queue have room) and at least one free ID.
module amp_wdma_arb #(
  parameter  int unsigned                 NUM_PORTS      = 8,
  parameter  logic        [NUM_PORTS-1:0] PRIORITY_PORTS = '0,
  parameter  int unsigned                 RESERVED_IDS   = 0,
  parameter  int unsigned                 FCNT_W         = 6,
  localparam int unsigned                 PORT_W         = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Requests: a closed burst waits in the port's descriptor queue
  input  logic [NUM_PORTS-1:0] req_i,
  // Resources
  input  logic                 issue_ok_i,
  input  logic [   FCNT_W-1:0] free_cnt_i,
  // Grant
  output logic [NUM_PORTS-1:0] gnt_o,
  output logic [   PORT_W-1:0] gnt_idx_o,
  output logic                 fire_o
);
  initial begin
    if (RESERVED_IDS >= (1 << FCNT_W)) $error("amp_wdma_arb: RESERVED_IDS too large");
  end

  logic                 id_any;  // an ID is free
  logic                 id_data;  // an ID beyond the reserved ones is free
  logic [NUM_PORTS-1:0] req_prio;
  logic [NUM_PORTS-1:0] req_data;
  logic [NUM_PORTS-1:0] gnt_prio;
  logic [NUM_PORTS-1:0] gnt_data;
  logic [   PORT_W-1:0] idx_prio;
  logic [   PORT_W-1:0] idx_data;
  logic                 any_prio;
  logic                 any_data;
  logic                 use_prio;
  logic                 adv_prio;
  logic                 adv_data;

  assign id_any   = (free_cnt_i != '0);
  assign id_data  = (free_cnt_i > FCNT_W'(RESERVED_IDS));
  assign req_prio = req_i & PRIORITY_PORTS & {NUM_PORTS{id_any}};
  assign req_data = req_i & ~PRIORITY_PORTS & {NUM_PORTS{id_data}};

  amp_rr_arb #(
    .N(NUM_PORTS)
  ) u_rr_prio (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_prio),
    .advance_i  (adv_prio),
    .gnt_o      (gnt_prio),
    .gnt_idx_o  (idx_prio),
    .gnt_valid_o(any_prio)
  );

  amp_rr_arb #(
    .N(NUM_PORTS)
  ) u_rr_data (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_data),
    .advance_i  (adv_data),
    .gnt_o      (gnt_data),
    .gnt_idx_o  (idx_data),
    .gnt_valid_o(any_data)
  );

  // The priority class wins the slot whenever it requests.
  assign use_prio = any_prio;
  assign fire_o = issue_ok_i & (any_prio | any_data);
  assign adv_prio = fire_o & use_prio;
  assign adv_data = fire_o & ~use_prio;
  assign gnt_o = use_prio ? gnt_prio : gnt_data;
  assign gnt_idx_o = use_prio ? idx_prio : idx_data;
endmodule : amp_wdma_arb
