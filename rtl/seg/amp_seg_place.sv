// amp_seg_place: output placement of the compression lanes. One channel per lane
// (amp_seg_place_ch) between the lane's encoder and its write DMA port. Per job slot it keeps
// next_seg, the lowest segment of the job whose size is not yet final, and next_off, its offset
// (the sum of the earlier segments' sizes); both are cleared by slot_start_i. Each cycle, per
// slot, the channel that places segment next_seg learns its offset (off_valid), and once its
// size is final next_off grows by it and next_seg moves on, so segment k's offset is known after
// the sizes of segments 0 .. k-1 (a size counts once its provisional bytes are read back).
// slot_full_o[s] is high while a channel of slot s finds the job's output certain to pass
// dst_cap; slot_stop_i[s] raises dat_full to every encoder of the slot. The compaction engine
// (amp_seg_comp) writes the channels' provisional beats through wr_comp and reads them back
// through rd_comp; hold_o[l] keeps lane l's feeder on its reserved read credits.
// Handshakes: see amp_seg_place_ch. Latency: an offset reaches its channel one cycle after the
// previous segment's size is final.
module amp_seg_place
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned HOLD_WORDS = 256,
  parameter  int unsigned JOB_SLOTS  = 2 * NUM_CLANES,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  // Placement commands, one per lane (valid/ready)
  input  logic         [NUM_CLANES-1:0]                 pc_valid_i,
  output logic         [NUM_CLANES-1:0]                 pc_ready_o,
  input  logic         [NUM_CLANES-1:0][    SLOT_W-1:0] pc_slot_i,
  input  logic         [NUM_CLANES-1:0][ SEG_IDX_W-1:0] pc_seg_i,
  input  logic         [NUM_CLANES-1:0][     TAG_W-1:0] pc_tag_i,
  input  logic         [NUM_CLANES-1:0][     LEN_W-1:0] pc_start_i,
  input  logic         [NUM_CLANES-1:0][     LEN_W-1:0] pc_len_i,
  input  logic         [NUM_CLANES-1:0][           1:0] pc_huff_i,
  input  logic         [NUM_CLANES-1:0][AXI_ADDR_W-1:0] pc_dst_i,
  input  logic         [NUM_CLANES-1:0][     LEN_W-1:0] pc_cap_i,
  // Job slots
  input  logic         [ JOB_SLOTS-1:0]                 slot_start_i,
  input  logic         [ JOB_SLOTS-1:0]                 slot_stop_i,
  output logic         [ JOB_SLOTS-1:0]                 slot_full_o,
  // Feeder hold per lane (no shared read credits while the segment waits)
  output logic         [NUM_CLANES-1:0]                 hold_o,
  // Encoders' writer ports and the write DMA's
         amp_wr_if.dma                                  enc_wr      [NUM_CLANES],
         amp_wr_if.wr                                   dma_wr      [NUM_CLANES],
  // Compaction engine's write DMA and read DMA ports
         amp_wr_if.wr                                   wr_comp,
         amp_rd_if.req                                  rd_comp
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);

  logic [  NUM_CLANES-1:0]                   ch_active;
  logic [  NUM_CLANES-1:0][      SLOT_W-1:0] ch_slot;
  logic [  NUM_CLANES-1:0][   SEG_IDX_W-1:0] ch_seg;
  logic [  NUM_CLANES-1:0]                   ch_size_valid;
  logic [  NUM_CLANES-1:0][       LEN_W-1:0] ch_size;
  logic [  NUM_CLANES-1:0]                   ch_off_valid;
  logic [  NUM_CLANES-1:0][       LEN_W-1:0] ch_base;
  logic [  NUM_CLANES-1:0]                   ch_stop;
  logic [  NUM_CLANES-1:0]                   ch_over;
  logic [   JOB_SLOTS-1:0][   SEG_CNT_W-1:0] next_seg_q;
  logic [   JOB_SLOTS-1:0][       LEN_W-1:0] next_off_q;
  logic [  NUM_CLANES-1:0]                   ch_is_next;  // the channel places its slot's next_seg
  // Lower bound of each job's output size: the sum of its channels' byte counts
  logic [  NUM_CLANES-1:0][       LEN_W-1:0] cnt_snap_q;  // count of an active channel, else 0
  logic [  NUM_CLANES-1:0][      SLOT_W-1:0] slot_snap_q;
  logic [   JOB_SLOTS-1:0][       LEN_W-1:0] lb_lo_q;  // channels 0 and 1 of the slot
  logic [   JOB_SLOTS-1:0][       LEN_W-1:0] lb_hi_q;  // channels 2 and 3 of the slot
  logic [   JOB_SLOTS-1:0][       LEN_W-1:0] lb_q;
  // Channels and the compaction engine
  logic [  NUM_CLANES-1:0]                   pv_valid;
  logic [  NUM_CLANES-1:0]                   pv_ready;
  logic [  NUM_CLANES-1:0][  AXI_ADDR_W-1:0] pv_addr;
  logic [  NUM_CLANES-1:0][       TAG_W-1:0] ch_tag;
  logic [  NUM_CLANES-1:0][DATA_BYTES*8-1:0] pv_data;
  logic [  NUM_CLANES-1:0][       CNT_W-1:0] pv_nbytes;
  logic [  NUM_CLANES-1:0]                   pv_clr;
  logic [  NUM_CLANES-1:0]                   pv_durable;
  logic [  NUM_CLANES-1:0]                   pv_err;
  logic [  NUM_CLANES-1:0][             1:0] pv_resp;
  logic [  NUM_CLANES-1:0]                   rb_req;
  logic [  NUM_CLANES-1:0][  AXI_ADDR_W-1:0] rb_addr;
  logic [  NUM_CLANES-1:0][       LEN_W-1:0] rb_len;
  logic [  NUM_CLANES-1:0]                   rb_gnt;
  logic [  NUM_CLANES-1:0]                   rb_valid;
  logic [  NUM_CLANES-1:0]                   rb_ready;
  logic [DATA_BYTES*8-1:0]                   rb_data;
  logic [       CNT_W-1:0]                   rb_nbytes;
  logic                                      rb_last;
  logic                                      rb_err;
  logic [             1:0]                   rb_resp;

  // -------------------------------------------------------------------------------------------
  // Channels
  // -------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_ch
    assign ch_is_next[l] = ch_active[l] & (SEG_CNT_W'(ch_seg[l]) == next_seg_q[ch_slot[l]]);
    assign ch_off_valid[l] = ch_is_next[l];
    assign ch_base[l] = next_off_q[ch_slot[l]];
    assign ch_stop[l] = slot_stop_i[ch_slot[l]];

    amp_seg_place_ch #(
      .DATA_BYTES(DATA_BYTES),
      .HOLD_WORDS(HOLD_WORDS),
      .JOB_SLOTS (JOB_SLOTS)
    ) u_ch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pc_valid_i  (pc_valid_i[l]),
      .pc_ready_o  (pc_ready_o[l]),
      .pc_slot_i   (pc_slot_i[l]),
      .pc_seg_i    (pc_seg_i[l]),
      .pc_tag_i    (pc_tag_i[l]),
      .pc_start_i  (pc_start_i[l]),
      .pc_len_i    (pc_len_i[l]),
      .pc_huff_i   (pc_huff_i[l]),
      .pc_dst_i    (pc_dst_i[l]),
      .pc_cap_i    (pc_cap_i[l]),
      .active_o    (ch_active[l]),
      .slot_o      (ch_slot[l]),
      .seg_o       (ch_seg[l]),
      .size_valid_o(ch_size_valid[l]),
      .size_o      (ch_size[l]),
      .off_valid_i (ch_off_valid[l]),
      .off_i       (ch_base[l]),
      .base_i      (ch_base[l]),
      .out_lb_i    (lb_q[ch_slot[l]]),
      .stop_i      (ch_stop[l]),
      .over_o      (ch_over[l]),
      .hold_o      (hold_o[l]),
      .pv_valid_o  (pv_valid[l]),
      .pv_ready_i  (pv_ready[l]),
      .pv_addr_o   (pv_addr[l]),
      .tag_o       (ch_tag[l]),
      .pv_data_o   (pv_data[l]),
      .pv_nbytes_o (pv_nbytes[l]),
      .pv_clr_o    (pv_clr[l]),
      .pv_durable_i(pv_durable[l]),
      .pv_err_i    (pv_err[l]),
      .pv_resp_i   (pv_resp[l]),
      .rb_req_o    (rb_req[l]),
      .rb_addr_o   (rb_addr[l]),
      .rb_len_o    (rb_len[l]),
      .rb_gnt_i    (rb_gnt[l]),
      .rb_valid_i  (rb_valid[l]),
      .rb_ready_o  (rb_ready[l]),
      .rb_data_i   (rb_data),
      .rb_nbytes_i (rb_nbytes),
      .rb_last_i   (rb_last),
      .rb_err_i    (rb_err),
      .rb_resp_i   (rb_resp),
      .enc         (enc_wr[l]),
      .dma         (dma_wr[l])
    );
  end

  // -------------------------------------------------------------------------------------------
  // Output lower bound per slot, in three register stages from one snapshot of the channels'
  // counts. A count never exceeds its segment's final size and every active channel of a slot
  // holds a different segment of its job, so the sum never exceeds the job's output size; a
  // segment that has left its channel only makes the bound smaller.
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      cnt_snap_q[l]  <= ch_active[l] ? ch_size[l] : '0;
      slot_snap_q[l] <= ch_slot[l];
    end
  end

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_lb
    logic [3:0][LEN_W-1:0] part;  // the slot's share of each channel (0 past NUM_CLANES)

    always_comb begin
      part = '0;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        part[l] = (slot_snap_q[l] == SLOT_W'(s)) ? cnt_snap_q[l] : '0;
      end
    end

    always_ff @(posedge clk_i) begin
      lb_lo_q[s] <= part[0] + part[1];
      lb_hi_q[s] <= part[2] + part[3];
      lb_q[s]    <= lb_lo_q[s] + lb_hi_q[s];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Compaction engine
  // -------------------------------------------------------------------------------------------
  amp_seg_comp #(
    .NUM_CLANES(NUM_CLANES),
    .DATA_BYTES(DATA_BYTES)
  ) u_comp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pv_valid_i  (pv_valid),
    .pv_ready_o  (pv_ready),
    .pv_addr_i   (pv_addr),
    .pv_tag_i    (ch_tag),
    .pv_data_i   (pv_data),
    .pv_nbytes_i (pv_nbytes),
    .pv_clr_i    (pv_clr),
    .pv_durable_o(pv_durable),
    .pv_err_o    (pv_err),
    .pv_resp_o   (pv_resp),
    .rb_req_i    (rb_req),
    .rb_addr_i   (rb_addr),
    .rb_len_i    (rb_len),
    .rb_tag_i    (ch_tag),
    .rb_gnt_o    (rb_gnt),
    .rb_valid_o  (rb_valid),
    .rb_ready_i  (rb_ready),
    .rb_data_o   (rb_data),
    .rb_nbytes_o (rb_nbytes),
    .rb_last_o   (rb_last),
    .rb_err_o    (rb_err),
    .rb_resp_o   (rb_resp),
    .wr          (wr_comp),
    .rd          (rd_comp)
  );

  // -------------------------------------------------------------------------------------------
  // Slot bookkeeping: at most one segment of a slot is next_seg, so at most one channel
  // advances a slot per cycle.
  // -------------------------------------------------------------------------------------------
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    logic             adv;
    logic [LEN_W-1:0] adv_size;

    always_comb begin
      adv      = 1'b0;
      adv_size = '0;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        if (ch_is_next[l] && ch_size_valid[l] && ch_slot[l] == SLOT_W'(s)) begin
          adv      = 1'b1;
          adv_size = ch_size[l];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        next_seg_q[s] <= '0;
      end else if (slot_start_i[s]) begin
        next_seg_q[s] <= '0;
      end else if (adv) begin
        next_seg_q[s] <= next_seg_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_start_i[s]) begin
        next_off_q[s] <= '0;
      end else if (adv) begin
        next_off_q[s] <= next_off_q[s] + adv_size;
      end
    end

    always_comb begin
      slot_full_o[s] = 1'b0;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        if (ch_over[l] && ch_slot[l] == SLOT_W'(s)) begin
          slot_full_o[s] = 1'b1;
        end
      end
    end
  end
endmodule : amp_seg_place
