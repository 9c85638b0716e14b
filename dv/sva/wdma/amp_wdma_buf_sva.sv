// amp_wdma_buf_sva: checker of one port's burst buffer, bound into every amp_wdma_buf.
// No descriptor push into a full queue, no pop from an empty one, no reservation without
// space, no read of a word not yet written (ring underflow), no write beyond the reserved
// words (ring overflow), space counters in range. Cover point: buffer space exhausted.
module amp_wdma_buf_sva #(
  parameter int unsigned BUF_BEATS  = 16,
  parameter int unsigned DESC_DEPTH = 4
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            space_ok_o,
  input logic                            rsv_word_i,
  input logic                            rsv_desc_i,
  input logic                            wr_valid_i,
  input logic                            desc_push_i,
  input logic                            desc_push_ready,
  input logic                            desc_valid_o,
  input logic                            desc_pop_i,
  input logic                            rd_en_i,
  input logic [ $clog2(BUF_BEATS+1)-1:0] word_free_q,
  input logic [$clog2(DESC_DEPTH+1)-1:0] desc_free_q
);
  // Words written and not yet read.
  logic [7:0] held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 8'(wr_valid_i) - 8'(rd_en_i);
    end
  end

  a_desc_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_push_i |-> desc_push_ready);
  a_desc_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_pop_i |-> desc_valid_o);
  a_rsv_needs_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_word_i || rsv_desc_i |-> space_ok_o);
  a_ring_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> held_q != '0);
  a_ring_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q) <= BUF_BEATS);
  a_word_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(word_free_q) + 32'(held_q) <= BUF_BEATS);
  a_desc_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(desc_free_q) <= DESC_DEPTH);

  c_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) word_free_q == '0);
  c_desc_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) desc_free_q == '0);
endmodule : amp_wdma_buf_sva
