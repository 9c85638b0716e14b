// amp_seg_place_ch_chk: checker bound to every amp_seg_place_ch (output placement channel of one
// lane), written from the output placement page. A channel places one segment at a time (from
// its placement command to its stream's last beat) and may take the next command while the
// previous segment's status is still due, so at most two segments wait for their status, and
// the statuses go to the encoder in placement order. Per segment: the write DMA stream opens at
// most once, only after the segment's offset is known, at dst_addr plus that offset with
// capacity dst_cap less the offset (0 past the capacity); no beat reaches the write DMA before
// the open or after the last beat; dat_ready to the encoder is low only while the holding FIFO
// is full or no stream is open and the offset is unknown; a status only for a segment whose
// last beat went to the write DMA; the offset does not change once known; open and data held
// stable until ready; over_o raises dat_full; the final size the channel reports equals the
// bytes the encoder gave (so amp_seg_place_chk's offsets are sums of the earlier segments'
// bytes). Covers: an encoder beat refused with the FIFO
// full, a stream opened after beats were held, a command taken while a status is due.
module amp_seg_place_ch_chk
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned JOB_SLOTS  = 4,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  // Placement command and offset
  input logic                    pc_valid_i,
  input logic                    pc_ready_o,
  input logic [  AXI_ADDR_W-1:0] pc_dst_i,
  input logic [       LEN_W-1:0] pc_cap_i,
  input logic                    off_valid_i,
  input logic [       LEN_W-1:0] off_i,
  input logic                    over_o,
  // Segment size for the slot bookkeeping
  input logic                    size_valid_o,
  input logic [       LEN_W-1:0] size_o,
  // Holding FIFO room (internal)
  input logic                    f_push_ready,
  // Encoder side
  input logic                    enc_open_valid,
  input logic                    enc_open_ready,
  input logic                    enc_dat_valid,
  input logic                    enc_dat_ready,
  input logic                    enc_dat_last,
  input logic [       CNT_W-1:0] enc_dat_nbytes,
  input logic                    enc_dat_full,
  input logic                    enc_sts_valid,
  input logic                    enc_sts_ready,
  // Write DMA side
  input logic                    dma_open_valid,
  input logic                    dma_open_ready,
  input logic [  AXI_ADDR_W-1:0] dma_open_addr,
  input logic [       LEN_W-1:0] dma_open_cap,
  input logic                    dma_dat_valid,
  input logic                    dma_dat_ready,
  input logic [DATA_BYTES*8-1:0] dma_dat_data,
  input logic [       CNT_W-1:0] dma_dat_nbytes,
  input logic                    dma_dat_last
);
  logic                  seg_q;  // a segment is placed (command taken, last beat not yet sent)
  logic [           1:0] due_q;  // segments whose status is due (command taken, status not)
  logic                  run_q;  // the encoder's open was taken, its last beat not yet
  logic                  known_q;
  logic [     LEN_W-1:0] off_q;
  logic [AXI_ADDR_W-1:0] dst_q;
  logic [     LEN_W-1:0] cap_q;
  logic                  opened_q;
  logic                  sent_last_q;
  logic                  held_q;  // an encoder beat was refused with the FIFO full
  logic                  pc_fire;
  logic                  sts_fire;
  logic [     LEN_W-1:0] exp_cap;
  logic [     LEN_W-1:0] enc_bytes_q;  // bytes the encoder gave in the current segment
  logic                  enc_closed_q;  // the encoder's last beat of the current segment taken

  assign pc_fire  = pc_valid_i && pc_ready_o;
  assign sts_fire = enc_sts_valid && enc_sts_ready;
  assign exp_cap  = (off_q >= cap_q) ? '0 : cap_q - off_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      due_q <= due_q + 2'(pc_fire) - 2'(sts_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_q       <= 1'b0;
      run_q       <= 1'b0;
      known_q     <= 1'b0;
      opened_q    <= 1'b0;
      sent_last_q <= 1'b0;
      held_q      <= 1'b0;
    end else if (pc_fire) begin
      seg_q       <= 1'b1;
      run_q       <= 1'b0;
      known_q     <= 1'b0;
      opened_q    <= 1'b0;
      sent_last_q <= 1'b0;
      held_q      <= 1'b0;
    end else begin
      if (dma_dat_valid && dma_dat_ready && dma_dat_last) seg_q <= 1'b0;
      if (enc_open_valid && enc_open_ready) run_q <= 1'b1;
      if (enc_dat_valid && enc_dat_ready && enc_dat_last) run_q <= 1'b0;
      if (seg_q && off_valid_i) known_q <= 1'b1;
      if (dma_open_valid && dma_open_ready) opened_q <= 1'b1;
      if (dma_dat_valid && dma_dat_ready && dma_dat_last) sent_last_q <= 1'b1;
      if (run_q && enc_dat_valid && !enc_dat_ready && !f_push_ready) held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pc_fire) begin
      enc_bytes_q  <= '0;
      enc_closed_q <= 1'b0;
    end else if (enc_dat_valid && enc_dat_ready) begin
      enc_bytes_q  <= enc_bytes_q + LEN_W'(enc_dat_nbytes);
      enc_closed_q <= enc_closed_q | enc_dat_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pc_fire) begin
      dst_q <= pc_dst_i;
      cap_q <= pc_cap_i;
    end
    if (seg_q && off_valid_i && !known_q) begin
      off_q <= off_i;
    end
  end

  a_pc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pc_fire |-> !seg_q);
  a_due_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_q <= 2'd2);
  a_pc_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pc_fire |-> due_q < 2'd2);
  a_off_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_q && known_q && off_valid_i |-> off_i == off_q);
  a_open_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_open_valid |-> seg_q && known_q);
  a_open_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_open_valid |-> !opened_q);
  a_open_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_open_valid |-> dma_open_addr == dst_q + AXI_ADDR_W'(off_q) && dma_open_cap == exp_cap);
  a_open_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_open_valid && !dma_open_ready |=> dma_open_valid && $stable(
      dma_open_addr
  ) && $stable(
      dma_open_cap
  ));
  a_data_after_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_dat_valid |-> opened_q);
  a_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_dat_valid && !dma_dat_ready |=> dma_dat_valid && $stable(
      dma_dat_data
  ) && $stable(
      dma_dat_nbytes
  ) && $stable(
      dma_dat_last
  ));
  a_no_data_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_dat_valid |-> !sent_last_q);
  a_enc_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_q && !enc_dat_ready |-> !f_push_ready || (!opened_q && !known_q));
  // The oldest segment with a status due is the previous one (the channel took a new command
  // only after its last beat) or, with one due, the current one once its last beat is sent.
  a_sts_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_sts_valid |-> due_q == 2'd2 || (due_q == 2'd1 && (!seg_q || sent_last_q)));
  // The size the channel reports for the offsets of later segments is the bytes the encoder
  // gave, once final (after the encoder's last beat).
  a_size_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      size_valid_o && enc_closed_q |-> size_o == enc_bytes_q);
  a_over_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) over_o |-> enc_dat_full);

  c_held_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      run_q && enc_dat_valid && !enc_dat_ready && !f_push_ready);
  c_pc_with_status_due :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pc_fire && due_q != '0);
  c_open_after_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      held_q && dma_open_valid && dma_open_ready);
endmodule : amp_seg_place_ch_chk
