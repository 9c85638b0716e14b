// amp_rdma_fifo_sva: checker of a read DMA RAM FIFO (bound to every amp_rdma_fifo: burst queues
// and output FIFOs). Its users push only when there is room and pop only a valid head, so a
// push never waits and is never lost: no overflow, no underflow, count within the capacity.
module amp_rdma_fifo_sva #(
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               flush_i,
  input logic               push_valid_i,
  input logic               push_ready_o,
  input logic               pop_i,
  input logic               head_valid_o,
  input logic [COUNT_W-1:0] count_o
);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) push_valid_i |-> push_ready_o);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) pop_i |-> head_valid_o);
  // The range check exists only where the count's width can exceed the capacity.
  if ((DEPTH + 1) < ((1 << COUNT_W) - 1)) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= COUNT_W'(DEPTH + 1));
  end
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !push_ready_o);
endmodule : amp_rdma_fifo_sva
