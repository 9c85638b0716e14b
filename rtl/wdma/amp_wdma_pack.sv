// amp_wdma_pack: per-port stream packer of the write DMA.
// Takes the open and data handshakes of one writer port, cuts the stream at its capacity and
// packs its bytes to the destination alignment in four stages. Stage 1 accepts the beat,
// computes the destination offset, the word and burst boundaries and reserves one buffer word
// and one burst descriptor when the beat needs them. Stages 2 and 3 rotate the beat to the
// destination offset (low and high bits of the rotate amount) and build the byte masks.
// Stage 4 merges the bytes into the partial word, writes each completed word with its strobes
// to the burst buffer and pushes the burst descriptor with the burst's last word. Stages 2 to
// 4 never stall because space was reserved in stage 1; a word is written 3 cycles after the
// beat that completes it. A closing beat that completes one word and leaves a partial one uses
// one more stage-1 cycle (dat_ready low) to write the partial word.
// Bursts cover words of one aligned block of AXI_MAX_BEATS words, so no burst crosses 4 KiB.
// Bytes of a written word whose strobe is low are zero.
// Stream slot events (open, burst closed, stream closed) are issued in stage 1.
module amp_wdma_pack
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned SLOT_W     = 2,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned OFS_W      = $clog2(DATA_BYTES),
  localparam int unsigned WADDR_W    = AXI_ADDR_W - OFS_W,
  localparam int unsigned BEAT_W     = $clog2(AXI_MAX_BEATS)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // Writer port: open
  input  logic                    open_valid_i,
  output logic                    open_ready_o,
  input  logic [  AXI_ADDR_W-1:0] open_addr_i,
  input  logic [       LEN_W-1:0] open_cap_i,
  // Writer port: data
  input  logic                    dat_valid_i,
  output logic                    dat_ready_o,
  input  logic [DATA_BYTES*8-1:0] dat_data_i,
  input  logic [       CNT_W-1:0] dat_nbytes_i,
  input  logic                    dat_last_i,
  output logic                    dat_full_o,
  // Stream slots (stage 1)
  input  logic                    slot_avail_i,      // a slot is free for the next open
  input  logic [      SLOT_W-1:0] slot_idx_i,        // slot the next open takes
  output logic                    slot_alloc_o,      // open accepted: take slot_idx_i
  output logic [      SLOT_W-1:0] cur_slot_o,        // slot of the open stream
  output logic                    burst_inc_o,       // a burst of cur_slot_o was closed
  output logic                    close_o,           // the stream of cur_slot_o closed
  output logic [       LEN_W-1:0] close_bytes_o,     // bytes written, valid with close_o
  output logic                    close_overflow_o,  // bytes were dropped, valid with close_o
  // Burst buffer: space reservation (stage 1)
  input  logic                    space_ok_i,        // one word and one descriptor are free
  output logic                    rsv_word_o,
  output logic                    rsv_desc_o,
  // Burst buffer: word and descriptor writes (stage 4)
  output logic                    wr_valid_o,
  output logic [DATA_BYTES*8-1:0] wr_data_o,
  output logic [  DATA_BYTES-1:0] wr_strb_o,
  output logic                    desc_push_o,
  output logic [     WADDR_W-1:0] desc_waddr_o,      // word address of the first beat
  output logic [      BEAT_W-1:0] desc_len_o,        // beats - 1
  output logic [      SLOT_W-1:0] desc_slot_o
);
  localparam int unsigned DATA_W = DATA_BYTES * 8;
  localparam int unsigned ROT_LO_W = 2;  // rotate amount bits of stage 2
  localparam int unsigned ROT_HI_W = OFS_W - ROT_LO_W;  // rotate amount bits of stage 3

  initial begin
    if (DATA_BYTES != 16 && DATA_BYTES != 32) $error("amp_wdma_pack: DATA_BYTES must be 16 or 32");
    if (SLOT_W < 1) $error("amp_wdma_pack: SLOT_W must be at least 1");
  end

  // Rotate a word up by k bytes: result byte j is input byte (j - k) mod DATA_BYTES. One level of
  // 2:1 multiplexers per bit of k.
  function automatic logic [DATA_W-1:0] rotl_bytes(input logic [DATA_W-1:0] d,
                                                   input logic [OFS_W-1:0] k);
    logic [DATA_W-1:0] r;
    r = d;
    for (int unsigned b = 0; b < OFS_W; b++) begin
      if (k[b]) begin
        r = (r << (8 << b)) | (r >> (DATA_W - (8 << b)));
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1: stream state, capacity cut, word and burst boundaries
  // ---------------------------------------------------------------------------------------------
  logic               open_q;  // a stream is open (between open and the last beat)
  logic               flush_q;  // the last beat left a partial word still to be written
  logic               acc_nonempty_q;  // the word at waddr_q already holds bytes
  logic               overflow_q;
  logic [  LEN_W-1:0] rem_q;  // capacity left
  logic [  LEN_W-1:0] bytes_q;  // bytes written so far
  logic [  OFS_W-1:0] ofs_q;  // offset of the next byte in its word
  logic [WADDR_W-1:0] waddr_q;  // word address of the next byte
  logic [ BEAT_W-1:0] burst_beats_q;  // words already in the open burst
  logic [ SLOT_W-1:0] slot_q;

  logic               open_fire;
  logic               beat_fire;
  logic               op_valid;  // a beat, or the flush of the last partial word
  logic [  CNT_W-1:0] op_nbytes;
  logic               op_last;
  logic               rem_ge_n;
  logic [  CNT_W-1:0] take;  // bytes of the beat inside the capacity
  logic               drop;
  logic [  CNT_W-1:0] end_pos;  // ofs_q + take, 0 .. 2*DATA_BYTES-1
  logic               word_done;  // the beat completes the word at waddr_q
  logic [  OFS_W-1:0] end_ofs;
  logic               spill;  // bytes spill into the next word
  logic               has_bytes;
  logic               op_emit;  // the op writes the word at waddr_q
  logic               op_final;  // the op ends the stream
  logic               blk_end;  // waddr_q is the last word of its block
  logic               op_close;  // the op closes the open burst
  logic [ BEAT_W-1:0] desc_lo;
  logic [ BEAT_W-1:0] desc_len;

  assign open_ready_o = ~open_q & ~flush_q & slot_avail_i;
  assign open_fire = open_valid_i & open_ready_o;
  assign dat_ready_o = open_q & ~flush_q & space_ok_i;
  assign beat_fire = dat_valid_i & dat_ready_o;
  assign op_valid = beat_fire | (flush_q & space_ok_i);
  assign op_nbytes = flush_q ? '0 : dat_nbytes_i;
  assign op_last = flush_q | dat_last_i;
  assign dat_full_o = open_q & (rem_q == '0);

  // Capacity cut: take = min(op_nbytes, rem_q).
  assign rem_ge_n = (rem_q[LEN_W-1:CNT_W] != '0) | (rem_q[CNT_W-1:0] >= op_nbytes);
  assign take = rem_ge_n ? op_nbytes : rem_q[CNT_W-1:0];
  assign drop = beat_fire & ~rem_ge_n;

  // Word boundary.
  assign end_pos = CNT_W'(ofs_q) + take;
  assign word_done = end_pos[OFS_W];
  assign end_ofs = end_pos[OFS_W-1:0];
  assign spill = word_done & (end_ofs != '0);
  assign has_bytes = acc_nonempty_q | (take != '0);
  assign op_emit = word_done | (op_last & has_bytes);
  assign op_final = op_last & ~spill;

  // Burst boundary: a burst ends at a block end or at the end of the stream. A stream may end
  // with an open burst and no word to write (its last word was completed earlier).
  assign blk_end = &waddr_q[BEAT_W-1:0];
  assign op_close = (op_emit & blk_end) | (op_final & (op_emit | (burst_beats_q != '0)));
  assign desc_lo = waddr_q[BEAT_W-1:0] - burst_beats_q;
  assign desc_len = op_emit ? burst_beats_q : burst_beats_q - 1'b1;

  // Events to the stream slots and the buffer.
  assign slot_alloc_o = open_fire;
  assign cur_slot_o = slot_q;
  assign burst_inc_o = op_valid & op_close;
  assign close_o = op_valid & op_final;
  assign close_bytes_o = bytes_q + LEN_W'(take);
  assign close_overflow_o = overflow_q | drop;
  assign rsv_word_o = op_valid & op_emit;
  assign rsv_desc_o = op_valid & op_close;

  // Control state.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      if (open_fire) begin
        open_q <= 1'b1;
      end else if (beat_fire && dat_last_i) begin
        open_q <= 1'b0;
      end
      if (op_valid) begin
        flush_q <= op_last & spill;
      end
    end
  end

  // Stream counters: loaded at the open, advanced by each op.
  always_ff @(posedge clk_i) begin
    if (open_fire) begin
      rem_q <= open_cap_i;
      bytes_q <= '0;
      ofs_q <= open_addr_i[OFS_W-1:0];
      waddr_q <= open_addr_i[AXI_ADDR_W-1:OFS_W];
      acc_nonempty_q <= 1'b0;
      burst_beats_q <= '0;
      overflow_q <= 1'b0;
      slot_q <= slot_idx_i;
    end else if (op_valid) begin
      rem_q <= rem_q - LEN_W'(take);
      bytes_q <= bytes_q + LEN_W'(take);
      ofs_q <= end_ofs;
      acc_nonempty_q <= ~op_final & (word_done ? spill : has_bytes);
      overflow_q <= overflow_q | drop;
      if (op_emit) begin
        waddr_q <= waddr_q + 1'b1;
      end
      if (op_close) begin
        burst_beats_q <= '0;
      end else if (op_emit) begin
        burst_beats_q <= burst_beats_q + 1'b1;
      end
    end
  end

  // Stage 1 output register.
  logic               p1_valid_q;
  logic [ DATA_W-1:0] p1_data_q;
  logic [  OFS_W-1:0] p1_ofs_q;
  logic [  CNT_W-1:0] p1_take_q;
  logic               p1_emit_q;
  logic               p1_close_q;
  logic [WADDR_W-1:0] p1_waddr_q;
  logic [ BEAT_W-1:0] p1_len_q;
  logic [ SLOT_W-1:0] p1_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= op_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid) begin
      p1_data_q  <= dat_data_i;
      p1_ofs_q   <= ofs_q;
      p1_take_q  <= take;
      p1_emit_q  <= op_emit;
      p1_close_q <= op_close;
      p1_waddr_q <= {waddr_q[WADDR_W-1:BEAT_W], desc_lo};
      p1_len_q   <= desc_len;
      p1_slot_q  <= slot_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: rotate by the low bits of the offset; byte masks
  // ---------------------------------------------------------------------------------------------
  logic [DATA_BYTES-1:0] s2_cur_mask;  // bytes of this word
  logic [DATA_BYTES-1:0] s2_spill_mask;  // bytes of the next word
  logic [     CNT_W-1:0] s2_end;

  assign s2_end = CNT_W'(p1_ofs_q) + p1_take_q;

  always_comb begin
    for (int unsigned j = 0; j < DATA_BYTES; j++) begin
      s2_cur_mask[j]   = (CNT_W'(j) >= CNT_W'(p1_ofs_q)) & (CNT_W'(j) < s2_end);
      s2_spill_mask[j] = (CNT_W'(j + DATA_BYTES) < s2_end);
    end
  end

  logic                  p2_valid_q;
  logic [    DATA_W-1:0] p2_data_q;
  logic [  ROT_HI_W-1:0] p2_rot_hi_q;
  logic [DATA_BYTES-1:0] p2_cur_mask_q;
  logic [DATA_BYTES-1:0] p2_spill_mask_q;
  logic                  p2_emit_q;
  logic                  p2_close_q;
  logic [   WADDR_W-1:0] p2_waddr_q;
  logic [    BEAT_W-1:0] p2_len_q;
  logic [    SLOT_W-1:0] p2_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_data_q <= rotl_bytes(p1_data_q, OFS_W'(p1_ofs_q[ROT_LO_W-1:0]));
      p2_rot_hi_q <= p1_ofs_q[OFS_W-1:ROT_LO_W];
      p2_cur_mask_q <= s2_cur_mask;
      p2_spill_mask_q <= s2_spill_mask;
      p2_emit_q <= p1_emit_q;
      p2_close_q <= p1_close_q;
      p2_waddr_q <= p1_waddr_q;
      p2_len_q <= p1_len_q;
      p2_slot_q <= p1_slot_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: rotate by the high bits of the offset
  // ---------------------------------------------------------------------------------------------
  logic                  p3_valid_q;
  logic [    DATA_W-1:0] p3_data_q;
  logic [DATA_BYTES-1:0] p3_cur_mask_q;
  logic [DATA_BYTES-1:0] p3_spill_mask_q;
  logic                  p3_emit_q;
  logic                  p3_close_q;
  logic [   WADDR_W-1:0] p3_waddr_q;
  logic [    BEAT_W-1:0] p3_len_q;
  logic [    SLOT_W-1:0] p3_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_data_q <= rotl_bytes(p2_data_q, {p2_rot_hi_q, ROT_LO_W'(0)});
      p3_cur_mask_q <= p2_cur_mask_q;
      p3_spill_mask_q <= p2_spill_mask_q;
      p3_emit_q <= p2_emit_q;
      p3_close_q <= p2_close_q;
      p3_waddr_q <= p2_waddr_q;
      p3_len_q <= p2_len_q;
      p3_slot_q <= p2_slot_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: merge into the partial word, write completed words and descriptors
  // ---------------------------------------------------------------------------------------------
  logic [    DATA_W-1:0] acc_data_q;  // bytes of the partial word
  logic [DATA_BYTES-1:0] acc_strb_q;  // which bytes of the partial word are filled
  logic [    DATA_W-1:0] merged_data;
  logic [DATA_BYTES-1:0] merged_strb;

  always_comb begin
    for (int unsigned j = 0; j < DATA_BYTES; j++) begin
      merged_data[8*j+:8] = p3_cur_mask_q[j] ? p3_data_q[8*j+:8] : acc_data_q[8*j+:8];
    end
  end

  assign merged_strb = acc_strb_q | p3_cur_mask_q;

  always_comb begin
    for (int unsigned j = 0; j < DATA_BYTES; j++) begin
      wr_data_o[8*j+:8] = merged_strb[j] ? merged_data[8*j+:8] : 8'h00;
    end
  end

  assign wr_valid_o = p3_valid_q & p3_emit_q;
  assign wr_strb_o = merged_strb;
  assign desc_push_o = p3_valid_q & p3_close_q;
  assign desc_waddr_o = p3_waddr_q;
  assign desc_len_o = p3_len_q;
  assign desc_slot_o = p3_slot_q;

  // The strobes of the partial word are control state: they must be empty between streams.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_strb_q <= '0;
    end else if (p3_valid_q) begin
      acc_strb_q <= p3_emit_q ? p3_spill_mask_q : merged_strb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q) begin
      acc_data_q <= p3_emit_q ? p3_data_q : merged_data;
    end
  end
endmodule : amp_wdma_pack
