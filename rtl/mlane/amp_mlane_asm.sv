// amp_mlane_asm: window assembler of the match-search lane (stage ASM).
// Takes the segment's byte beats into a look-ahead buffer of W-byte words, writes each word
// into the history RAM as it is taken, and presents window records. The first nprime beats are
// prime beats (2W bytes): a byte funnel aligns them to the prime windows, which end at
// seg_start (pad positions before P0 in the first one), and each gives a word pair. Segment
// beats (W bytes) give one word each. A prime record (2W positions) is presented once words
// y .. y+3 are in, a search record (W positions) once words y .. y+2 are in, or after the last
// beat; bytes past seg_end are zero. The segment ends at the last beat, at or before the span
// (early end): the last beat sets the bytes left to the exact count; an empty last beat after
// other beats only ends the stream, and a last prime beat that leaves bytes in the funnel adds
// one more pair (flush). The record comes from registers only; it is taken on en_i.
// Handshakes: bytes_in ready is registered (room for the beat's words, credit, running).
// Credit: at most KMAX records taken and not yet consumed by the selector (history slack).
// Level best: each record is presented in four consecutive enabled cycles (passes 0 .. 3, one
// per part of the hash chains) and removed after pass 3; other levels present it once (pass 0).
// Latency: a beat taken in cycle c can be part of a record presented in cycle c+1.
module amp_mlane_asm #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
  localparam int unsigned PW     = LW + 1,
  localparam int unsigned BB     = 2 * W,
  localparam int unsigned SB     = 2 * W,
  localparam int unsigned LAW    = (SB + W - 1) / W,
  localparam int unsigned RB     = W * (LAW + 1),
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HWI_W  = $clog2(HWORDS),
  localparam int unsigned REC_W  = RB * 8 + 9 + 3 + LW + 32 + HWI_W,
  localparam int unsigned CNT_W  = $clog2(BB + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // Segment control
  input  logic             start_i,      // segment starts: load counters, clear buffer
  input  logic             run_i,        // segment running: beats may be taken
  input  logic [     31:0] span_i,       // lane bytes of the segment (prime + seg_len)
  input  logic [   PW-1:0] pad_i,        // positions before P0 in prime window 0
  input  logic [     31:0] nprime_i,     // prime beats (= prime windows)
  input  logic             consume_i,    // the selector consumed one record
  input  logic             best_i,       // level best: four passes per record
  // Byte stream (amp_bs_if.dst fields, 2W bytes)
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [ BB*8-1:0] in_data_i,
  input  logic [CNT_W-1:0] in_nbytes_i,
  input  logic             in_last_i,
  // History RAM write port: one word, or a word pair at an even index
  output logic             hw_we_o,
  output logic             hw_pair_o,
  output logic [HWI_W-1:0] hw_idx_o,     // word index (linear word number mod HWORDS)
  output logic [ BB*8-1:0] hw_data_o,
  // Window record to the hash stage
  input  logic             en_i,         // front enable: the record is taken
  output logic             rec_valid_o,
  output logic [REC_W-1:0] rec_o,
  output logic [  W*8-1:0] xb_o,         // word y+3 (the end of a prime record's stored bytes)
  output logic [   PW-1:0] lead_o,       // offsets before P0 (first record only)
  output logic [      1:0] pass_o        // pass of the presented record (chain part)
);
  localparam int unsigned NSLOT = LAW + 4;
  localparam int unsigned SLOT_W = $clog2(NSLOT + 1);
  localparam int unsigned FLT_W = $clog2(KMAX + 1);
  localparam int unsigned CAT_W = $clog2(2 * BB);
  localparam int unsigned PREC_WORDS = LAW + 2;  // words of a prime record
  localparam int unsigned SREC_WORDS = LAW + 1;  // words of a search record
  localparam logic [1:0] LAST_PASS = 2'd3;  // level best: passes 0 .. 3

  // Window record layout (identical in every stage module of the lane).
  typedef struct packed {
    logic [RB-1:0][7:0] bytes;      // words y .. y+LAW, zero past seg_end
    logic [8:0]         rem;        // bytes from the window start to seg_end, saturated
    logic               last;       // last window of the segment
    logic               prime_all;  // a prime window (2W positions)
    logic               has_start;  // the window starts at seg_start
    logic [LW-1:0]      start_off;  // offset of seg_start in the window (always 0)
    logic [31:0]        gpos;       // lane position of the window start (0 at P0 - pad)
    logic [HWI_W-1:0]   wy;         // history word index of the window
  } rec_t;

  initial begin
    if ($bits(rec_t) != REC_W) $error("amp_mlane_asm: record width mismatch");
    if ((HWORDS % 2) != 0) $error("amp_mlane_asm: HWORDS must be even (word pairs)");
  end

  logic [ NSLOT-1:0][W-1:0][7:0] buf_q;
  logic [SLOT_W-1:0]             cnt_q;
  logic                          last_seen_q;
  logic                          beat_seen_q;  // a beat of the segment has been taken
  logic                          flush_q;  // the funnel holds bytes of the last beat
  logic                          first_q;  // the next record is the segment's first
  logic                          started_q;  // a search record has been presented
  logic [      31:0]             pbeats_q;  // prime beats still to come
  logic [      31:0]             precs_q;  // prime records still to present
  logic [ FLT_W-1:0]             inflight_q;
  logic [      31:0]             rem_q;  // bytes from the next record's window to the end
  logic [      31:0]             gpos_q;
  logic [ HWI_W-1:0]             rec_wy_q;
  logic [ HWI_W-1:0]             wr_idx_q;
  logic [    BB-1:0][  7:0]      prev_q;  // previous prime beat (funnel carry)
  logic [       1:0]             pass_q;  // pass of the presented record
  logic [       8:0]             rem_hold_q;  // bytes left as presented at pass 0

  logic                          pbeat;  // the next beat is a prime beat
  logic                          hk_prime;  // the head record is a prime record
  logic                          room;
  logic                          credit;
  logic                          accept;
  logic                          marker;
  logic                          flush_add;
  logic                          add_pair;
  logic                          add_one;
  logic                          take_slot;
  logic                          present;  // the record is taken (any pass)
  logic                          last_pass;
  logic                          emit;  // the record is taken for the last time
  logic [SLOT_W-1:0]             shift;
  logic [SLOT_W-1:0]             base;
  logic [SLOT_W-1:0]             full_left;
  logic [      31:0]             end_rem;
  logic [      31:0]             rec_bytes;
  logic [    BB-1:0][  7:0]      beat_bytes;
  logic [    BB-1:0][  7:0]      fun_src;
  logic [  2*BB-1:0][  7:0]      fun_cat;
  logic [    BB-1:0][  7:0]      pair;
  rec_t                          rec;

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  assign pbeat = (pbeats_q != '0);
  assign hk_prime = (precs_q != '0);
  assign credit = (inflight_q < FLT_W'(KMAX));
  assign room = pbeat ? (cnt_q <= SLOT_W'(NSLOT - 2)) : (cnt_q <= SLOT_W'(NSLOT - 1));
  assign in_ready_o = run_i & ~last_seen_q & room & credit;
  assign accept = in_valid_i & in_ready_o;
  // An empty last beat after other beats carries no byte: the previous beat's window is the
  // segment's last. A prime beat also flushes the funnel carry (pad bytes of the beat before),
  // so it is empty only with pad = 0. Alone (no byte in the segment) it is the one empty window.
  assign marker = in_last_i & (in_nbytes_i == '0) & beat_seen_q & (~pbeat | (pad_i == '0));
  assign flush_add = flush_q & (cnt_q <= SLOT_W'(NSLOT - 2)) & credit;
  assign add_pair = (accept & pbeat & ~marker) | flush_add;
  assign add_one = accept & ~pbeat & ~marker;
  assign take_slot = add_pair | add_one;
  assign rec_valid_o = (cnt_q != '0) &
                       ((cnt_q >= SLOT_W'(hk_prime ? PREC_WORDS : SREC_WORDS)) |
                        (last_seen_q & ~flush_q));
  // The record's words stay in the buffer until its last pass: beats taken meanwhile fill the
  // slots behind it, and the counters of the next record move only on emit.
  assign last_pass = ~best_i | (pass_q == LAST_PASS);
  assign present = en_i & rec_valid_o;
  assign emit = present & last_pass;
  assign shift = emit ? (hk_prime ? SLOT_W'(2) : SLOT_W'(1)) : '0;
  assign base = cnt_q - shift;
  assign rec_bytes = hk_prime ? 32'(2 * W) : 32'(W);

  // Bytes of the beat at or above nbytes are zero.
  always_comb begin
    for (int unsigned b = 0; b < BB; b++) begin
      beat_bytes[b] = (CNT_W'(b) < in_nbytes_i) ? in_data_i[8*b+:8] : 8'h00;
    end
  end

  // Funnel: pair byte m is byte m - pad of the beat, or byte 2W - pad + m of the previous prime
  // beat for m < pad. The select is a per-segment constant; the flush pair takes zeros as beat.
  assign fun_src = flush_q ? '0 : beat_bytes;
  assign fun_cat = {fun_src, prev_q};

  always_comb begin
    for (int unsigned m = 0; m < BB; m++) begin
      pair[m] = fun_cat[CAT_W'(BB+m)-CAT_W'(pad_i)];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Control: fill count, beat kinds, last beat, flush, credit
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_q       <= '0;
      last_seen_q <= 1'b0;
      beat_seen_q <= 1'b0;
      flush_q     <= 1'b0;
      first_q     <= 1'b1;
      started_q   <= 1'b0;
      pbeats_q    <= '0;
      precs_q     <= '0;
      inflight_q  <= '0;
      pass_q      <= '0;
    end else begin
      if (start_i) begin
        cnt_q       <= '0;
        last_seen_q <= 1'b0;
        beat_seen_q <= 1'b0;
        flush_q     <= 1'b0;
        first_q     <= 1'b1;
        started_q   <= 1'b0;
        pbeats_q    <= nprime_i;
        precs_q     <= nprime_i;
        pass_q      <= '0;
      end else begin
        if (present) begin
          pass_q <= last_pass ? '0 : pass_q + 2'd1;
        end
        cnt_q <= base + (add_pair ? SLOT_W'(2) : '0) + (add_one ? SLOT_W'(1) : '0);
        if (accept && in_last_i) begin
          last_seen_q <= 1'b1;
        end
        if (accept) begin
          beat_seen_q <= 1'b1;
        end
        if (accept && pbeat) begin
          pbeats_q <= pbeats_q - 32'd1;
        end
        // A last prime beat with more than 2W - pad bytes leaves the rest in the funnel.
        if (accept && pbeat && in_last_i && ((32'(in_nbytes_i) + 32'(pad_i)) > 32'(BB))) begin
          flush_q <= 1'b1;
        end else if (flush_add) begin
          flush_q <= 1'b0;
        end
        if (emit) begin
          first_q <= 1'b0;
        end
        if (emit && hk_prime) begin
          precs_q <= precs_q - 32'd1;
        end
        if (emit && !hk_prime) begin
          started_q <= 1'b1;
        end
      end
      inflight_q <= inflight_q + FLT_W'(take_slot) - FLT_W'(consume_i);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Datapath: look-ahead buffer (shift by the record's words on emit, fill at the first free
  // slot), funnel carry
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      buf_q <= '0;
    end else if (take_slot || emit) begin
      for (int unsigned k = 0; k < NSLOT; k++) begin
        if (add_pair && (SLOT_W'(k) == base)) begin
          buf_q[k] <= pair[0+:W];
        end else if (add_pair && (SLOT_W'(k) == base + SLOT_W'(1))) begin
          buf_q[k] <= pair[W+:W];
        end else if (add_one && (SLOT_W'(k) == base)) begin
          buf_q[k] <= beat_bytes[0+:W];
        end else if (emit && hk_prime) begin
          buf_q[k] <= (k + 2 < NSLOT) ? buf_q[(k+2)%NSLOT] : '0;
        end else if (emit) begin
          buf_q[k] <= (k + 1 < NSLOT) ? buf_q[(k+1)%NSLOT] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      prev_q <= '0;
    end else if (accept && pbeat) begin
      prev_q <= beat_bytes;
    end
  end

  // Bytes from the next record's window to the end of the stream, when the last beat is taken:
  // every beat before it is full, so the buffer then holds full_left full words (after this
  // cycle's emit) and the words of the last beat: for a prime beat the funnel carry (pad bytes
  // of the beat before, or the pad positions before P0) and the beat's bytes.
  assign full_left = base;
  assign end_rem   = (32'(full_left) << LW) + 32'(in_nbytes_i) + (pbeat ? 32'(pad_i) : 32'd0);

  // Bytes left: from the span until the last beat is taken, then exact. A record formed before
  // the last beat has all its look-ahead words full and none from the last beat, so it has more
  // than SB bytes left under either count, and only its length limit of an open match (258 or
  // the end) can differ: the selector also ends an open match in the segment's last window.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q <= span_i + 32'(pad_i);
    end else if (accept && in_last_i) begin
      rem_q <= end_rem;
    end else if (emit) begin
      rem_q <= rem_q - rec_bytes;
    end
  end

  // Window counters of the next record.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      gpos_q   <= '0;
      rec_wy_q <= '0;
    end else if (emit) begin
      gpos_q <= gpos_q + rec_bytes;
      if (hk_prime) begin
        rec_wy_q <= (rec_wy_q == HWI_W'(HWORDS - 2)) ? '0 : rec_wy_q + HWI_W'(2);
      end else begin
        rec_wy_q <= (rec_wy_q == HWI_W'(HWORDS - 1)) ? '0 : rec_wy_q + HWI_W'(1);
      end
    end
  end

  // History write index of the next word: pairs come first and start at 0, so a pair's index
  // is even and HWORDS even keeps it so across the wrap.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      wr_idx_q <= '0;
    end else if (add_pair) begin
      wr_idx_q <= (wr_idx_q == HWI_W'(HWORDS - 2)) ? '0 : wr_idx_q + HWI_W'(2);
    end else if (add_one) begin
      wr_idx_q <= (wr_idx_q == HWI_W'(HWORDS - 1)) ? '0 : wr_idx_q + HWI_W'(1);
    end
  end

  assign hw_we_o   = add_pair | (add_one & (in_nbytes_i != '0));
  assign hw_pair_o = add_pair;
  assign hw_idx_o  = wr_idx_q;
  assign hw_data_o = add_pair ? pair : {{((BB - W) * 8) {1'b0}}, beat_bytes[0+:W]};

  // -----------------------------------------------------------------------------------------
  // Record
  // -----------------------------------------------------------------------------------------
  // Level best presents the record of pass 0 again at passes 1 .. 3. Only its bytes-left field
  // could change meanwhile (an early end's last beat sets rem_q to the exact count); the value
  // of pass 0 is held, which the selector handles as for any record formed before the last beat.
  always_ff @(posedge clk_i) begin
    if (present && (pass_q == 2'd0)) begin
      rem_hold_q <= rec.rem;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k <= LAW; k++) begin
      rec.bytes[k*W+:W] = buf_q[k];
    end
    if (pass_q != 2'd0) begin
      rec.rem = rem_hold_q;
    end else begin
      rec.rem = (rem_q > 32'd511) ? 9'd511 : rem_q[8:0];
    end
    rec.last      = last_seen_q & ~flush_q & (rem_q <= rec_bytes);
    rec.prime_all = hk_prime;
    rec.has_start = ~hk_prime & ~started_q;
    rec.start_off = '0;
    rec.gpos      = gpos_q;
    rec.wy        = rec_wy_q;
  end

  assign rec_o  = rec;
  assign xb_o   = buf_q[LAW+1];
  assign lead_o = first_q ? pad_i : '0;
  assign pass_o = pass_q;
endmodule : amp_mlane_asm
