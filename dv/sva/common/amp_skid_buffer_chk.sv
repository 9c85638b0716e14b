// amp_skid_buffer_chk: checker bound to every amp_skid_buffer. The output valid stays until
// ready with stable data, the buffer holds at most two entries, it refuses input only when
// both are full, and the data leave in order (a two-entry reference queue). These are the SVA
// twins of the formal proof dv/formal/skid_buffer.sby.
module amp_skid_buffer_chk #(
  parameter int unsigned WIDTH = 8
) (
  input logic             clk_i,
  input logic             rst_ni,
  // Input stream
  input logic             in_valid_i,
  input logic             in_ready_o,
  input logic [WIDTH-1:0] in_data_i,
  // Output stream
  input logic             out_valid_o,
  input logic             out_ready_i,
  input logic [WIDTH-1:0] out_data_o
);
  logic [1:0] count_q;
  logic       in_fire;
  logic       out_fire;

  assign in_fire  = in_valid_i & in_ready_o;
  assign out_fire = out_valid_o & out_ready_i;

  // Entries held, counted from the handshakes.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (in_fire && !out_fire) begin
      count_q <= count_q + 2'd1;
    end else if (out_fire && !in_fire) begin
      count_q <= count_q - 2'd1;
    end
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'd2);

  a_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_q != 2'd0));

  a_ready_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (count_q != 2'd2));

  // Reference queue, head in entry 0
  logic [WIDTH-1:0] ref_q[2];

  always_ff @(posedge clk_i) begin
    if (out_fire) begin
      ref_q[0] <= ref_q[1];
    end
    if (in_fire && 32'(count_q) - 32'(out_fire) == 0) begin
      ref_q[0] <= in_data_i;
    end
    if (in_fire && 32'(count_q) - 32'(out_fire) == 1) begin
      ref_q[1] <= in_data_i;
    end
  end

  a_data_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data_o == ref_q[0]);
endmodule : amp_skid_buffer_chk
