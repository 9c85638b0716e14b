// amp_fifo_sync_chk: checker bound to every amp_fifo_sync. No push into a full FIFO without a
// pop in the same cycle, no pop from an empty FIFO, level in range and tracking push and pop.
module amp_fifo_sync_chk #(
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input logic               clk_i,
  input logic               rst_ni,
  // FIFO ports
  input logic               push_valid_i,
  input logic               push_ready_o,
  input logic               pop_valid_o,
  input logic               pop_ready_i,
  input logic [LEVEL_W-1:0] level_o
);
  logic push;
  logic pop;

  assign push = push_valid_i & push_ready_o;
  assign pop  = pop_valid_o & pop_ready_i;

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && (level_o == LEVEL_W'(DEPTH)) |-> pop);

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> (level_o != '0));

  a_valid_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (level_o != '0));

  a_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level_o) <= DEPTH);

  a_level_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && !pop |=> level_o == $past(
      level_o
  ) + 1'b1);

  a_level_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && !push |=> level_o == $past(
      level_o
  ) - 1'b1);

  a_level_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push == pop |=> level_o == $past(
      level_o
  ));
endmodule : amp_fifo_sync_chk
