// amp_seg: segment scheduler, feeder and checksum unit top. Takes compress jobs from the queue
// manager (job), splits each into segments (amp_seg_sched with amp_seg_split) and runs every
// segment on a free compression lane (amp_seg_lane per lane): the lane's feeder
// (amp_seg_feeder) reads the prime and segment bytes through the lane's read DMA port and feeds
// the match-search lane CLANE_BYTES per cycle; one engine (amp_seg_cks) computes CRC-32 and
// Adler-32 of the segment bytes at DATA_BYTES per cycle with a context per lane, and the combine
// unit (amp_seg_comb) adds the segments' values into the job's. The placement block
// (amp_seg_place) sits between the encoders' writer ports (enc_wr) and the lanes' write DMA
// ports (wr) and places each segment's output at its offset in the destination. The job result
// (done) follows the last segment's done. job_abort_i[t] (queue abort of job tag t) stops every
// segment of the job like an error and gives its done the status ABORTED.
// A job runs as a conveyor of up to SEG_MAX = 2 * NUM_CLANES segments; a lane runs up to two
// segments at once. The prime buffer (amp_seg_pbuf) forwards a later segment's prime bytes to
// the earlier segment's feeder, so that most of them are read once.
// PRIME_BYTES: width of the lane byte port and of its prime beats (CLANE_BYTES, or
// 2 * CLANE_BYTES for a lane that primes at twice its search rate).
// Handshakes: valid/ready on every interface; one done per job.
// Latency: first segment command 11 cycles after the job is taken; checksums 14 cycles after the
// stream's last beat entered the engine, combined 34 cycles later; done 2 cycles after the last
// of the lanes' results.
module amp_seg
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter int unsigned NUM_CLANES  = SRV_NUM_CLANES,
  parameter int unsigned CLANE_BYTES = SRV_CLANE_BYTES,
  parameter int unsigned DATA_BYTES  = SRV_AXI_DATA_W / 8,
  parameter int unsigned CWIN_BYTES  = SRV_CWIN_BYTES,
  parameter int unsigned HOLD_WORDS  = 256,
  parameter int unsigned PRIME_BYTES = CLANE_BYTES
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Compress jobs from the queue manager and their results
         amp_job_if.dst                       job,
         amp_done_if.src                      done,
  // Abort of job tags from the queue manager (bit t high while tag t is being aborted)
  input  logic           [DCACHE_ENTRIES-1:0] job_abort_i,
  // Source reads, one read DMA requester port per lane (DATA_BYTES wide)
         amp_rd_if.req                        rd         [NUM_CLANES],
  // Per lane: segment command and bytes to the match-search lane (PRIME_BYTES wide)
         amp_seg_if.src                       mlane_seg  [NUM_CLANES],
         amp_bs_if.src                        mlane_bytes[NUM_CLANES],
  // Per lane: segment command to the token buffer
         amp_seg_if.src                       tokbuf_seg [NUM_CLANES],
  // Per lane: segment command, checksums and segment done of the encoder
         amp_seg_if.src                       enc_seg    [NUM_CLANES],
         amp_cks_if.src                       enc_cks    [NUM_CLANES],
         amp_done_if.dst                      enc_done   [NUM_CLANES],
  // Per lane: the encoder's writer port, and the lane's write DMA port
         amp_wr_if.dma                        enc_wr     [NUM_CLANES],
         amp_wr_if.wr                         wr         [NUM_CLANES],
  // Output compaction: write DMA port (provisional writes) and read DMA port (read-back)
         amp_wr_if.wr                         wr_comp,
         amp_rd_if.req                        rd_comp,
  // Per lane: the feeder's read port takes no shared read credits while its segment waits
  output logic           [    NUM_CLANES-1:0] rd_hold_o
);
  localparam int unsigned LANE_W = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1;
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned JOB_SLOTS = 2 * NUM_CLANES;
  localparam int unsigned SLOT_W = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1;
  localparam int unsigned LIM_W = $clog2(NUM_CLANES + 1);
  // Prime buffer: NUM_CLANES entries of min(8 KiB, window) (segment unit page)
  localparam int unsigned PB_ENT_N = NUM_CLANES;
  localparam int unsigned PB_ENT_W = (PB_ENT_N > 1) ? $clog2(PB_ENT_N) : 1;
  localparam int unsigned PB_BYTES = (CWIN_BYTES < PFWD_MAX_BYTES) ? CWIN_BYTES : PFWD_MAX_BYTES;
  localparam int unsigned PB_WORDS = PB_BYTES / DATA_BYTES;
  localparam int unsigned PB_WADDR_W = $clog2(PB_WORDS);
  localparam int unsigned PB_WCNT_W = $clog2(PB_WORDS + 1);

  // Elaboration-time checks.
  localparam bit NUM_CLANES_OK = (NUM_CLANES >= 1) && (NUM_CLANES <= SEG_LANES_MAX);
  localparam bit PRIME_BYTES_OK = (PRIME_BYTES == CLANE_BYTES) || (PRIME_BYTES == 2 * CLANE_BYTES);
  localparam bit CLANE_BYTES_OK = (CLANE_BYTES == 4) || (CLANE_BYTES == 8);
  localparam bit DATA_BYTES_OK = (DATA_BYTES == 16) || (DATA_BYTES == 32);
  localparam bit DATA_BYTES_MULT = (DATA_BYTES % CLANE_BYTES) == 0;
  localparam bit CWIN_BYTES_POW2 = (CWIN_BYTES & (CWIN_BYTES - 1)) == 0;
  localparam bit CWIN_BYTES_RANGE = (CWIN_BYTES >= 256) && (CWIN_BYTES <= MAX_DISTANCE);

  if (!NUM_CLANES_OK) begin : g_bad_num_clanes
    $error("amp_seg: NUM_CLANES must be 1 to 4");
  end
  if (!PRIME_BYTES_OK) begin : g_bad_prime_bytes
    $error("amp_seg: PRIME_BYTES must be CLANE_BYTES or 2 * CLANE_BYTES");
  end
  if (!CLANE_BYTES_OK) begin : g_bad_clane_bytes
    $error("amp_seg: CLANE_BYTES must be 4 or 8");
  end
  if (!DATA_BYTES_OK || !DATA_BYTES_MULT) begin : g_bad_data_bytes
    $error("amp_seg: DATA_BYTES must be 16 or 32 and a multiple of CLANE_BYTES");
  end
  if (!CWIN_BYTES_POW2 || !CWIN_BYTES_RANGE) begin : g_bad_cwin_bytes
    $error("amp_seg: CWIN_BYTES must be a power of two from 256 to 32768");
  end

  // -------------------------------------------------------------------------------------------
  // Scheduler
  // -------------------------------------------------------------------------------------------
  logic        [NUM_CLANES-1:0]                            lane_idle;
  logic        [NUM_CLANES-1:0]                            lane_empty;
  logic        [NUM_CLANES-1:0]                            lane_start;
  seg_cmd_t                                                start_cmd;
  logic        [    SLOT_W-1:0]                            start_slot;
  logic        [     LEN_W-1:0]                            start_after;
  logic        [ SEG_IDX_W-1:0]                            start_seg;
  logic        [PFWD_LEN_W-1:0]                            start_fwd;
  logic        [NUM_CLANES-1:0][          1:0]             lane_ctx_valid;
  logic        [NUM_CLANES-1:0][          1:0][SLOT_W-1:0] lane_ctx_slot;
  logic        [ JOB_SLOTS-1:0][    LIM_W-1:0]             slot_lim;
  logic        [NUM_CLANES-1:0]                            lane_res_valid;
  logic        [NUM_CLANES-1:0]                            lane_res_ready;
  logic        [NUM_CLANES-1:0][   SLOT_W-1:0]             lane_res_slot;
  logic        [NUM_CLANES-1:0][   SLOT_W-1:0]             lane_rderr_slot;
  logic        [NUM_CLANES-1:0][   SLOT_W-1:0]             lane_pc_slot;
  logic        [NUM_CLANES-1:0][   SLOT_W-1:0]             lane_cks_slot;
  logic        [NUM_CLANES-1:0][   SLOT_W-1:0]             lane_comb_slot;
  logic        [NUM_CLANES-1:0][    TAG_W-1:0]             lane_res_tag;
  job_result_t [NUM_CLANES-1:0]                            lane_res;
  logic        [NUM_CLANES-1:0][    LEN_W-1:0]             lane_res_bytes;
  logic        [NUM_CLANES-1:0][          7:0]             lane_res_status;
  logic        [NUM_CLANES-1:0][          7:0]             lane_res_err;
  logic        [NUM_CLANES-1:0]                            lane_rderr;
  logic        [NUM_CLANES-1:0][          1:0]             lane_rderr_resp;
  logic        [ JOB_SLOTS-1:0]                            slot_start;
  logic        [ SEG_CNT_W-1:0]                            slot_seg_cnt;
  logic        [ JOB_SLOTS-1:0]                            slot_stop;
  logic        [ JOB_SLOTS-1:0]                            slot_full;
  logic        [ JOB_SLOTS-1:0]                            comb_done;
  logic        [ JOB_SLOTS-1:0][SEG_CNT_W-1:0]             comb_cnt;
  logic        [ JOB_SLOTS-1:0][         31:0]             comb_crc32;
  logic        [ JOB_SLOTS-1:0][         31:0]             comb_adler32;

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_res
    assign lane_res_bytes[l]  = lane_res[l].bytes_produced;
    assign lane_res_status[l] = lane_res[l].status;
    assign lane_res_err[l]    = lane_res[l].err;
  end

  logic unused_res;
  assign unused_res = ^{lane_res_tag, lane_res};
  // The slots' lane limits are read by the scheduler's bound checker only.
  logic unused_lim;
  assign unused_lim = ^slot_lim;

  amp_seg_sched #(
    .NUM_CLANES(NUM_CLANES),
    .CWIN_BYTES(CWIN_BYTES),
    .DATA_BYTES(DATA_BYTES)
  ) u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job              (job),
    .done             (done),
    .job_abort_i      (job_abort_i),
    .lane_idle_i      (lane_idle),
    .lane_empty_i     (lane_empty),
    .lane_ctx_valid_i (lane_ctx_valid),
    .lane_ctx_slot_i  (lane_ctx_slot),
    .lane_start_o     (lane_start),
    .start_cmd_o      (start_cmd),
    .start_slot_o     (start_slot),
    .start_after_o    (start_after),
    .start_seg_o      (start_seg),
    .start_fwd_o      (start_fwd),
    .slot_lim_o       (slot_lim),
    .lane_res_valid_i (lane_res_valid),
    .lane_res_ready_o (lane_res_ready),
    .lane_res_slot_i  (lane_res_slot),
    .lane_res_bytes_i (lane_res_bytes),
    .lane_res_status_i(lane_res_status),
    .lane_res_err_i   (lane_res_err),
    .lane_rderr_i     (lane_rderr),
    .lane_rderr_slot_i(lane_rderr_slot),
    .lane_rderr_resp_i(lane_rderr_resp),
    .slot_start_o     (slot_start),
    .slot_seg_cnt_o   (slot_seg_cnt),
    .slot_stop_o      (slot_stop),
    .slot_full_i      (slot_full),
    .comb_cnt_i       (comb_cnt),
    .comb_crc32_i     (comb_crc32),
    .comb_adler32_i   (comb_adler32)
  );

  // -------------------------------------------------------------------------------------------
  // Checksum engine and combine
  // -------------------------------------------------------------------------------------------
  logic [NUM_CLANES-1:0]                   cks_req;
  logic [NUM_CLANES-1:0]                   cks_gnt;
  logic [NUM_CLANES-1:0][DATA_BYTES*8-1:0] cks_data;
  logic [NUM_CLANES-1:0][       CNT_W-1:0] cks_nbytes;
  logic [NUM_CLANES-1:0]                   cks_last;
  logic                                    cks_res_valid;
  logic [    LANE_W-1:0]                   cks_res_lane;
  logic [          31:0]                   cks_res_crc32;
  logic [          31:0]                   cks_res_adler32;
  logic [          31:0]                   cks_res_isize;
  logic [NUM_CLANES-1:0]                   cks_contrib;
  logic [NUM_CLANES-1:0][       LEN_W-1:0] cks_after;

  amp_seg_cks #(
    .NUM_CLANES(NUM_CLANES),
    .DATA_BYTES(DATA_BYTES)
  ) u_cks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .beat_req_i   (cks_req),
    .beat_gnt_o   (cks_gnt),
    .beat_data_i  (cks_data),
    .beat_nbytes_i(cks_nbytes),
    .beat_last_i  (cks_last),
    .res_valid_o  (cks_res_valid),
    .res_lane_o   (cks_res_lane),
    .res_crc32_o  (cks_res_crc32),
    .res_adler32_o(cks_res_adler32),
    .res_isize_o  (cks_res_isize)
  );

  // The engine's result is a one-cycle pulse of one lane: its contribution enters the combine.
  logic              comb_in_valid;
  logic [SLOT_W-1:0] comb_in_slot;
  logic [ LEN_W-1:0] comb_in_after;

  always_comb begin
    comb_in_valid = 1'b0;
    comb_in_slot  = '0;
    comb_in_after = '0;
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      if (cks_contrib[l]) begin
        comb_in_valid = 1'b1;
        comb_in_slot  = lane_cks_slot[l];
        comb_in_after = cks_after[l];
      end
    end
  end

  amp_seg_comb #(
    .JOB_SLOTS(JOB_SLOTS)
  ) u_comb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_start_i(slot_start),
    .seg_cnt_i   (slot_seg_cnt),
    .in_valid_i  (comb_in_valid),
    .in_slot_i   (comb_in_slot),
    .in_crc32_i  (cks_res_crc32),
    .in_adler32_i(cks_res_adler32),
    .in_after_i  (comb_in_after),
    .done_o      (comb_done),
    .cnt_o       (comb_cnt),
    .crc32_o     (comb_crc32),
    .adler32_o   (comb_adler32)
  );

  // -------------------------------------------------------------------------------------------
  // Output placement
  // -------------------------------------------------------------------------------------------
  logic [NUM_CLANES-1:0]                 pc_valid;
  logic [NUM_CLANES-1:0]                 pc_ready;
  logic [NUM_CLANES-1:0][ SEG_IDX_W-1:0] pc_seg;
  logic [NUM_CLANES-1:0][     TAG_W-1:0] pc_tag;
  logic [NUM_CLANES-1:0][     LEN_W-1:0] pc_start;
  logic [NUM_CLANES-1:0][     LEN_W-1:0] pc_len;
  logic [NUM_CLANES-1:0][           1:0] pc_huff;
  logic [NUM_CLANES-1:0][AXI_ADDR_W-1:0] pc_dst;
  logic [NUM_CLANES-1:0][     LEN_W-1:0] pc_cap;

  amp_seg_place #(
    .NUM_CLANES(NUM_CLANES),
    .DATA_BYTES(DATA_BYTES),
    .HOLD_WORDS(HOLD_WORDS),
    .JOB_SLOTS (JOB_SLOTS)
  ) u_place (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pc_valid_i  (pc_valid),
    .pc_ready_o  (pc_ready),
    .pc_slot_i   (lane_pc_slot),
    .pc_seg_i    (pc_seg),
    .pc_tag_i    (pc_tag),
    .pc_start_i  (pc_start),
    .pc_len_i    (pc_len),
    .pc_huff_i   (pc_huff),
    .pc_dst_i    (pc_dst),
    .pc_cap_i    (pc_cap),
    .slot_start_i(slot_start),
    .slot_stop_i (slot_stop),
    .slot_full_o (slot_full),
    .hold_o      (rd_hold_o),
    .enc_wr      (enc_wr),
    .dma_wr      (wr),
    .wr_comp     (wr_comp),
    .rd_comp     (rd_comp)
  );

  // -------------------------------------------------------------------------------------------
  // Prime buffer (prime forwarding)
  // -------------------------------------------------------------------------------------------
  logic [NUM_CLANES-1:0][             1:0]                row_open;
  logic [NUM_CLANES-1:0][             1:0][   SLOT_W-1:0] row_slot;
  logic [NUM_CLANES-1:0][             1:0][SEG_IDX_W-1:0] row_seg;
  logic [NUM_CLANES-1:0][             1:0]                row_fwd;
  logic [  PB_ENT_W-1:0]                                  row_ent;
  logic [NUM_CLANES-1:0]                                  open_req;
  logic [NUM_CLANES-1:0][      SLOT_W-1:0]                open_slot;
  logic [NUM_CLANES-1:0][   SEG_IDX_W-1:0]                open_seg;
  logic [NUM_CLANES-1:0]                                  open_ack;
  logic                                                   open_hit;
  logic [NUM_CLANES-1:0]                                  pw_valid;
  logic [NUM_CLANES-1:0][DATA_BYTES*8-1:0]                pw_data;
  logic [NUM_CLANES-1:0]                                  pw_end;
  logic [NUM_CLANES-1:0]                                  pw_end_err;
  logic [NUM_CLANES-1:0][             1:0]                pw_end_resp;
  logic [NUM_CLANES-1:0]                                  pr_req;
  logic [NUM_CLANES-1:0][    PB_ENT_W-1:0]                pr_ent;
  logic [NUM_CLANES-1:0][  PB_WADDR_W-1:0]                pr_addr;
  logic [NUM_CLANES-1:0]                                  pr_gnt;
  logic [NUM_CLANES-1:0][DATA_BYTES*8-1:0]                pr_data;
  logic [NUM_CLANES-1:0][   PB_WCNT_W-1:0]                pr_wcnt;
  logic [NUM_CLANES-1:0]                                  pr_wend_err;
  logic [NUM_CLANES-1:0][             1:0]                pr_wresp;
  logic [NUM_CLANES-1:0]                                  pr_end;
  logic [NUM_CLANES-1:0][    PB_ENT_W-1:0]                pr_end_ent;

  amp_seg_pbuf #(
    .NUM_CLANES(NUM_CLANES),
    .DATA_BYTES(DATA_BYTES),
    .JOB_SLOTS (JOB_SLOTS),
    .ENT_N     (PB_ENT_N),
    .WORDS     (PB_WORDS)
  ) u_pbuf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .row_open_i   (row_open),
    .row_slot_i   (row_slot),
    .row_seg_i    (row_seg),
    .row_fwd_o    (row_fwd),
    .row_ent_o    (row_ent),
    .open_req_i   (open_req),
    .open_slot_i  (open_slot),
    .open_seg_i   (open_seg),
    .open_ack_o   (open_ack),
    .open_hit_o   (open_hit),
    .wr_valid_i   (pw_valid),
    .wr_data_i    (pw_data),
    .wr_end_i     (pw_end),
    .wr_end_err_i (pw_end_err),
    .wr_end_resp_i(pw_end_resp),
    .rd_req_i     (pr_req),
    .rd_ent_i     (pr_ent),
    .rd_addr_i    (pr_addr),
    .rd_gnt_o     (pr_gnt),
    .rd_data_o    (pr_data),
    .rd_wcnt_o    (pr_wcnt),
    .rd_wend_err_o(pr_wend_err),
    .rd_wresp_o   (pr_wresp),
    .rd_end_i     (pr_end),
    .rd_end_ent_i (pr_end_ent)
  );

  // -------------------------------------------------------------------------------------------
  // Lanes: segment control and feeder
  // -------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    seg_cmd_t                  feed_cmd;
    logic     [    SLOT_W-1:0] feed_slot;
    logic     [ SEG_IDX_W-1:0] feed_seg;
    logic     [PFWD_LEN_W-1:0] feed_fwd;
    logic                      feed_valid;
    logic                      feed_ready;
    logic                      feed_ctx;
    logic     [           1:0] feed_stop;
    logic                      feed_fin;
    logic                      feed_err;
    logic     [           1:0] feed_resp;
    logic                      cks_valid;

    assign cks_valid = cks_res_valid & (cks_res_lane == LANE_W'(l));

    amp_seg_lane #(
      .JOB_SLOTS(JOB_SLOTS),
      .FWD_W    (PFWD_LEN_W)
    ) u_lane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .idle_o        (lane_idle[l]),
      .empty_o       (lane_empty[l]),
      .start_i       (lane_start[l]),
      .start_cmd_i   (start_cmd),
      .start_slot_i  (start_slot),
      .start_after_i (start_after),
      .start_seg_i   (start_seg),
      .start_fwd_i   (start_fwd),
      .ctx_valid_o   (lane_ctx_valid[l]),
      .ctx_slot_o    (lane_ctx_slot[l]),
      .slot_stop_i   (slot_stop),
      .mlane_seg     (mlane_seg[l]),
      .tokbuf_seg    (tokbuf_seg[l]),
      .enc_seg       (enc_seg[l]),
      .pc_valid_o    (pc_valid[l]),
      .pc_ready_i    (pc_ready[l]),
      .pc_slot_o     (lane_pc_slot[l]),
      .pc_seg_o      (pc_seg[l]),
      .pc_tag_o      (pc_tag[l]),
      .pc_start_o    (pc_start[l]),
      .pc_len_o      (pc_len[l]),
      .pc_huff_o     (pc_huff[l]),
      .pc_dst_o      (pc_dst[l]),
      .pc_cap_o      (pc_cap[l]),
      .enc_cks       (enc_cks[l]),
      .enc_done      (enc_done[l]),
      .feed_valid_o  (feed_valid),
      .feed_ready_i  (feed_ready),
      .feed_cmd_o    (feed_cmd),
      .feed_ctx_o    (feed_ctx),
      .feed_slot_o   (feed_slot),
      .feed_seg_o    (feed_seg),
      .feed_fwd_o    (feed_fwd),
      .feed_stop_o   (feed_stop),
      .feed_fin_i    (feed_fin),
      .feed_err_i    (feed_err),
      .feed_resp_i   (feed_resp),
      .cks_valid_i   (cks_valid),
      .cks_crc32_i   (cks_res_crc32),
      .cks_adler32_i (cks_res_adler32),
      .cks_isize_i   (cks_res_isize),
      .cks_contrib_o (cks_contrib[l]),
      .cks_slot_o    (lane_cks_slot[l]),
      .cks_after_o   (cks_after[l]),
      .comb_slot_o   (lane_comb_slot[l]),
      .comb_done_i   (comb_done[lane_comb_slot[l]]),
      .comb_crc32_i  (comb_crc32[lane_comb_slot[l]]),
      .comb_adler32_i(comb_adler32[lane_comb_slot[l]]),
      .rderr_o       (lane_rderr[l]),
      .rderr_resp_o  (lane_rderr_resp[l]),
      .rderr_slot_o  (lane_rderr_slot[l]),
      .res_valid_o   (lane_res_valid[l]),
      .res_ready_i   (lane_res_ready[l]),
      .res_slot_o    (lane_res_slot[l]),
      .res_tag_o     (lane_res_tag[l]),
      .res_result_o  (lane_res[l])
    );

    amp_seg_feeder #(
      .CLANE_BYTES(CLANE_BYTES),
      .DATA_BYTES (DATA_BYTES),
      .PRIME_BYTES(PRIME_BYTES),
      .JOB_SLOTS  (JOB_SLOTS),
      .ENT_N      (PB_ENT_N),
      .PB_WORDS   (PB_WORDS)
    ) u_feeder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(feed_valid),
      .start_ready_o(feed_ready),
      .start_cmd_i  (feed_cmd),
      .start_ctx_i  (feed_ctx),
      .start_slot_i (feed_slot),
      .start_seg_i  (feed_seg),
      .start_fwd_i  (feed_fwd),
      .stop_i       (feed_stop),
      .rd           (rd[l]),
      .bytes_o      (mlane_bytes[l]),
      .cks_req_o    (cks_req[l]),
      .cks_gnt_i    (cks_gnt[l]),
      .cks_data_o   (cks_data[l]),
      .cks_nbytes_o (cks_nbytes[l]),
      .cks_last_o   (cks_last[l]),
      .fin_o        (feed_fin),
      .fin_err_o    (feed_err),
      .fin_resp_o   (feed_resp),
      .row_open_o   (row_open[l]),
      .row_slot_o   (row_slot[l]),
      .row_seg_o    (row_seg[l]),
      .row_fwd_i    (row_fwd[l]),
      .row_ent_i    (row_ent),
      .open_req_o   (open_req[l]),
      .open_slot_o  (open_slot[l]),
      .open_seg_o   (open_seg[l]),
      .open_ack_i   (open_ack[l]),
      .open_hit_i   (open_hit),
      .pw_valid_o   (pw_valid[l]),
      .pw_data_o    (pw_data[l]),
      .pw_end_o     (pw_end[l]),
      .pw_end_err_o (pw_end_err[l]),
      .pw_end_resp_o(pw_end_resp[l]),
      .pr_req_o     (pr_req[l]),
      .pr_ent_o     (pr_ent[l]),
      .pr_addr_o    (pr_addr[l]),
      .pr_gnt_i     (pr_gnt[l]),
      .pr_data_i    (pr_data[l]),
      .pr_wcnt_i    (pr_wcnt[l]),
      .pr_wend_err_i(pr_wend_err[l]),
      .pr_wresp_i   (pr_wresp[l]),
      .pr_end_o     (pr_end[l]),
      .pr_end_ent_o (pr_end_ent[l])
    );
  end
endmodule : amp_seg
