// amp_wdma_bind: binds the write DMA checkers into every instance of its modules. Bind
// directives only, at compilation-unit scope; compile this file after the checkers.
bind amp_wdma amp_wdma_sva #(
  .NUM_PORTS     (NUM_PORTS),
  .DATA_BYTES    (DATA_BYTES),
  .OUTSTANDING   (OUTSTANDING),
  .PRIORITY_PORTS(PRIORITY_PORTS),
  .RESERVED_IDS  (RESERVED_IDS),
  .FCNT_W        (FCNT_W)
) u_sva (.*);
bind amp_wdma_pack amp_wdma_pack_sva #(.DATA_BYTES(DATA_BYTES)) u_sva (.*);
bind amp_wdma_buf amp_wdma_buf_sva #(
  .BUF_BEATS (BUF_BEATS),
  .DESC_DEPTH(DESC_DEPTH)
) u_sva (.*);
bind amp_wdma_ids amp_wdma_ids_sva #(.OUTSTANDING(OUTSTANDING)) u_sva (.*);
bind amp_wdma_wch amp_wdma_wch_sva #(
  .NUM_PORTS(NUM_PORTS),
  .WQ_DEPTH (WQ_DEPTH)
) u_sva (.*);
bind amp_wdma_sts amp_wdma_sts_sva #(
  .STREAM_SLOTS(STREAM_SLOTS),
  .PEND_W      (PEND_W)
) u_sva (.*);
