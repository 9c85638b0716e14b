// amp_seg_place_ch: output placement channel of one compression lane. Takes the segment's
// placement command (slot, index k, tag, start, length, Huffman mode, dst, dst_cap), then the
// encoder's open (its address and capacity are not used), and passes every encoder beat through
// a holding FIFO of HOLD_WORDS beats (amp_rdma_fifo on amp_ram_1r1w). Its provisional region
// (amp_seg_place_rule) gives base and room. While the offset is unknown and the FIFO is nearly
// full, its oldest beats go to the compaction engine (pv_*) at dst + base, up to room bytes and
// below out_lb_i (a lower bound of the job's output size); past that the encoder waits. Once the
// offset is known the stream opens at dst + offset, capacity dst_cap - offset (0 past it); the
// provisional bytes are read back (rb_*, once durable) into it first, then the FIFO drains.
// size_valid_o: the encoder's last beat has entered and the read-back is over. dat_full: the
// job's stop or the registered test base + bytes > dst_cap (base_i bounds the offset until it
// is known); over_o reports that test. When the last beat has gone to the write DMA and every
// provisional chunk is durable, the segment's errors wait in a status register for the stream's
// status (statuses come in open order) and the channel takes the lane's next command. hold_o:
// the segment waits on a nearly full FIFO and no provisional beat may leave (no room, or the
// output bound not reached): its feeder stays on its reserved credits.
// Handshakes: valid/ready; pv beats held until taken. Latency: an encoder beat reaches the
// write DMA two cycles after it is taken once the stream is open; open three cycles after the
// offset is known.
module amp_seg_place_ch
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned HOLD_WORDS = 256,
  parameter  int unsigned JOB_SLOTS  = 4,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  // Placement command (valid/ready)
  input logic pc_valid_i,
  output logic pc_ready_o,
  input logic [SLOT_W-1:0] pc_slot_i,
  input logic [SEG_IDX_W-1:0] pc_seg_i,
  input logic [TAG_W-1:0] pc_tag_i,
  input logic [LEN_W-1:0] pc_start_i,
  input logic [LEN_W-1:0] pc_len_i,
  input logic [1:0] pc_huff_i,
  input logic [AXI_ADDR_W-1:0] pc_dst_i,
  input logic [LEN_W-1:0] pc_cap_i,
  // Segment state for the slot bookkeeping
  output logic active_o,  // a segment is placed by this channel
  output logic [SLOT_W-1:0] slot_o,
  output logic [SEG_IDX_W-1:0] seg_o,
  output logic size_valid_o,  // size final and read-back over
  output logic [LEN_W-1:0] size_o,  // bytes the encoder gave
  input logic off_valid_i,  // the segment's offset is known
  input logic [LEN_W-1:0] off_i,
  input logic [LEN_W-1:0] base_i,  // lower bound of the offset (the slot's next)
  input logic [LEN_W-1:0] out_lb_i,  // lower bound of the job's output size
  input logic stop_i,  // the job is stopped
  output logic over_o,  // the job's output certainly passes dst_cap
  output logic hold_o,  // waiting on the FIFO: no shared read credits
  // Provisional beats to the compaction engine
  output logic pv_valid_o,
  input logic pv_ready_i,
  output logic [AXI_ADDR_W-1:0] pv_addr_o,  // address of the next provisional byte
  output logic [TAG_W-1:0] tag_o,
  output logic [DATA_BYTES*8-1:0] pv_data_o,
  output logic [CNT_W-1:0] pv_nbytes_o,
  output logic pv_clr_o,
  input logic pv_durable_i,
  input logic pv_err_i,
  input logic [1:0] pv_resp_i,
  // Read-back of the provisional bytes
  output logic rb_req_o,
  output logic [AXI_ADDR_W-1:0] rb_addr_o,
  output logic [LEN_W-1:0] rb_len_o,
  input logic rb_gnt_i,
  input logic rb_valid_i,
  output logic rb_ready_o,
  input logic [DATA_BYTES*8-1:0] rb_data_i,
  input logic [CNT_W-1:0] rb_nbytes_i,
  input logic rb_last_i,
  input logic rb_err_i,
  input logic [1:0] rb_resp_i,
  // Encoder's writer port and the write DMA's
  amp_wr_if.dma enc,
  amp_wr_if.wr dma
);
  localparam int unsigned ENTRY_W = DATA_BYTES * 8 + CNT_W + 1;
  localparam int unsigned FCOUNT_W = $clog2(HOLD_WORDS + 2);
  // Provisional beats leave while the FIFO holds this many or more; the feeder is held from
  // three quarters full when no provisional room is left.
  localparam int unsigned PV_LEVEL = HOLD_WORDS - 2;
  localparam int unsigned HOLD_LEVEL = HOLD_WORDS - HOLD_WORDS / 4;
  localparam logic [LEN_W-1:0] PV_MARGIN = LEN_W'(2 * DATA_BYTES);
  // The output bound is compared with an offset two cycles old: four beats of margin.
  localparam logic [LEN_W-1:0] LB_MARGIN = LEN_W'(4 * DATA_BYTES);

  typedef enum logic [1:0] {
    CH_IDLE = 2'd0,  // no segment (an earlier one may still wait for its status)
    CH_OPEN = 2'd1,  // placement command taken, waiting for the encoder's open
    CH_RUN  = 2'd2   // encoder beats through the FIFO; stream opened once the offset is known
  } ch_state_e;

  ch_state_e                  state_q;
  logic      [    SLOT_W-1:0] slot_q;
  logic      [ SEG_IDX_W-1:0] seg_q;
  logic      [     TAG_W-1:0] tag_q;
  logic      [AXI_ADDR_W-1:0] dst_q;
  logic      [     LEN_W-1:0] cap_q;
  logic      [     LEN_W-1:0] cnt_q;  // bytes the encoder gave
  logic                       closed_q;  // the encoder's last beat has entered
  logic                       known_q;  // offset known
  logic      [     LEN_W-1:0] off_q;
  logic                       opened_q;  // write DMA stream open
  logic                       open_pend_q;  // stream open presented
  logic      [AXI_ADDR_W-1:0] open_addr_q;
  logic      [     LEN_W-1:0] open_cap_q;
  logic                       sent_last_q;  // the last beat went to the write DMA
  logic      [     LEN_W-1:0] sum_q;  // base + bytes
  logic                       over_q;
  // Provisional region and beats
  logic                       rule_done;
  logic      [     LEN_W-1:0] rule_base;
  logic      [     LEN_W-1:0] rule_room;
  logic      [AXI_ADDR_W-1:0] pv_base_q;  // dst + base
  logic      [     LEN_W-1:0] pv_bytes_q;  // bytes written provisionally
  logic                       room_ok_q;  // room for two more beats
  logic      [     LEN_W-1:0] pv_off_q;  // base + bytes written provisionally
  logic                       lb_ok_q;  // the next beats lie below the job's output bound
  logic                       level_pv_q;  // FIFO at the provisional level
  logic                       level_hold_q;  // FIFO at the hold level
  logic                       pv_hold_q;  // a provisional beat is offered and not taken
  logic                       pv_cond;
  logic                       pv_fire;
  logic                       hold_q;
  // Read-back
  logic                       rb_dec_q;  // decided, after the last provisional beat
  logic                       rb_need_q;
  logic                       rb_gnt_q;
  logic                       rb_done_q;  // last read-back beat passed to the stream
  logic                       rb_err_q;
  logic      [           1:0] rb_resp_q;
  logic                       rb_phase;
  logic                       fifo_phase;
  logic                       rb_fire;
  // FIFO
  logic                       f_push;
  logic                       f_push_ready;
  logic      [   ENTRY_W-1:0] f_push_data;
  logic                       f_head_valid;
  logic      [   ENTRY_W-1:0] f_head_data;
  logic                       f_pop;
  logic      [  FCOUNT_W-1:0] f_count;
  logic                       enc_fire;
  logic                       dma_fire;
  logic                       pc_fire;
  logic                       unused_enc_open;
  // Status wait: a segment whose last beat was sent, with its provisional and read-back errors
  logic                       seg_end;
  logic                       sts_fire;
  logic                       sw_valid_q;
  logic                       sw_err_q;
  logic      [           1:0] sw_resp_q;

  if (HOLD_WORDS < 8 || (HOLD_WORDS & (HOLD_WORDS - 1)) != 0) begin : g_bad_hold
    $error("amp_seg_place_ch: HOLD_WORDS must be a power of two, at least 8");
  end

  // The encoder's open address, capacity and tag are replaced by the placement.
  assign unused_enc_open = ^{enc.open_addr, enc.open_cap, enc.open_tag};

  // -------------------------------------------------------------------------------------------
  // Segment control
  // -------------------------------------------------------------------------------------------
  assign pc_ready_o = (state_q == CH_IDLE);
  assign pc_fire = pc_valid_i & pc_ready_o;
  assign enc.open_ready = (state_q == CH_OPEN);
  assign enc_fire = enc.dat_valid & enc.dat_ready;
  assign dma_fire = dma.dat_valid & dma.dat_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= CH_IDLE;
      closed_q    <= 1'b0;
      known_q     <= 1'b0;
      opened_q    <= 1'b0;
      open_pend_q <= 1'b0;
      sent_last_q <= 1'b0;
      over_q      <= 1'b0;
    end else begin
      unique case (state_q)
        CH_IDLE: begin
          if (pc_valid_i) begin
            state_q     <= CH_OPEN;
            closed_q    <= 1'b0;
            known_q     <= 1'b0;
            opened_q    <= 1'b0;
            open_pend_q <= 1'b0;
            sent_last_q <= 1'b0;
            over_q      <= 1'b0;
          end
        end
        CH_OPEN: begin
          if (enc.open_valid) begin
            state_q <= CH_RUN;
          end
        end
        CH_RUN: begin
          if (seg_end) begin
            state_q <= CH_IDLE;
          end
        end
        default: begin
          state_q <= CH_IDLE;
        end
      endcase
      if (state_q != CH_IDLE) begin
        if (enc_fire && enc.dat_last) begin
          closed_q <= 1'b1;
        end
        if (off_valid_i && !known_q) begin
          known_q <= 1'b1;
        end
        // The stream opens once the offset is known and the encoder has opened.
        if (known_q && state_q == CH_RUN && !opened_q && !open_pend_q) begin
          open_pend_q <= 1'b1;
        end else if (dma.open_valid && dma.open_ready) begin
          open_pend_q <= 1'b0;
          opened_q    <= 1'b1;
        end
        if (dma_fire && dma.dat_last) begin
          sent_last_q <= 1'b1;
        end
        over_q <= (sum_q > cap_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pc_fire) begin
      slot_q <= pc_slot_i;
      seg_q  <= pc_seg_i;
      tag_q  <= pc_tag_i;
      dst_q  <= pc_dst_i;
      cap_q  <= pc_cap_i;
      cnt_q  <= '0;
    end else if (enc_fire) begin
      cnt_q <= cnt_q + LEN_W'(enc.dat_nbytes);
    end
    if (off_valid_i && !known_q) begin
      off_q <= off_i;
    end
    // Stream address and capacity, registered before the open is presented.
    if (known_q && !open_pend_q && !opened_q) begin
      open_addr_q <= dst_q + AXI_ADDR_W'(off_q);
      open_cap_q  <= (off_q >= cap_q) ? '0 : cap_q - off_q;
    end
    // Cleared while idle, so the first test of a segment never sees the previous one's count.
    if (state_q == CH_IDLE) begin
      sum_q <= '0;
    end else begin
      sum_q <= (known_q ? off_q : base_i) + cnt_q;
    end
  end

  assign active_o     = (state_q != CH_IDLE);
  assign slot_o       = slot_q;
  assign seg_o        = seg_q;
  assign size_valid_o = closed_q & rb_dec_q & (~rb_need_q | rb_done_q);
  assign size_o       = cnt_q;
  assign over_o       = over_q & (state_q != CH_IDLE);
  assign tag_o        = tag_q;

  // -------------------------------------------------------------------------------------------
  // Provisional region and beats
  // -------------------------------------------------------------------------------------------
  amp_seg_place_rule u_rule (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .load_i (pc_fire),
    .seg_i  (pc_seg_i),
    .start_i(pc_start_i),
    .len_i  (pc_len_i),
    .huff_i (pc_huff_i),
    .cap_i  (pc_cap_i),
    .done_o (rule_done),
    .base_o (rule_base),
    .room_o (rule_room)
  );

  // New provisional beats only while the offset is unknown and the job runs; an offered beat is
  // held until the engine takes it.
  assign pv_cond = (state_q == CH_RUN) & ~known_q & ~stop_i & room_ok_q & lb_ok_q & level_pv_q;
  assign pv_valid_o = f_head_valid & (pv_cond | pv_hold_q);
  assign pv_fire = pv_valid_o & pv_ready_i;
  assign pv_addr_o = pv_base_q + AXI_ADDR_W'(pv_bytes_q);
  assign pv_data_o = f_head_data[ENTRY_W-1-:DATA_BYTES*8];
  assign pv_nbytes_o = f_head_data[CNT_W:1];
  assign pv_clr_o = pc_fire;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pv_hold_q    <= 1'b0;
      room_ok_q    <= 1'b0;
      lb_ok_q      <= 1'b0;
      level_pv_q   <= 1'b0;
      level_hold_q <= 1'b0;
      hold_q       <= 1'b0;
    end else begin
      pv_hold_q <= pv_valid_o & ~pv_ready_i;
      // With the count one beat behind, two beats of margin keep every beat inside the room.
      room_ok_q    <= (state_q == CH_RUN) & rule_done & (rule_room >= PV_MARGIN) &
          (pv_bytes_q <= rule_room - PV_MARGIN);
      // A provisional byte is written only below a lower bound of the job's final output
      // size, so a final byte overwrites it and nothing is left past the stream.
      lb_ok_q <= (state_q == CH_RUN) & rule_done & (out_lb_i >= LB_MARGIN) &
          (pv_off_q <= out_lb_i - LB_MARGIN);
      level_pv_q <= (f_count >= FCOUNT_W'(PV_LEVEL));
      level_hold_q <= (f_count >= FCOUNT_W'(HOLD_LEVEL));
      // Held whenever no provisional beat can leave: no room, the output bound not reached, or
      // the job stopped. With the bound unmet and the feeder on shared credits, the waiting
      // lane would keep the whole pool and starve the earlier segment it waits for.
      hold_q <= (state_q == CH_RUN) & ~known_q & level_hold_q & ~(room_ok_q & lb_ok_q & ~stop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pc_fire) begin
      pv_bytes_q <= '0;
    end else if (pv_fire) begin
      pv_bytes_q <= pv_bytes_q + LEN_W'(pv_nbytes_o);
    end
    pv_base_q <= dst_q + AXI_ADDR_W'(rule_base);
    pv_off_q  <= rule_base + pv_bytes_q;
  end

  assign hold_o = hold_q;

  // -------------------------------------------------------------------------------------------
  // Read-back: decided once the offset is known and no provisional beat is offered; skipped
  // for a stopped job (no further write of it is needed).
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rb_dec_q  <= 1'b0;
      rb_need_q <= 1'b0;
      rb_gnt_q  <= 1'b0;
      rb_done_q <= 1'b0;
      rb_err_q  <= 1'b0;
    end else if (pc_fire) begin
      rb_dec_q  <= 1'b0;
      rb_need_q <= 1'b0;
      rb_gnt_q  <= 1'b0;
      rb_done_q <= 1'b0;
      rb_err_q  <= 1'b0;
    end else begin
      if (known_q && !rb_dec_q && !pv_valid_o) begin
        rb_dec_q  <= 1'b1;
        rb_need_q <= (pv_bytes_q != '0) & ~stop_i;
      end
      if (rb_gnt_i) begin
        rb_gnt_q <= 1'b1;
      end
      if (rb_fire && rb_last_i) begin
        rb_done_q <= 1'b1;
      end
      if (rb_fire && rb_err_i) begin
        rb_err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_fire && rb_err_i && !rb_err_q) begin
      rb_resp_q <= rb_resp_i;
    end
  end

  assign rb_req_o      = rb_need_q & ~rb_gnt_q;
  assign rb_addr_o     = pv_base_q;
  assign rb_len_o      = pv_bytes_q;
  assign rb_phase      = rb_dec_q & rb_need_q & ~rb_done_q;
  assign fifo_phase    = rb_dec_q & (~rb_need_q | rb_done_q);
  assign rb_ready_o    = rb_phase & opened_q & ~sent_last_q & dma.dat_ready;
  assign rb_fire       = rb_valid_i & rb_ready_o;

  // -------------------------------------------------------------------------------------------
  // Encoder beats through the holding FIFO to the write DMA
  // -------------------------------------------------------------------------------------------
  assign enc.dat_ready = (state_q == CH_RUN) & ~closed_q & f_push_ready;
  assign enc.dat_full  = (stop_i | over_q) & (state_q != CH_IDLE);
  assign f_push        = enc_fire;
  assign f_push_data   = {enc.dat_data, enc.dat_nbytes, enc.dat_last};

  amp_rdma_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(HOLD_WORDS)
  ) u_hold (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(f_push),
    .push_ready_o(f_push_ready),
    .push_data_i (f_push_data),
    .head_valid_o(f_head_valid),
    .head_data_o (f_head_data),
    .pop_i       (f_pop),
    .count_o     (f_count)
  );

  // The stream takes the read-back beats first (never the stream's last), then the FIFO.
  assign dma.open_valid = open_pend_q;
  assign dma.open_addr = open_addr_q;
  assign dma.open_cap = open_cap_q;
  assign dma.open_tag = tag_q;
  assign dma.dat_valid  = opened_q & ~sent_last_q &
      (rb_phase ? rb_valid_i : (fifo_phase & f_head_valid));
  assign dma.dat_data = rb_phase ? rb_data_i : f_head_data[ENTRY_W-1-:DATA_BYTES*8];
  assign dma.dat_nbytes = rb_phase ? rb_nbytes_i : f_head_data[CNT_W:1];
  assign dma.dat_last = ~rb_phase & f_head_data[0];
  assign f_pop = (dma_fire & ~rb_phase) | pv_fire;

  // Segment end: every beat went to the write DMA and every provisional chunk is durable; the
  // segment's errors move to the status register, which must be free (or freed in this cycle).
  // The compaction engine clears the lane's chunk error with the next command, after this.
  assign seg_end = (state_q == CH_RUN) & sent_last_q & pv_durable_i & (~sw_valid_q | sts_fire);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sw_valid_q <= 1'b0;
    end else if (seg_end) begin
      sw_valid_q <= 1'b1;
    end else if (sts_fire) begin
      sw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_end) begin
      sw_err_q  <= pv_err_i | rb_err_q;
      sw_resp_q <= pv_err_i ? pv_resp_i : rb_resp_q;
    end
  end

  // Status of the segment to the encoder: the stream's, with the provisional chunks' and the
  // read-back's errors. The write DMA returns the port's statuses in open order, and at most one
  // segment waits in the status register, so the status belongs to it.
  assign enc.sts_valid = dma.sts_valid & sw_valid_q;
  assign dma.sts_ready = enc.sts_ready & sw_valid_q;
  assign sts_fire = enc.sts_valid & enc.sts_ready;
  assign enc.sts_bytes = dma.sts_bytes;
  assign enc.sts_overflow = dma.sts_overflow;
  assign enc.sts_err = dma.sts_err | sw_err_q;
  assign enc.sts_resp = dma.sts_err ? dma.sts_resp : sw_resp_q;

  logic unused_dma_full;
  assign unused_dma_full = dma.dat_full;
endmodule : amp_seg_place_ch
