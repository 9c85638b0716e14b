// amp_fifo_sync: synchronous FIFO in flops, DEPTH entries, first-word fall-through.
// Push valid/ready (push_ready_o = not full); pop valid/ready (pop_valid_o = not empty); a push
// and a pop may happen in the same cycle, also when full (the pop frees the entry). level_o is
// the number of entries held. No latency beyond one cycle from push to pop.
module amp_fifo_sync #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // Push side
  input  logic               push_valid_i,
  output logic               push_ready_o,
  input  logic [  WIDTH-1:0] push_data_i,
  // Pop side
  output logic               pop_valid_o,
  input  logic               pop_ready_i,
  output logic [  WIDTH-1:0] pop_data_o,
  // Fill level
  output logic [LEVEL_W-1:0] level_o
);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Parameter checks at elaboration
  if (DEPTH < 1) begin : g_param_check0
    $error("amp_fifo_sync: DEPTH must be at least 1");
  end

  logic [  WIDTH-1:0] mem_q    [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic               push;
  logic               pop;

  assign push_ready_o = (level_q < LEVEL_W'(DEPTH)) | pop_ready_i & (level_q != '0);
  assign pop_valid_o = (level_q != '0);
  assign push = push_valid_i & push_ready_o;
  assign pop = pop_valid_o & pop_ready_i;
  assign pop_data_o = mem_q[rd_ptr_q];
  assign level_o = level_q;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end
endmodule : amp_fifo_sync
