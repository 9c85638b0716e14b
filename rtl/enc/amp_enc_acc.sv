// amp_enc_acc: bit accumulator of the encoder. Holds fill bits (least significant first); a beat
// of merged bits (in_val_i, in_len_i bits, zero above) is placed above them, full output beats
// of 8 * DATA_BYTES bits leave from the bottom. A beat with align rounds fill up to a byte
// boundary (the padding bits are zero). The beat with eos starts the flush: full beats while
// more than one beat's bits are held, then the rest (a whole number of bytes) with last.
// In a cycle: output first (when fill >= 8 * DATA_BYTES, or flushing, and o_ready_i), then the
// input beat is taken when fewer than 8 * DATA_BYTES bits remain and no flush is pending.
// Handshakes: in_valid_i/in_take_o; o_valid_o/o_ready_i (o_ready_i is a registered ready).
// Latency: a beat taken in cycle c can leave in cycle c + 1.
module amp_enc_acc
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned V_W        = 280,                     // merged beat width
  parameter  int unsigned VLEN_W     = 9,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned OUT_W      = DATA_BYTES * 8,
  localparam int unsigned ACC_W      = OUT_W + V_W + 8,         // held bits at most
  localparam int unsigned FILL_W     = $clog2(ACC_W + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  // Merged beats
  input  logic              in_valid_i,
  output logic              in_take_o,
  input  logic [   V_W-1:0] in_val_i,
  input  logic [VLEN_W-1:0] in_len_i,
  input  logic              in_align_i,
  input  logic              in_eos_i,
  // Output beats
  output logic              o_valid_o,
  input  logic              o_ready_i,
  output logic [ OUT_W-1:0] o_data_o,
  output logic [ CNT_W-1:0] o_nbytes_o,
  output logic              o_last_o
);
  localparam int unsigned SH_W = $clog2(OUT_W);  // position of a taken beat, below OUT_W
  localparam logic [FILL_W-1:0] OUT_BITS = FILL_W'(OUT_W);

  logic [ ACC_W-1:0] acc_q;
  logic [FILL_W-1:0] fill_q;
  logic              flush_q;  // the stream's last beat was taken; its bits are leaving
  logic              o_final;
  logic              out_go;
  logic [FILL_W-1:0] fill_r;  // held bits after this cycle's output
  logic [ ACC_W-1:0] acc_r;
  logic [ ACC_W-1:0] keep_mask;
  logic [ ACC_W-1:0] in_placed;
  logic [FILL_W-1:0] fill_sum;
  logic [FILL_W-1:0] fill_d;
  logic              take;

  // Parameter checks
  if ((DATA_BYTES != 16) && (DATA_BYTES != 32)) begin : g_check_data_bytes
    $error("amp_enc_acc: DATA_BYTES must be 16 or 32");
  end

  // ---------------------------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------------------------
  assign o_final = flush_q && (fill_q <= OUT_BITS);
  assign o_valid_o = flush_q || (fill_q >= OUT_BITS);
  assign o_data_o = acc_q[OUT_W-1:0];
  assign o_nbytes_o = o_final ? CNT_W'(fill_q >> 3) : CNT_W'(DATA_BYTES);
  assign o_last_o = o_final;
  assign out_go = o_valid_o && o_ready_i;

  always_comb begin
    fill_r = fill_q;
    acc_r  = acc_q;
    if (out_go) begin
      fill_r = o_final ? '0 : (fill_q - OUT_BITS);
      acc_r  = acc_q >> OUT_W;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Input: the next stream's first beat may be taken in the cycle the flush ends.
  // ---------------------------------------------------------------------------------------------
  assign take = in_valid_i && (!flush_q || (out_go && o_final)) && (fill_r < OUT_BITS);
  assign in_take_o = take;

  assign keep_mask = ~({ACC_W{1'b1}} << fill_r);
  assign in_placed = ACC_W'(in_val_i) << fill_r[SH_W-1:0];
  assign fill_sum = fill_r + FILL_W'(in_len_i);

  always_comb begin
    fill_d = fill_r;
    if (take) begin
      fill_d = in_align_i ? ((fill_sum + FILL_W'(7)) & ~FILL_W'(7)) : fill_sum;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      fill_q <= fill_d;
      if (take && in_eos_i) begin
        flush_q <= 1'b1;
      end else if (out_go && o_final) begin
        flush_q <= 1'b0;
      end
    end
  end

  // Bits above fill are cleared on every update, so padding is zero and no initial value is used.
  always_ff @(posedge clk_i) begin
    if (out_go || take) begin
      acc_q <= (acc_r & keep_mask) | (take ? in_placed : '0);
    end
  end
endmodule : amp_enc_acc
