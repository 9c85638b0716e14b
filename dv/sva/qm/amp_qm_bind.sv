// Binds the queue manager's checkers: port handshakes and ring order at amp_qm, and the internal
// invariants of its cache, fetch pipeline and arbiter, dispatch, completion engine and queue
// state in the submodules, and the job, done, abort and completion ports as amp_top connects
// them. Parameters and signals resolve in the scope bound to.
bind amp_qm amp_qm_chk #(
  .NUM_QUEUES(NUM_QUEUES),
  .NPORT     (NPORT),
  .DATA_BYTES(DATA_BYTES)
) u_amp_qm_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .req_valid    (csr.req_valid),
  .req_ready    (csr.req_ready),
  .req_we       (csr.req_we),
  .req_addr     (csr.req_addr),
  .req_wdata    (csr.req_wdata),
  .req_wstrb    (csr.req_wstrb),
  .rsp_valid    (csr.rsp_valid),
  .rsp_err      (csr.rsp_err),
  .rd_cmd_valid (desc_rd.cmd_valid),
  .rd_cmd_ready (desc_rd.cmd_ready),
  .rd_cmd_addr  (desc_rd.cmd_addr),
  .rd_cmd_len   (desc_rd.cmd_len),
  .rd_rsp_valid (desc_rd.rsp_valid),
  .rd_rsp_ready (desc_rd.rsp_ready),
  .rd_rsp_data  (desc_rd.rsp_data),
  .rd_rsp_last  (desc_rd.rsp_last),
  .rd_rsp_err   (desc_rd.rsp_err),
  .cw_open_valid(cmpl_wr.open_valid),
  .cw_open_ready(cmpl_wr.open_ready),
  .cw_open_addr (cmpl_wr.open_addr),
  .cw_open_cap  (cmpl_wr.open_cap),
  .cw_open_tag  (cmpl_wr.open_tag),
  .cw_dat_valid (cmpl_wr.dat_valid),
  .cw_dat_ready (cmpl_wr.dat_ready),
  .cw_dat_data  (cmpl_wr.dat_data),
  .cw_dat_nbytes(cmpl_wr.dat_nbytes),
  .cw_dat_last  (cmpl_wr.dat_last),
  .cw_sts_valid (cmpl_wr.sts_valid),
  .cw_sts_ready (cmpl_wr.sts_ready),
  .cw_sts_err   (cmpl_wr.sts_err),
  .mw_open_valid(msi_wr.open_valid),
  .mw_open_ready(msi_wr.open_ready),
  .mw_open_addr (msi_wr.open_addr),
  .mw_open_cap  (msi_wr.open_cap),
  .mw_dat_valid (msi_wr.dat_valid),
  .mw_dat_ready (msi_wr.dat_ready),
  .mw_dat_data  (msi_wr.dat_data),
  .mw_dat_last  (msi_wr.dat_last),
  .mw_sts_valid (msi_wr.sts_valid),
  .mw_sts_ready (msi_wr.sts_ready),
  .mw_sts_err   (msi_wr.sts_err),
  .job_valid    (job_valid),
  .job_ready    (job_ready),
  .job_tag      (job_tag),
  .job_desc     (job_desc),
  .done_valid   (done_valid),
  .done_ready   (done_ready),
  .done_tag     (done_tag),
  .done_result  (done_result),
  .qerr         (qerr_o)
);

bind amp_qm amp_qm_order_chk #(
  .NUM_QUEUES(NUM_QUEUES)
) u_amp_qm_order_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .req_valid    (csr.req_valid),
  .req_ready    (csr.req_ready),
  .req_we       (csr.req_we),
  .req_addr     (csr.req_addr),
  .rsp_valid    (csr.rsp_valid),
  .rsp_err      (csr.rsp_err),
  .state        (u_dcache.state_q),
  .has_prev     (u_dcache.has_prev_q),
  .prev         (u_dcache.prev_q),
  .flush        (ent_flush),
  .werr         (u_dcache.fin_err_q),
  .age          (u_dcache.age_q),
  .queue        (ent_queue),
  .index        (ent_index),
  .irq          (ent_irq),
  .alloc_do     (u_dcache.alloc_do),
  .alloc_tag    (u_dcache.alloc_tag),
  .alloc_q      (alloc_q),
  .rec_take     (rec_take),
  .rec_take_tag (rec_take_tag),
  .msi_wait     (msi_wait),
  .msi_wait_tag (msi_wait_tag),
  .msi_skip     (fin_skip),
  .msi_skip_tag (fin_skip_tag),
  .retire       (retire),
  .retire_tag   (retire_tag),
  .cerr         (cerr),
  .cerr_q       (cerr_q),
  .cerr_tag     (cerr_tag),
  .msien        (msien),
  .qhead        (u_regs.head_q),
  .mask         (u_regs.mask),
  .qerr         (qerr_o),
  .cw_open_valid(cmpl_wr.open_valid),
  .cw_open_ready(cmpl_wr.open_ready),
  .cw_open_tag  (cmpl_wr.open_tag),
  .cw_sts_valid (cmpl_wr.sts_valid),
  .cw_sts_ready (cmpl_wr.sts_ready),
  .cw_sts_err   (cmpl_wr.sts_err),
  .mw_open_valid(msi_wr.open_valid),
  .mw_open_ready(msi_wr.open_ready),
  .mw_open_tag  (msi_wr.open_tag),
  .mw_sts_valid (msi_wr.sts_valid),
  .mw_sts_ready (msi_wr.sts_ready),
  .mw_sts_err   (msi_wr.sts_err)
);

bind amp_qm_dcache amp_qm_dcache_chk #(
  .NUM_QUEUES(NUM_QUEUES),
  .NUM_SRC   (NUM_SRC)
) u_amp_qm_dcache_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .state        (state_q),
  .has_prev     (has_prev_q),
  .queue        (ent_queue_o),
  .cnt          (cnt_q),
  .credits      (credits_q),
  .alloc_do     (alloc_do),
  .alloc_tag    (alloc_tag),
  .free_vec     (free_vec),
  .disp_take    (disp_take_i),
  .disp_take_tag(disp_take_tag_i),
  .disp_ok      (disp_ok_o),
  .disp_run     (disp_run_i),
  .done_valid   (done_valid_i),
  .done_ready   (done_ready_o),
  .done_tag     (done_tag_i),
  .dn_valid     (dn_valid_q),
  .dn_tag       (dn_tag_q),
  .rec_take     (rec_take_i),
  .rec_take_tag (rec_take_tag_i),
  .rec_cand     (rec_cand_o),
  .msi_wait     (msi_wait_i),
  .msi_wait_tag (msi_wait_tag_i)
);

bind amp_qm_fetch amp_qm_fetch_chk #(
  .DATA_BYTES(DATA_BYTES)
) u_amp_qm_fetch_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .issue          (issue_o),
  .issue_n        (issue_n_o),
  .credits        (credits_i),
  .fc_mask        (fc_mask_q),
  .fc_fptr        (fc_fptr_q),
  .fc_avail       (fc_avail),
  .cmdq_push_ready(cmdq_push_ready),
  .cmd_fire       (cmd_fire),
  .retq_push_ready(retq_push_ready),
  .retq_valid     (retq_valid),
  .retq_n         (retq_head.n),
  .rsp_fire       (rsp_fire),
  .rsp_last       (desc_rd.rsp_last),
  .rsp_err        (desc_rd.rsp_err),
  .beat           (beat_q),
  .dcnt           (dcnt_q)
);

bind amp_qm_fetch_arb amp_qm_fetch_arb_chk #(
  .NUM_QUEUES(NUM_QUEUES)
) u_amp_qm_fetch_arb_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .req       (req_i),
  .gnt_onehot(gnt_onehot),
  .gnt_valid (gnt_valid_o),
  .gnt_q     (gnt_q_o)
);

bind amp_qm_wrr_arb amp_qm_wrr_arb_chk #(
  .NUM_QUEUES(NUM_QUEUES)
) u_amp_qm_wrr_arb_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .req_i       (req_i),
  .busy_i      (busy_i),
  .class_i     (class_i),
  .weight_i    (weight_i),
  .gnt_valid_o (gnt_valid_o),
  .gnt_q_o     (gnt_q_o),
  .gnt_onehot_o(gnt_onehot_o),
  .gnt_cls_o   (gnt_cls_o),
  .rd_q_i      (rd_q_i),
  .rd_credit_o (rd_credit_o),
  .use_i       (use_i),
  .use_q_i     (use_q_i),
  .use_n_i     (use_n_i),
  .use_cls_i   (use_cls_i),
  .credit_q    (credit_q),
  .cls_q       (cls_q),
  .mask_q      (mask_q),
  .reload      (reload)
);

bind amp_qm_dispatch amp_qm_dispatch_chk #(
  .NPORT     (NPORT),
  .NUM_QUEUES(NUM_QUEUES)
) u_amp_qm_dispatch_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .arb_gnt   (arb_gnt),
  .qreq      (qreq_q),
  .hold      (p2_hold),
  .busy      (p2_busy),
  .d2_valid  (d2_valid_q),
  .d2_port   (d2_port_q),
  .slot_valid(slot_valid_q),
  .slot_pend (slot_pend_q),
  .slot_fire (slot_fire),
  .run       (run_o)
);

bind amp_qm_cmpl amp_qm_cmpl_chk #(
  .DATA_BYTES(DATA_BYTES)
) u_amp_qm_cmpl_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .rec_open_fire(rec_open_fire),
  .rs_push_ready(rs_push_ready),
  .rs_fire      (rs_fire),
  .rs_valid     (rs_valid),
  .msi_wait     (msi_wait_o),
  .mq_push_ready(mq_push_ready),
  .mq_pop       (mq_pop),
  .mq_valid     (mq_valid),
  .msi_open_fire(msi_open_fire),
  .ms_push_ready(ms_push_ready),
  .ms_fire      (ms_fire),
  .ms_valid     (ms_valid),
  .rec_gnt      (rec_gnt),
  .cw_dat_fire  (rec_dat_fire),
  .cw_dat_last  (cmpl_wr.dat_last),
  .cw_dat_nbytes(cmpl_wr.dat_nbytes),
  .mw_dat_fire  (msi_dat_fire),
  .mw_dat_last  (msi_wr.dat_last),
  .mw_dat_nbytes(msi_wr.dat_nbytes)
);

bind amp_qm_regs amp_qm_regs_chk #(
  .NUM_QUEUES(NUM_QUEUES)
) u_amp_qm_regs_chk (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .fout   (fout_q),
  .fptr   (fptr_q),
  .head   (head_q),
  .mask   (mask),
  .fret   (fret_i),
  .fret_q (fret_q_i),
  .issue  (issue_i),
  .issue_q(issue_q_i),
  .elig   (elig_o)
);

bind amp_qm amp_qm_stateful_chk #(
  .NUM_QUEUES(NUM_QUEUES),
  .NPORT     (NPORT)
) u_amp_qm_stateful_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .alloc_do  (u_dcache.alloc_do),
  .alloc_tag (u_dcache.alloc_tag),
  .alloc_q   (alloc_q),
  .retire    (retire),
  .retire_tag(retire_tag),
  .cerr      (cerr),
  .cerr_q    (cerr_q),
  .q_busy    (q_busy),
  .job_valid (job_valid),
  .job_ready (job_ready),
  .job_tag   (job_tag),
  .job_desc  (job_desc)
);

bind amp_top amp_qm_abort_chk #(
  .NUM_ILANES(NUM_ILANES)
) u_amp_qm_abort_chk (
  .clk_i    (core_clk_i),
  .rst_ni   (core_rst_n),
  .job_abort(job_abort),
  .cjob     (cjob),
  .cdone    (cdone),
  .ijob     (ijob),
  .idone    (idone),
  .cmpl_wr  (wr[WR_CMPL]),
  .msi_wr   (wr[WR_MSI])
);
