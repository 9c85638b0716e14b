// amp_seg_bind: binds the seg checkers by module name (feeder and lane control per lane, the
// scheduler with its lane limit, the prime buffer and the checksum engine). Bind directives
// only, at compilation-unit scope; compile this file after the seg unit and the checkers.
bind amp_seg_feeder amp_seg_feeder_chk #(
  .CLANE_BYTES(CLANE_BYTES),
  .DATA_BYTES (DATA_BYTES),
  .PRIME_BYTES($bits(bytes_o.data) / 8)
) u_seg_feeder_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .start_valid_i (start_valid_i),
  .start_ready_o (start_ready_o),
  .start_cmd_i   (start_cmd_i),
  .cmd_valid     (rd.cmd_valid),
  .cmd_ready     (rd.cmd_ready),
  .cmd_addr      (rd.cmd_addr),
  .cmd_len       (rd.cmd_len),
  .cmd_tag       (rd.cmd_tag),
  .cmd_gather    (rd.cmd_gather),
  .cmd_gather_cnt(rd.cmd_gather_cnt),
  .cmd_skip      (rd.cmd_skip),
  .rsp_valid     (rd.rsp_valid),
  .rsp_nbytes    (rd.rsp_nbytes),
  .rd_abort      (rd.abort),
  .rd_idle       (rd.idle),
  .bytes_valid   (bytes_o.valid),
  .bytes_ready   (bytes_o.ready),
  .bytes_data    (bytes_o.data),
  .bytes_nbytes  (bytes_o.nbytes),
  .bytes_last    (bytes_o.last)
);

bind amp_seg_lane amp_seg_lane_chk #(
  .IDX_W($bits(start_seg_i))
) u_seg_lane_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .idle_o      (idle_o),
  .start_i     (start_i),
  .start_cmd_i (start_cmd_i),
  .start_seg_i (start_seg_i),
  .mlane_valid (mlane_seg.valid),
  .mlane_ready (mlane_seg.ready),
  .mlane_cmd   (mlane_seg.cmd),
  .tokbuf_valid(tokbuf_seg.valid),
  .tokbuf_ready(tokbuf_seg.ready),
  .tokbuf_cmd  (tokbuf_seg.cmd),
  .enc_valid   (enc_seg.valid),
  .enc_ready   (enc_seg.ready),
  .enc_cmd     (enc_seg.cmd),
  .pc_valid_o  (pc_valid_o),
  .pc_ready_i  (pc_ready_i),
  .pc_seg_o    (pc_seg_o),
  .pc_dst_o    (pc_dst_o),
  .pc_cap_o    (pc_cap_o),
  .feed_valid_o(feed_valid_o),
  .feed_ready_i(feed_ready_i),
  .feed_cmd_o  (feed_cmd_o),
  .cks_valid   (enc_cks.valid),
  .cks_ready   (enc_cks.ready),
  .cks_tag     (enc_cks.tag),
  .cks_crc32   (enc_cks.crc32),
  .cks_adler32 (enc_cks.adler32),
  .cks_isize   (enc_cks.isize),
  .done_valid  (enc_done.valid),
  .done_ready  (enc_done.ready),
  .done_tag    (enc_done.tag),
  .res_valid_o (res_valid_o),
  .res_ready_i (res_ready_i),
  .res_tag_o   (res_tag_o),
  .res_result_o(res_result_o)
);

bind amp_seg_sched amp_seg_sched_chk #(
  .NUM_CLANES(NUM_CLANES)
) u_seg_sched_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .job_valid       (job.valid),
  .job_ready       (job.ready),
  .done_valid      (done.valid),
  .done_ready      (done.ready),
  .done_tag        (done.tag),
  .done_result     (done.result),
  .lane_idle_i     (lane_idle_i),
  .lane_start_o    (lane_start_o),
  .lane_res_valid_i(lane_res_valid_i),
  .lane_res_ready_o(lane_res_ready_o)
);

bind amp_seg_sched amp_seg_issue_chk #(
  .NUM_CLANES(NUM_CLANES),
  .CWIN_BYTES(CWIN_BYTES),
  .IDX_W     ($bits(start_seg_o))
) u_seg_issue_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .lane_idle_i (lane_idle_i),
  .lane_start_o(lane_start_o),
  .start_cmd_o (start_cmd_o),
  .start_slot_o(start_slot_o),
  .start_seg_o (start_seg_o),
  .slot_start_o(slot_start_o)
);

bind amp_seg_cks amp_seg_cks_chk #(
  .NUM_CLANES(NUM_CLANES)
) u_seg_cks_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .beat_req_i(beat_req_i),
  .beat_gnt_o(beat_gnt_o)
);

bind amp_seg_comb amp_seg_comb_chk #(
  .JOB_SLOTS(JOB_SLOTS),
  .CNT_W    ($bits(seg_cnt_i))
) u_seg_comb_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .slot_start_i(slot_start_i),
  .seg_cnt_i   (seg_cnt_i),
  .in_valid_i  (in_valid_i),
  .in_slot_i   (in_slot_i),
  .done_o      (done_o),
  .cnt_o       (cnt_o)
);

bind amp_seg amp_seg_next_chk #(
  .JOB_SLOTS(JOB_SLOTS),
  .CNT_W    ($bits(slot_seg_cnt))
) u_seg_next_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .slot_start_i(slot_start),
  .seg_cnt_i   (slot_seg_cnt),
  .next_seg_i  (u_place.next_seg_q)
);

bind amp_seg amp_seg_lim_chk #(
  .NUM_CLANES(NUM_CLANES),
  .JOB_SLOTS (JOB_SLOTS)
) u_seg_lim_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .ctx_valid (lane_ctx_valid),
  .ctx_slot  (lane_ctx_slot),
  .slot_lim  (slot_lim),
  .lane_start(lane_start),
  .start_slot(start_slot)
);

bind amp_seg_pbuf amp_seg_pbuf_chk #(
  .NUM_CLANES(NUM_CLANES),
  .JOB_SLOTS (JOB_SLOTS),
  .ENT_N     (ENT_N),
  .WORDS     (WORDS)
) u_seg_pbuf_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .row_open_i  (row_open_i),
  .row_slot_i  (row_slot_i),
  .row_seg_i   (row_seg_i),
  .row_fwd_o   (row_fwd_o),
  .row_ent_o   (row_ent_o),
  .open_req_i  (open_req_i),
  .open_slot_i (open_slot_i),
  .open_seg_i  (open_seg_i),
  .open_ack_o  (open_ack_o),
  .open_hit_o  (open_hit_o),
  .wr_end_i    (wr_end_i),
  .rd_gnt_o    (rd_gnt_o),
  .rd_ent_i    (rd_ent_i),
  .rd_end_i    (rd_end_i),
  .rd_end_ent_i(rd_end_ent_i),
  .busy_q      (busy_q),
  .we_q        (we_q),
  .wcnt_q      (wcnt_q),
  .ent_rd      (ent_rd),
  .ent_raddr   (ent_raddr)
);
