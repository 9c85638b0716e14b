// amp_wdma_sts: per-port stream status tracker of the write DMA.
// Keeps STREAM_SLOTS stream slots in a ring, in open order. A slot is taken at the open
// (alloc_i), counts the stream's bursts closed by the packer (burst_inc_i) and not yet answered
// by a B response (b_done_i), records the close with the bytes written and the overflow flag,
// and keeps the first SLVERR or DECERR response of the stream. The oldest slot presents its
// status (valid/ready) once it is closed and its burst count is zero, so a status means every
// write of the stream is durable; the slot is freed when the status is taken.
// Counter increment and decrement may hit one slot in the same cycle. sts_valid_o rises one
// cycle after the event that completes the slot (close or last B decrement); outputs are
// combinational from the slot registers.
module amp_wdma_sts
  import amp_pkg::*;
#(
  parameter  int unsigned STREAM_SLOTS = 4,
  parameter  int unsigned PEND_W       = 7,
  localparam int unsigned SLOT_W       = $clog2(STREAM_SLOTS)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  // Packer events
  output logic              slot_avail_o,      // the tail slot is free
  output logic [SLOT_W-1:0] slot_idx_o,        // the tail slot
  input  logic              alloc_i,           // take the tail slot
  input  logic              burst_inc_i,       // a burst of cur_slot_i was closed
  input  logic              close_i,           // the stream of cur_slot_i closed
  input  logic [SLOT_W-1:0] cur_slot_i,
  input  logic [ LEN_W-1:0] close_bytes_i,
  input  logic              close_overflow_i,
  // B responses of this port
  input  logic              b_done_i,
  input  logic [SLOT_W-1:0] b_slot_i,
  input  logic [       1:0] b_resp_i,
  // Writer port: status
  output logic              sts_valid_o,
  input  logic              sts_ready_i,
  output logic [ LEN_W-1:0] sts_bytes_o,
  output logic              sts_overflow_o,
  output logic              sts_err_o,
  output logic [       1:0] sts_resp_o
);
  initial begin
    if (STREAM_SLOTS < 2 || (STREAM_SLOTS & (STREAM_SLOTS - 1)) != 0) begin
      $error("amp_wdma_sts: STREAM_SLOTS must be a power of two, at least 2");
    end
    if (PEND_W < 1) $error("amp_wdma_sts: PEND_W must be at least 1");
  end

  logic [STREAM_SLOTS-1:0]             used_q;
  logic [STREAM_SLOTS-1:0]             closed_q;
  logic [STREAM_SLOTS-1:0]             err_q;
  logic [STREAM_SLOTS-1:0][PEND_W-1:0] pend_q;  // bursts closed and not yet answered
  logic [STREAM_SLOTS-1:0][       1:0] resp_q;
  logic [STREAM_SLOTS-1:0][ LEN_W-1:0] bytes_q;
  logic [STREAM_SLOTS-1:0]             overflow_q;
  logic [      SLOT_W-1:0]             head_q;
  logic [      SLOT_W-1:0]             tail_q;
  logic                                sts_fire;
  logic                                b_fail;

  assign slot_avail_o = ~used_q[tail_q];
  assign slot_idx_o = tail_q;
  assign sts_valid_o = used_q[head_q] & closed_q[head_q] & (pend_q[head_q] == '0);
  assign sts_bytes_o = bytes_q[head_q];
  assign sts_overflow_o = overflow_q[head_q];
  assign sts_err_o = err_q[head_q];
  assign sts_resp_o = resp_q[head_q];
  assign sts_fire = sts_valid_o & sts_ready_i;
  assign b_fail = b_resp_i[1];  // SLVERR or DECERR; OKAY and EXOKAY succeed

  // Ring pointers (STREAM_SLOTS is a power of two, so they wrap by overflow).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (alloc_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (sts_fire) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Slot state. alloc_i takes a free slot; every other event targets a used slot, so alloc_i
  // and sts_fire never meet the others on one slot.
  for (genvar s = 0; s < STREAM_SLOTS; s++) begin : g_slot
    logic inc;
    logic dec;
    logic alloc;
    logic free;

    assign alloc = alloc_i & (tail_q == SLOT_W'(s));
    assign free  = sts_fire & (head_q == SLOT_W'(s));
    assign inc   = burst_inc_i & (cur_slot_i == SLOT_W'(s));
    assign dec   = b_done_i & (b_slot_i == SLOT_W'(s));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        used_q[s] <= 1'b0;
        closed_q[s] <= 1'b0;
        err_q[s] <= 1'b0;
        pend_q[s] <= '0;
        resp_q[s] <= AXI_RESP_OKAY;
      end else begin
        if (alloc) begin
          used_q[s] <= 1'b1;
          closed_q[s] <= 1'b0;
          err_q[s] <= 1'b0;
          pend_q[s] <= '0;
          resp_q[s] <= AXI_RESP_OKAY;
        end else begin
          if (free) begin
            used_q[s] <= 1'b0;
          end
          if (close_i && cur_slot_i == SLOT_W'(s)) begin
            closed_q[s] <= 1'b1;
          end
          if (inc && !dec) begin
            pend_q[s] <= pend_q[s] + 1'b1;
          end else if (dec && !inc) begin
            pend_q[s] <= pend_q[s] - 1'b1;
          end
          if (dec && b_fail && !err_q[s]) begin
            err_q[s]  <= 1'b1;
            resp_q[s] <= b_resp_i;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (close_i && cur_slot_i == SLOT_W'(s)) begin
        bytes_q[s] <= close_bytes_i;
        overflow_q[s] <= close_overflow_i;
      end
    end
  end
endmodule : amp_wdma_sts
