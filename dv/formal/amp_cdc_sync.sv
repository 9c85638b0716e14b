// amp_cdc_sync (formal model): metastability and latency model of the synchronizer cell, with
// the cell's module name, parameters and ports, read by the register crossing's proof
// (csr_xing.sby) in place of rtl/common/amp_cdc_sync.sv; never part of the product.
// The cell's latency is the technology's: a change of d_i reaches q_o after STAGES or
// STAGES + 1 edges of clk_i. Here the first stage, when it samples a changed input, may keep its
// old value for one edge (a metastable sample resolved to the old level) and then takes the
// input; the choice is free and made independently for every bit, every instance and every
// change: late_i, a port the cell does not have, is left unconnected by the design, so the proof
// takes it as an unconstrained input of each instance. The later stages are ideal. Reset as the
// cell: every stage to RESET_VALUE.
module amp_cdc_sync #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned STAGES = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o,
  // Model only: free choice of a late sample, per bit (unconnected in the design)
  input  logic [WIDTH-1:0] late_i
);
  if (STAGES < 2) begin : g_param_check0
    $error("amp_cdc_sync: STAGES must be at least 2");
  end

  logic [WIDTH-1:0] late_q;
  logic [WIDTH-1:0] late_d;
  logic [WIDTH-1:0] sync_q [STAGES];

  // A bit may be late only once per change: the edge after a late sample takes the input.
  assign late_d = late_i & (d_i ^ sync_q[0]) & ~late_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_q <= '0;
      for (int unsigned s = 0; s < STAGES; s++) begin
        sync_q[s] <= RESET_VALUE;
      end
    end else begin
      late_q    <= late_d;
      sync_q[0] <= (sync_q[0] & late_d) | (d_i & ~late_d);
      for (int unsigned s = 1; s < STAGES; s++) begin
        sync_q[s] <= sync_q[s-1];
      end
    end
  end

  assign q_o = sync_q[STAGES-1];
endmodule : amp_cdc_sync
