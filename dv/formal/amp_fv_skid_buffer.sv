// amp_fv_skid_buffer: formal harness of amp_skid_buffer (SymbiYosys, skid_buffer.sby).
// Written from the cell's header: a two-entry register slice, data leave in order with none lost
// or repeated (a two-entry reference queue counted from the handshakes), the output holds valid
// and data until taken, input is refused only with two entries held. Inputs free; reset in the
// first cycle and at any later time. WIDTH 2.
// Properties (SVA twins in amp_skid_buffer_chk): f_count_range, f_valid_count, f_ready_count,
// f_out_hold, f_data_order.
module amp_fv_skid_buffer #(
  parameter int unsigned WIDTH = 2
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             in_valid_i,
  input logic [WIDTH-1:0] in_data_i,
  input logic             out_ready_i
);
  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  amp_skid_buffer #(
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data)
  );

  logic f_init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
  end
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
  end

  // Reference queue of two entries and the output seen in the previous cycle
  logic                        in_fire;
  logic                        out_fire;
  logic [      1:0]            ref_cnt_q;
  logic [      1:0][WIDTH-1:0] ref_q;
  logic                        stall_q;
  logic [WIDTH-1:0]            stall_data_q;

  assign in_fire  = in_valid_i && in_ready;
  assign out_fire = out_valid && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_cnt_q <= '0;
      stall_q   <= 1'b0;
    end else begin
      ref_cnt_q <= ref_cnt_q + 2'(in_fire) - 2'(out_fire);
      if (out_fire) begin
        ref_q[0] <= ref_q[1];
      end
      if (in_fire && 32'(ref_cnt_q) - 32'(out_fire) == 0) begin
        ref_q[0] <= in_data_i;
      end
      if (in_fire && 32'(ref_cnt_q) - 32'(out_fire) == 1) begin
        ref_q[1] <= in_data_i;
      end
      stall_q <= out_valid && !out_ready_i;
    end
    stall_data_q <= out_data;
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_count_range : assert (ref_cnt_q <= 2'd2);
      f_valid_count : assert (out_valid == (ref_cnt_q != 2'd0));
      f_ready_count : assert (in_ready == (ref_cnt_q != 2'd2));
      f_out_hold : assert (!stall_q || (out_valid && out_data == stall_data_q));
      f_data_order : assert (!out_valid || out_data == ref_q[0]);
    end
  end
endmodule : amp_fv_skid_buffer
