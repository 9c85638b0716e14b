// amp_rdma_fifo: FIFO on an amp_ram_1r1w whose RAM output register is the FIFO head.
// Capacity DEPTH + 1 words: DEPTH in the RAM and one in the RAM output register. Push at any
// cycle with push_valid_i while push_ready_o (registered: room in the RAM); the word is readable
// from the next cycle, so it reaches the head two cycles after the push (a word is never read in
// the cycle it is written: the RAM returns old data then). Pop with pop_i while head_valid_o;
// the next word is read in the same cycle and is the head in the next one (one pop per cycle).
// flush_i empties the FIFO at the end of the cycle; a push or pop in that cycle is lost.
// count_o: words held, head included.
module amp_rdma_fifo #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               flush_i,
  // Push side
  input  logic               push_valid_i,
  output logic               push_ready_o,
  input  logic [  WIDTH-1:0] push_data_i,
  // Head
  output logic               head_valid_o,
  output logic [  WIDTH-1:0] head_data_o,
  input  logic               pop_i,
  // Fill level
  output logic [COUNT_W-1:0] count_o
);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  initial begin
    if (DEPTH < 2) $error("amp_rdma_fifo: DEPTH must be at least 2");
  end

  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] ram_cnt_q;  // words in the RAM, not yet read to the head
  logic               head_valid_q;
  logic               push;
  logic               ram_re;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  assign push_ready_o = (ram_cnt_q < COUNT_W'(DEPTH));
  assign push = push_valid_i & push_ready_o;
  // Words counted in ram_cnt_q were written in an earlier cycle and are safe to read.
  assign ram_re = (ram_cnt_q != '0) & (~head_valid_q | pop_i);
  assign head_valid_o = head_valid_q;
  assign count_o = ram_cnt_q + COUNT_W'(head_valid_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_cnt_q    <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (ram_re) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      ram_cnt_q <= ram_cnt_q + COUNT_W'(push) - COUNT_W'(ram_re);
      if (ram_re) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  amp_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk_i     (clk_i),
    .we_i      (push),
    .waddr_i   (wr_ptr_q),
    .wdata_i   (push_data_i),
    .re_i      (ram_re),
    .raddr_i   (rd_ptr_q),
    .rdata_o   (head_data_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );
endmodule : amp_rdma_fifo
