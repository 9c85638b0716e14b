// amp_fv_fifo_sync: formal harness of amp_fifo_sync (SymbiYosys, dv/formal/fifo_sync.sby).
// Written from the cell's header: push_ready is "not full, or a pop in the same cycle", pop_valid
// is "not empty", level_o counts the entries, and the data leave in push order (first-word
// fall-through). A reference queue of the same depth is the model. The inputs are free; reset
// is applied in the first cycle and may be applied again at any time. DEPTH 3 takes the wrap of
// a depth that is not a power of two, WIDTH 2 tells entries apart (data are free inputs).
// Properties (immediate assertions, each one expression; SVA twins in amp_fifo_sync_chk):
// f_push_ready, f_valid_level, f_level_range, f_level_model, f_data_order.
module amp_fv_fifo_sync #(
  parameter  int unsigned WIDTH   = 2,
  parameter  int unsigned DEPTH   = 3,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             push_valid_i,
  input logic [WIDTH-1:0] push_data_i,
  input logic             pop_ready_i
);
  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [LEVEL_W-1:0] level;

  amp_fifo_sync #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data),
    .level_o     (level)
  );

  // Reset in the first cycle (the only initial value, of this harness flag).
  logic f_init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
  end
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
  end

  // Reference queue
  logic                          push;
  logic                          pop;
  logic [  DEPTH-1:0][WIDTH-1:0] ref_q;
  logic [LEVEL_W-1:0]            ref_cnt_q;

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_cnt_q <= '0;
    end else begin
      ref_cnt_q <= ref_cnt_q + LEVEL_W'(push) - LEVEL_W'(pop);
      for (int unsigned i = 0; i < DEPTH; i++) begin
        // Shift out the head on a pop; the push lands behind the remaining entries.
        if (pop && i + 1 < DEPTH) begin
          ref_q[i] <= ref_q[i+1];
        end
        if (push && 32'(ref_cnt_q) - 32'(pop) == i) begin
          ref_q[i] <= push_data_i;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_push_ready : assert (push_ready == ((32'(level) < DEPTH) || (pop_ready_i && level != '0)));
      f_valid_level : assert (pop_valid == (level != '0));
      f_level_range : assert (32'(level) <= DEPTH);
      f_level_model : assert (level == ref_cnt_q);
      f_data_order : assert (!pop_valid || pop_data == ref_q[0]);
    end
  end
endmodule : amp_fv_fifo_sync
