// amp_seg_place_bind: binds the output placement checkers by module name (the slot bookkeeping
// and every lane's channel). Bind directives only, at compilation-unit scope.
bind amp_seg_place amp_seg_place_chk #(
  .NUM_CLANES(NUM_CLANES),
  .JOB_SLOTS (JOB_SLOTS),
  .CNT_W     ($bits(next_seg_q[0]))
) u_seg_place_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .slot_start_i (slot_start_i),
  .ch_is_next   (ch_is_next),
  .ch_size_valid(ch_size_valid),
  .ch_slot      (ch_slot),
  .ch_size      (ch_size),
  .ch_off_valid (ch_off_valid),
  .ch_base      (ch_base),
  .next_seg_q   (next_seg_q),
  .next_off_q   (next_off_q)
);

bind amp_seg_place_ch amp_seg_place_ch_chk #(
  .DATA_BYTES(DATA_BYTES),
  .JOB_SLOTS (JOB_SLOTS)
) u_seg_place_ch_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .pc_valid_i    (pc_valid_i),
  .pc_ready_o    (pc_ready_o),
  .pc_dst_i      (pc_dst_i),
  .pc_cap_i      (pc_cap_i),
  .off_valid_i   (off_valid_i),
  .off_i         (off_i),
  .over_o        (over_o),
  .size_valid_o  (size_valid_o),
  .size_o        (size_o),
  .f_push_ready  (f_push_ready),
  .enc_open_valid(enc.open_valid),
  .enc_open_ready(enc.open_ready),
  .enc_dat_valid (enc.dat_valid),
  .enc_dat_ready (enc.dat_ready),
  .enc_dat_last  (enc.dat_last),
  .enc_dat_nbytes(enc.dat_nbytes),
  .enc_dat_full  (enc.dat_full),
  .enc_sts_valid (enc.sts_valid),
  .enc_sts_ready (enc.sts_ready),
  .dma_open_valid(dma.open_valid),
  .dma_open_ready(dma.open_ready),
  .dma_open_addr (dma.open_addr),
  .dma_open_cap  (dma.open_cap),
  .dma_dat_valid (dma.dat_valid),
  .dma_dat_ready (dma.dat_ready),
  .dma_dat_data  (dma.dat_data),
  .dma_dat_nbytes(dma.dat_nbytes),
  .dma_dat_last  (dma.dat_last)
);
