// amp_rdma_pack: merge stage and output FIFO of one read DMA port.
// A rotated data beat (item BEAT) has its first new byte at the fill position: bytes below the
// fill come from the residue register, the others from the beat. When fill + n reaches
// DATA_BYTES the merged word is a full output beat and the rotated beat becomes the residue
// (its low bytes are the carry); otherwise the merged word becomes the residue. A command-last
// beat also writes the remainder: at once when it fits, else in the next cycle (pend_q; the
// return control leaves that cycle free). END writes the residue as the last beat (possibly
// zero bytes); ERR writes the error beat. Outputs go straight into the output FIFO
// (amp_rdma_fifo, RD_OUT_DEPTH + 1 words), whose RAM output register drives rsp_*.
// The return control reserves FIFO space for every output before it issues the item, so the
// FIFO never overflows. pop_o marks each beat taken (credit return). flush_i (abort) drops the
// residue state and the FIFO contents at the end of the cycle.
module amp_rdma_pack
  import amp_pkg::*;
  import amp_rdma_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned FCNT_W     = $clog2(RD_OUT_DEPTH + 2)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        flush_i,
  // Rotated items of this port
  input  logic                        in_valid_i,
  input  rd_item_e                    in_kind_i,
  input  logic     [    RD_OFF_W-1:0] in_fill_i,
  input  logic     [    RD_TOT_W-1:0] in_total_i,
  input  logic                        in_cmd_last_i,
  input  logic     [             1:0] in_resp_i,
  input  logic     [DATA_BYTES*8-1:0] in_data_i,
  // Return stream
  output logic                        rsp_valid_o,
  input  logic                        rsp_ready_i,
  output logic     [DATA_BYTES*8-1:0] rsp_data_o,
  output logic     [       CNT_W-1:0] rsp_nbytes_o,
  output logic                        rsp_last_o,
  output logic                        rsp_err_o,
  output logic     [             1:0] rsp_resp_o,
  // Status
  output logic                        pop_o,
  output logic                        busy_o,         // a second beat is pending
  output logic     [      FCNT_W-1:0] fifo_count_o
);
  localparam int unsigned W = DATA_BYTES * 8;
  localparam int unsigned OFF_W = $clog2(DATA_BYTES);

  typedef struct packed {
    logic [W-1:0]     data;
    logic [CNT_W-1:0] nbytes;
    logic             last;
    logic             err;
    logic [1:0]       resp;
  } out_beat_t;

  logic      [    W-1:0] res_q;
  logic                  pend_q;
  logic      [CNT_W-1:0] pend_n_q;
  logic      [    W-1:0] merged;
  logic      [OFF_W-1:0] fill;
  logic                  full;
  logic                  is_beat;
  logic                  push;
  out_beat_t             push_beat;
  logic                  res_load;
  logic      [    W-1:0] res_next;
  logic                  pend_set;
  out_beat_t             head;
  logic                  head_valid;
  logic                  fifo_ready;  // always high by the credits (checked)

  assign fill = in_fill_i[OFF_W-1:0];
  assign is_beat = in_valid_i & (in_kind_i == ITEM_BEAT);
  assign full = (in_total_i >= RD_TOT_W'(DATA_BYTES));

  // Bytes below the fill level come from the residue.
  always_comb begin
    for (int unsigned j = 0; j < DATA_BYTES; j++) begin
      merged[8*j+:8] = (OFF_W'(j) < fill) ? res_q[8*j+:8] : in_data_i[8*j+:8];
    end
  end

  always_comb begin
    push = 1'b0;
    push_beat = '0;
    push_beat.data = merged;
    res_load = 1'b0;
    res_next = merged;
    pend_set = 1'b0;
    if (pend_q) begin
      push = 1'b1;
      push_beat.data = res_q;
      push_beat.nbytes = pend_n_q;
      push_beat.last = 1'b1;
    end else if (is_beat) begin
      res_load = 1'b1;
      if (full) begin
        push = 1'b1;
        push_beat.nbytes = CNT_W'(DATA_BYTES);
        push_beat.last = in_cmd_last_i & (in_total_i == RD_TOT_W'(DATA_BYTES));
        res_next = in_data_i;
        pend_set = in_cmd_last_i & (in_total_i > RD_TOT_W'(DATA_BYTES));
      end else begin
        push = in_cmd_last_i;
        push_beat.nbytes = CNT_W'(in_total_i);
        push_beat.last = 1'b1;
      end
    end else if (in_valid_i && in_kind_i == ITEM_END) begin
      push = 1'b1;
      push_beat.data = res_q;
      push_beat.nbytes = CNT_W'(in_fill_i);
      push_beat.last = 1'b1;
    end else if (in_valid_i && in_kind_i == ITEM_ERR) begin
      push = 1'b1;
      push_beat.nbytes = '0;
      push_beat.last = 1'b1;
      push_beat.err = 1'b1;
      push_beat.resp = in_resp_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= pend_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_load) begin
      res_q <= res_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pend_set) begin
      pend_n_q <= CNT_W'(in_total_i - RD_TOT_W'(DATA_BYTES));
    end
  end

  amp_rdma_fifo #(
    .WIDTH($bits(out_beat_t)),
    .DEPTH(RD_OUT_DEPTH)
  ) u_out_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(push),
    .push_ready_o(fifo_ready),
    .push_data_i (push_beat),
    .head_valid_o(head_valid),
    .head_data_o (head),
    .pop_i       (rsp_ready_i & head_valid),
    .count_o     (fifo_count_o)
  );

  assign rsp_valid_o  = head_valid;
  assign rsp_data_o   = head.data;
  assign rsp_nbytes_o = head.nbytes;
  assign rsp_last_o   = head.last;
  assign rsp_err_o    = head.err;
  assign rsp_resp_o   = head.resp;
  assign pop_o        = rsp_ready_i & head_valid;
  assign busy_o       = pend_q;
endmodule : amp_rdma_pack
