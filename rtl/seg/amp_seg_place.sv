// amp_seg_place: output placement of the compression lanes. One channel per lane
// (amp_seg_place_ch) between the lane's encoder and its write DMA port. Per job slot it keeps
// next_seg, the lowest segment of the job whose size is not yet final, and next_off, its offset
// (the sum of the earlier segments' sizes); both are cleared by slot_start_i. Each cycle, per
// slot, the channel that places segment next_seg learns its offset (off_valid), and once its
// size is final next_off grows by it and next_seg moves on, so segment k's offset is known after
// the sizes of segments 0 .. k-1. slot_full_o[s] is high while a channel of slot s finds the
// job's output certain to pass dst_cap; slot_stop_i[s] raises dat_full to every encoder of the
// slot.
// Handshakes: see amp_seg_place_ch. Latency: an offset reaches its channel one cycle after the
// previous segment's size is final.
module amp_seg_place
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned HOLD_WORDS = 256,
  localparam int unsigned JOB_SLOTS  = NUM_CLANES,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  // Placement commands, one per lane (valid/ready)
  input  logic         [NUM_CLANES-1:0]                 pc_valid_i,
  output logic         [NUM_CLANES-1:0]                 pc_ready_o,
  input  logic         [NUM_CLANES-1:0][    SLOT_W-1:0] pc_slot_i,
  input  logic         [NUM_CLANES-1:0][           1:0] pc_seg_i,
  input  logic         [NUM_CLANES-1:0][AXI_ADDR_W-1:0] pc_dst_i,
  input  logic         [NUM_CLANES-1:0][     LEN_W-1:0] pc_cap_i,
  // Job slots
  input  logic         [ JOB_SLOTS-1:0]                 slot_start_i,
  input  logic         [ JOB_SLOTS-1:0]                 slot_stop_i,
  output logic         [ JOB_SLOTS-1:0]                 slot_full_o,
  // Encoders' writer ports and the write DMA's
         amp_wr_if.dma                                  enc_wr      [NUM_CLANES],
         amp_wr_if.wr                                   dma_wr      [NUM_CLANES]
);
  logic [NUM_CLANES-1:0]             ch_active;
  logic [NUM_CLANES-1:0][SLOT_W-1:0] ch_slot;
  logic [NUM_CLANES-1:0][       1:0] ch_seg;
  logic [NUM_CLANES-1:0]             ch_size_valid;
  logic [NUM_CLANES-1:0][ LEN_W-1:0] ch_size;
  logic [NUM_CLANES-1:0]             ch_off_valid;
  logic [NUM_CLANES-1:0][ LEN_W-1:0] ch_base;
  logic [NUM_CLANES-1:0]             ch_stop;
  logic [NUM_CLANES-1:0]             ch_over;
  logic [ JOB_SLOTS-1:0][       2:0] next_seg_q;
  logic [ JOB_SLOTS-1:0][ LEN_W-1:0] next_off_q;
  logic [NUM_CLANES-1:0]             ch_is_next;  // the channel places its slot's next_seg

  // -------------------------------------------------------------------------------------------
  // Channels
  // -------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_ch
    assign ch_is_next[l] = ch_active[l] & (3'(ch_seg[l]) == next_seg_q[ch_slot[l]]);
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
      .stop_i      (ch_stop[l]),
      .over_o      (ch_over[l]),
      .enc         (enc_wr[l]),
      .dma         (dma_wr[l])
    );
  end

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
        next_seg_q[s] <= next_seg_q[s] + 3'd1;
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
