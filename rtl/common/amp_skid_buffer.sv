// amp_skid_buffer: two-entry register slice for a valid/ready stream. Registers valid, data and
// ready (no combinational path from out_ready_i to in_ready_o or from in_valid_i to out_valid_o),
// full throughput, one cycle of latency.
module amp_skid_buffer #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // Input stream
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  // Output stream
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o
);
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_fire;
  logic             out_fire;

  assign in_ready_o = ~skid_valid_q;
  assign in_fire = in_valid_i & ~skid_valid_q;
  assign out_fire = out_valid_q & out_ready_i;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;

  // Control: the skid entry fills when the output holds data that is not taken this cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_fire) begin
        out_valid_q  <= skid_valid_q | in_fire;
        skid_valid_q <= 1'b0;
      end else if (in_fire) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    if (!out_valid_q || out_fire) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (in_fire) begin
        out_data_q <= in_data_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && out_valid_q && !out_fire) begin
      skid_data_q <= in_data_i;
    end
  end
endmodule : amp_skid_buffer
