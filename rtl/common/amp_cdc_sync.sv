// amp_cdc_sync: multi-flop synchronizer of WIDTH independent level signals into clk_i.
// Latency STAGES cycles of clk_i. Only for signals whose bits may be sampled independently
// (levels, toggles, Gray codes); bundled data crosses through amp_cdc_handshake.
module amp_cdc_sync #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned STAGES = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);
  // Parameter checks at elaboration
  if (STAGES < 2) begin : g_param_check0
    $error("amp_cdc_sync: STAGES must be at least 2");
  end

  logic [WIDTH-1:0] sync_q[STAGES];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        sync_q[s] <= RESET_VALUE;
      end
    end else begin
      sync_q[0] <= d_i;
      for (int unsigned s = 1; s < STAGES; s++) begin
        sync_q[s] <= sync_q[s-1];
      end
    end
  end

  assign q_o = sync_q[STAGES-1];
endmodule : amp_cdc_sync
