// amp_mlane_asm: window assembler of the match-search lane (stage ASM).
// Takes the segment's byte beats (W bytes each) into a look-ahead buffer of LAW+2 beats, writes
// each beat into the history RAM as it is taken, and presents window records: window y with the
// bytes of windows y .. y+LAW (zero past seg_end), once beat y+LAW or the last beat is in.
// The segment ends at the last beat, at or before the span (early end): the last beat sets the
// bytes left to the exact count; an empty last beat after other beats only ends the stream.
// The record comes straight from registers (buffer and counters); it is taken on en_i.
// Handshakes: bytes_in ready is registered (buffer not full, credit left, segment running).
// Credit: at most KMAX windows taken and not yet consumed by the selector (history slack).
// Latency: a beat taken in cycle c can be part of a record presented in cycle c+1.
module amp_mlane_asm #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
  localparam int unsigned SB     = 2 * W,
  localparam int unsigned LAW    = (SB + W - 1) / W,
  localparam int unsigned RB     = W * (LAW + 1),
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HWI_W  = $clog2(HWORDS),
  localparam int unsigned REC_W  = RB * 8 + 9 + 3 + LW + 32 + HWI_W,
  localparam int unsigned CNT_W  = $clog2(W + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // Segment control
  input  logic             start_i,      // segment starts: load counters, clear buffer
  input  logic             run_i,        // segment running: beats may be taken
  input  logic [     31:0] span_i,       // lane bytes of the segment (prime + seg_len)
  input  logic [     31:0] prime_i,      // prime bytes
  input  logic             consume_i,    // the selector consumed one window
  // Byte stream (amp_bs_if.dst fields)
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [  W*8-1:0] in_data_i,
  input  logic [CNT_W-1:0] in_nbytes_i,
  input  logic             in_last_i,
  // History RAM write port
  output logic             hw_we_o,
  output logic [HWI_W-1:0] hw_idx_o,     // word index (window number mod HWORDS)
  output logic [  W*8-1:0] hw_data_o,
  // Window record to the hash stage
  input  logic             en_i,         // front enable: the record is taken
  output logic             rec_valid_o,
  output logic [REC_W-1:0] rec_o
);
  localparam int unsigned NSLOT = LAW + 2;
  localparam int unsigned SLOT_W = $clog2(NSLOT + 1);
  localparam int unsigned FLT_W = $clog2(KMAX + 1);

  // Window record layout (identical in every stage module of the lane).
  typedef struct packed {
    logic [RB-1:0][7:0] bytes;      // windows y .. y+LAW, zero past seg_end
    logic [8:0]         rem;        // bytes from the window start to seg_end, saturated
    logic               last;       // last window of the segment
    logic               prime_all;  // every position of the window is in the prime
    logic               has_start;  // the window holds seg_start
    logic [LW-1:0]      start_off;  // offset of seg_start in the window
    logic [31:0]        gpos;       // lane position of the window start
    logic [HWI_W-1:0]   wy;         // history word index of the window
  } rec_t;

  initial begin
    if ($bits(rec_t) != REC_W) $error("amp_mlane_asm: record width mismatch");
  end

  logic [ NSLOT-1:0][W-1:0][7:0] buf_q;
  logic [SLOT_W-1:0]             cnt_q;
  logic                          last_seen_q;
  logic                          beat_seen_q;  // a beat of the segment has been taken
  logic [ FLT_W-1:0]             inflight_q;
  logic [      31:0]             rem_q;  // bytes from the next record's window to the end
  logic [      32:0]             prime_rem_q;  // prime_len - window start, two's complement
  logic [      31:0]             gpos_q;
  logic [ HWI_W-1:0]             rec_wy_q;
  logic [ HWI_W-1:0]             wr_idx_q;

  logic                          accept;
  logic                          marker;
  logic                          take_slot;
  logic                          emit;
  logic [SLOT_W-1:0]             full_left;
  logic [      31:0]             end_rem;
  logic [     W-1:0][  7:0]      beat_bytes;
  rec_t                          rec;

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  assign in_ready_o = run_i & ~last_seen_q & (cnt_q != SLOT_W'(NSLOT)) &
                      (inflight_q < FLT_W'(KMAX));
  assign accept = in_valid_i & in_ready_o;
  // An empty last beat after other beats carries no byte and gives no window: the previous
  // beat's window is the segment's last. Alone (no byte in the segment) it is the one empty
  // window of the segment.
  assign marker = in_last_i & (in_nbytes_i == '0) & beat_seen_q;
  assign take_slot = accept & ~marker;
  assign rec_valid_o = (cnt_q != '0) & ((cnt_q >= SLOT_W'(LAW + 1)) | last_seen_q);
  assign emit = en_i & rec_valid_o;

  // Bytes of the beat at or above nbytes are zero.
  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      beat_bytes[b] = (CNT_W'(b) < in_nbytes_i) ? in_data_i[8*b+:8] : 8'h00;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Control: fill count, last beat seen, credit
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_q       <= '0;
      last_seen_q <= 1'b0;
      beat_seen_q <= 1'b0;
      inflight_q  <= '0;
    end else begin
      if (start_i) begin
        cnt_q       <= '0;
        last_seen_q <= 1'b0;
        beat_seen_q <= 1'b0;
      end else begin
        cnt_q <= cnt_q + SLOT_W'(take_slot) - SLOT_W'(emit);
        if (accept && in_last_i) begin
          last_seen_q <= 1'b1;
        end
        if (accept) begin
          beat_seen_q <= 1'b1;
        end
      end
      inflight_q <= inflight_q + FLT_W'(take_slot) - FLT_W'(consume_i);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Datapath: look-ahead buffer (shift on emit, fill at the first free slot)
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      buf_q <= '0;
    end else if (take_slot || emit) begin
      for (int unsigned k = 0; k < NSLOT; k++) begin
        if (take_slot && (SLOT_W'(k) == cnt_q - SLOT_W'(emit))) begin
          buf_q[k] <= beat_bytes;
        end else if (emit) begin
          buf_q[k] <= (k + 1 < NSLOT) ? buf_q[(k+1)%NSLOT] : '0;
        end
      end
    end
  end

  // Bytes from the next record's window to the end of the stream, when the last beat is taken:
  // every beat before it is full, so the buffer then holds full_left full beats (after this
  // cycle's emit) and the last beat's bytes.
  assign full_left = cnt_q - SLOT_W'(emit);
  assign end_rem   = (32'(full_left) << LW) + 32'(in_nbytes_i);

  // Bytes left: from the span until the last beat is taken, then exact. A record formed before
  // the last beat has LAW + 1 full beats that are not the last, so it has more than SB bytes
  // left under either count, and only its length limit of an open match (258 or the end) can
  // differ: the selector also ends an open match in the segment's last window.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q <= span_i;
    end else if (accept && in_last_i) begin
      rem_q <= end_rem;
    end else if (emit) begin
      rem_q <= rem_q - 32'(W);
    end
  end

  // Window counters of the next record.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      prime_rem_q <= {1'b0, prime_i};
      gpos_q      <= '0;
      rec_wy_q    <= '0;
    end else if (emit) begin
      prime_rem_q <= prime_rem_q - 33'(W);
      gpos_q      <= gpos_q + 32'(W);
      rec_wy_q    <= (rec_wy_q == HWI_W'(HWORDS - 1)) ? '0 : rec_wy_q + 1'b1;
    end
  end

  // History write index of the next beat.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      wr_idx_q <= '0;
    end else if (take_slot) begin
      wr_idx_q <= (wr_idx_q == HWI_W'(HWORDS - 1)) ? '0 : wr_idx_q + 1'b1;
    end
  end

  assign hw_we_o   = accept & (in_nbytes_i != '0);
  assign hw_idx_o  = wr_idx_q;
  assign hw_data_o = beat_bytes;

  // -----------------------------------------------------------------------------------------
  // Record
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k <= LAW; k++) begin
      rec.bytes[k*W+:W] = buf_q[k];
    end
    rec.rem       = (rem_q > 32'd511) ? 9'd511 : rem_q[8:0];
    rec.last      = last_seen_q & (rem_q <= 32'(W));
    rec.prime_all = ~prime_rem_q[32] & (prime_rem_q[31:0] >= 32'(W));
    rec.has_start = ~prime_rem_q[32] & (prime_rem_q[31:0] < 32'(W));
    rec.start_off = prime_rem_q[LW-1:0];
    rec.gpos      = gpos_q;
    rec.wy        = rec_wy_q;
  end

  assign rec_o = rec;
endmodule : amp_mlane_asm
