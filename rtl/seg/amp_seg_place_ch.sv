// amp_seg_place_ch: output placement channel of one compression lane. Takes the segment's
// placement command (job slot, segment index, destination and capacity), then the encoder's
// open (its address and capacity are not used), and passes every encoder beat through a holding
// FIFO of HOLD_WORDS beats (amp_rdma_fifo on amp_ram_1r1w; data, byte count, last). When the
// segment's offset is known (off_valid_i) it opens the write DMA stream at dst + offset with
// capacity dst_cap - offset (0 past the capacity) and drains the FIFO to it, one beat per cycle.
// While the offset is unknown and the FIFO is full the encoder waits. The segment's size is
// final when the encoder's last beat enters (size_valid_o, size_o). dat_full to the encoder is
// the job's stop or the registered test base + bytes > dst_cap (base: the offset once known,
// else its lower bound base_i); over_o reports that test. The write DMA's status of the stream
// goes to the encoder; the channel is idle again once it is taken.
// Handshakes: valid/ready everywhere; the encoder's open is taken after the placement command.
// Latency: an encoder beat reaches the write DMA two cycles after it is taken, once the stream
// is open; open two cycles after the offset is known.
module amp_seg_place_ch
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned HOLD_WORDS = 256,
  parameter  int unsigned JOB_SLOTS  = 4,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  // Placement command (valid/ready)
  input logic pc_valid_i,
  output logic pc_ready_o,
  input logic [SLOT_W-1:0] pc_slot_i,
  input logic [1:0] pc_seg_i,
  input logic [AXI_ADDR_W-1:0] pc_dst_i,
  input logic [LEN_W-1:0] pc_cap_i,
  // Segment state for the slot bookkeeping
  output logic active_o,  // a segment is placed by this channel
  output logic [SLOT_W-1:0] slot_o,
  output logic [1:0] seg_o,
  output logic size_valid_o,  // the encoder's last beat has entered
  output logic [LEN_W-1:0] size_o,  // bytes the encoder gave
  input logic off_valid_i,  // the segment's offset is known
  input logic [LEN_W-1:0] off_i,
  input logic [LEN_W-1:0] base_i,  // lower bound of the offset (the slot's next)
  input logic stop_i,  // the job is stopped
  output logic over_o,  // the job's output certainly passes dst_cap
  // Encoder's writer port and the write DMA's
  amp_wr_if.dma enc,
  amp_wr_if.wr dma
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned ENTRY_W = DATA_BYTES * 8 + CNT_W + 1;
  localparam int unsigned FCOUNT_W = $clog2(HOLD_WORDS + 2);

  typedef enum logic [1:0] {
    CH_IDLE = 2'd0,  // no segment
    CH_OPEN = 2'd1,  // placement command taken, waiting for the encoder's open
    CH_RUN  = 2'd2,  // encoder beats through the FIFO; stream opened once the offset is known
    CH_STS  = 2'd3   // every beat delivered; the stream's status to the encoder
  } ch_state_e;

  ch_state_e                  state_q;
  logic      [    SLOT_W-1:0] slot_q;
  logic      [           1:0] seg_q;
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
  logic                       unused_enc_open;
  logic                       unused_count;

  if (HOLD_WORDS < 2 || (HOLD_WORDS & (HOLD_WORDS - 1)) != 0) begin : g_bad_hold
    $error("amp_seg_place_ch: HOLD_WORDS must be a power of two, at least 2");
  end

  // The encoder's open address, capacity and tag are replaced by the placement.
  assign unused_enc_open = ^{enc.open_addr, enc.open_cap, enc.open_tag};
  assign unused_count = ^f_count;

  // -------------------------------------------------------------------------------------------
  // Segment control
  // -------------------------------------------------------------------------------------------
  assign pc_ready_o = (state_q == CH_IDLE);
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
          if (sent_last_q) begin
            state_q <= CH_STS;
          end
        end
        CH_STS: begin
          if (enc.sts_valid && enc.sts_ready) begin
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
    if (state_q == CH_IDLE && pc_valid_i) begin
      slot_q <= pc_slot_i;
      seg_q  <= pc_seg_i;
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

  assign active_o      = (state_q != CH_IDLE);
  assign slot_o        = slot_q;
  assign seg_o         = seg_q;
  assign size_valid_o  = closed_q;
  assign size_o        = cnt_q;
  assign over_o        = over_q & (state_q != CH_IDLE);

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

  assign dma.open_valid = open_pend_q;
  assign dma.open_addr = open_addr_q;
  assign dma.open_cap = open_cap_q;
  assign dma.open_tag = '0;
  assign dma.dat_valid = f_head_valid & opened_q & ~sent_last_q;
  assign dma.dat_data = f_head_data[ENTRY_W-1-:DATA_BYTES*8];
  assign dma.dat_nbytes = f_head_data[CNT_W:1];
  assign dma.dat_last = f_head_data[0];
  assign f_pop = dma_fire;

  // Status of the stream to the encoder.
  assign enc.sts_valid = dma.sts_valid & (state_q == CH_STS);
  assign dma.sts_ready = enc.sts_ready & (state_q == CH_STS);
  assign enc.sts_bytes = dma.sts_bytes;
  assign enc.sts_overflow = dma.sts_overflow;
  assign enc.sts_err = dma.sts_err;
  assign enc.sts_resp = dma.sts_resp;

  logic unused_dma_full;
  assign unused_dma_full = dma.dat_full;
endmodule : amp_seg_place_ch
