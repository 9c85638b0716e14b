// amp_cdc_rst_sync: reset synchronizer. rst_no asserts (low) asynchronously with rst_ni and
// deasserts synchronously STAGES rising edges of clk_i after rst_ni rises. The only flops of
// the design with an asynchronous reset; all logic uses rst_no synchronously.
module amp_cdc_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);
  // Parameter checks at elaboration
  if (STAGES < 2) begin : g_param_check0
    $error("amp_cdc_rst_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];
endmodule : amp_cdc_rst_sync
