// amp_mlane_asm_chk: bound checker of the lane's window assembler (passive).
// Checks: the bytes of a segment never pass its span, and a beat that reaches the span carries
// last (the stream may end early, at or before the span, never later, and never without last
// at the span); the credit counter never passes KMAX windows in flight, which the history RAM's
// slack relies on; the history write index of every taken beat is below HWORDS. Reset disables
// every property.
module amp_mlane_asm_chk #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HWI_W  = $clog2(HWORDS),
  localparam int unsigned CNT_W  = $clog2(2 * W + 1),
  localparam int unsigned FLT_W  = $clog2(KMAX + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             start_i,
  input logic [     31:0] span_i,
  input logic             accept,
  input logic [CNT_W-1:0] in_nbytes_i,
  input logic             in_last_i,
  input logic [FLT_W-1:0] inflight_q,
  input logic [HWI_W-1:0] wr_idx_q
);
  logic [32:0] taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      taken_q <= '0;
    end else if (accept) begin
      taken_q <= taken_q + 33'(in_nbytes_i);
    end
  end

  a_span_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> (taken_q + 33'(in_nbytes_i)) <= {1'b0, span_i});

  a_span_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !in_last_i |-> (taken_q + 33'(in_nbytes_i)) < {1'b0, span_i});

  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight_q) <= KMAX);

  a_widx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> 32'(wr_idx_q) < HWORDS);
endmodule : amp_mlane_asm_chk
