// amp_fifo_sync_chk: checker bound to every amp_fifo_sync. No push into a full FIFO without a
// pop in the same cycle, no pop from an empty FIFO, level in range and tracking push and pop,
// push_ready as the header defines it, and the data leaving in push order (a reference queue).
// The last two are the SVA twins of the formal proof dv/formal/fifo_sync.sby.
module amp_fifo_sync_chk #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input logic               clk_i,
  input logic               rst_ni,
  // FIFO ports
  input logic               push_valid_i,
  input logic               push_ready_o,
  input logic [  WIDTH-1:0] push_data_i,
  input logic               pop_valid_o,
  input logic               pop_ready_i,
  input logic [  WIDTH-1:0] pop_data_o,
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

  a_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_ready_o == ((32'(level_o) < DEPTH) || (pop_ready_i && level_o != '0)));

  // Reference queue: the entries in push order, the head in entry 0.
  logic [WIDTH-1:0] ref_q[DEPTH];
  logic [LEVEL_W-1:0] ref_cnt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_cnt_q <= '0;
    end else begin
      ref_cnt_q <= ref_cnt_q + LEVEL_W'(push) - LEVEL_W'(pop);
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (pop && i + 1 < DEPTH) begin
          ref_q[i] <= ref_q[i+1];
        end
        if (push && 32'(ref_cnt_q) - 32'(pop) == i) begin
          ref_q[i] <= push_data_i;
        end
      end
    end
  end

  a_data_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> pop_data_o == ref_q[0]);
endmodule : amp_fifo_sync_chk
