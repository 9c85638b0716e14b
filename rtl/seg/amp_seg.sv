// amp_seg: segment scheduler, feeder and checksum unit top. Takes compress jobs from the queue
// manager (job), runs each whole as one segment on a free compression lane (amp_seg_sched,
// amp_seg_lane per lane), reads its source through the lane's read DMA port and feeds the
// match-search lane CLANE_BYTES per cycle (amp_seg_feeder per lane), computes CRC-32 and
// Adler-32 of the bytes in one engine at DATA_BYTES per cycle with a context per lane
// (amp_seg_cks), gives the checksums to the lane's encoder, and returns the job result (done)
// after the encoder's segment done. huff=dynamic and huff=auto jobs complete at once with
// UNSUPPORTED / UNSUP_HUFF.
// Handshakes: valid/ready on every interface; one job per lane at a time; one done per job.
// Latency: segment commands the cycle after the job is taken; checksums 14 cycles after the
// stream's last beat entered the engine; done 2 cycles after the last of the lane's results.
module amp_seg
  import amp_pkg::*;
#(
  parameter int unsigned NUM_CLANES  = SRV_NUM_CLANES,
  parameter int unsigned CLANE_BYTES = SRV_CLANE_BYTES,
  parameter int unsigned DATA_BYTES  = SRV_AXI_DATA_W / 8,
  parameter int unsigned CWIN_BYTES  = SRV_CWIN_BYTES
) (
  input logic           clk_i,
  input logic           rst_ni,
  // Compress jobs from the queue manager and their results
        amp_job_if.dst  job,
        amp_done_if.src done,
  // Source reads, one read DMA requester port per lane (DATA_BYTES wide)
        amp_rd_if.req   rd         [NUM_CLANES],
  // Per lane: segment command and bytes to the match-search lane (CLANE_BYTES wide)
        amp_seg_if.src  mlane_seg  [NUM_CLANES],
        amp_bs_if.src   mlane_bytes[NUM_CLANES],
  // Per lane: segment command to the token buffer
        amp_seg_if.src  tokbuf_seg [NUM_CLANES],
  // Per lane: segment command, checksums and segment done of the encoder
        amp_seg_if.src  enc_seg    [NUM_CLANES],
        amp_cks_if.src  enc_cks    [NUM_CLANES],
        amp_done_if.dst enc_done   [NUM_CLANES]
);
  localparam int unsigned LANE_W = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1;
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);

  // Elaboration-time checks.
  localparam bit NUM_CLANES_OK = (NUM_CLANES >= 1) && (NUM_CLANES <= 4);
  localparam bit CLANE_BYTES_OK = (CLANE_BYTES == 4) || (CLANE_BYTES == 8);
  localparam bit DATA_BYTES_OK = (DATA_BYTES == 16) || (DATA_BYTES == 32);
  localparam bit DATA_BYTES_MULT = (DATA_BYTES % CLANE_BYTES) == 0;
  localparam bit CWIN_BYTES_POW2 = (CWIN_BYTES & (CWIN_BYTES - 1)) == 0;
  localparam bit CWIN_BYTES_RANGE = (CWIN_BYTES >= 256) && (CWIN_BYTES <= MAX_DISTANCE);

  if (!NUM_CLANES_OK) begin : g_bad_num_clanes
    $error("amp_seg: NUM_CLANES must be 1 to 4");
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
  logic        [NUM_CLANES-1:0]            lane_idle;
  logic        [NUM_CLANES-1:0]            lane_start;
  logic        [     TAG_W-1:0]            start_tag;
  desc_t                                   start_desc;
  logic        [NUM_CLANES-1:0]            lane_res_valid;
  logic        [NUM_CLANES-1:0]            lane_res_ready;
  logic        [NUM_CLANES-1:0][TAG_W-1:0] lane_res_tag;
  job_result_t [NUM_CLANES-1:0]            lane_res;

  amp_seg_sched #(
    .NUM_CLANES(NUM_CLANES)
  ) u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job             (job),
    .done            (done),
    .lane_idle_i     (lane_idle),
    .lane_start_o    (lane_start),
    .start_tag_o     (start_tag),
    .start_desc_o    (start_desc),
    .lane_res_valid_i(lane_res_valid),
    .lane_res_ready_o(lane_res_ready),
    .lane_res_tag_i  (lane_res_tag),
    .lane_res_i      (lane_res)
  );

  // -------------------------------------------------------------------------------------------
  // Checksum engine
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

  // -------------------------------------------------------------------------------------------
  // Lanes: job control and feeder
  // -------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    logic                  feed_valid;
    logic                  feed_ready;
    logic [AXI_ADDR_W-1:0] feed_addr;
    logic [     LEN_W-1:0] feed_len;
    logic [     TAG_W-1:0] feed_tag;
    logic                  feed_gather;
    logic [          15:0] feed_gather_cnt;
    logic                  feed_fin;
    logic                  feed_err;
    logic [           1:0] feed_resp;
    logic                  cks_valid;

    assign cks_valid = cks_res_valid & (cks_res_lane == LANE_W'(l));

    amp_seg_lane u_lane (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .idle_o           (lane_idle[l]),
      .start_i          (lane_start[l]),
      .start_tag_i      (start_tag),
      .start_desc_i     (start_desc),
      .mlane_seg        (mlane_seg[l]),
      .tokbuf_seg       (tokbuf_seg[l]),
      .enc_seg          (enc_seg[l]),
      .enc_cks          (enc_cks[l]),
      .enc_done         (enc_done[l]),
      .feed_valid_o     (feed_valid),
      .feed_ready_i     (feed_ready),
      .feed_addr_o      (feed_addr),
      .feed_len_o       (feed_len),
      .feed_tag_o       (feed_tag),
      .feed_gather_o    (feed_gather),
      .feed_gather_cnt_o(feed_gather_cnt),
      .feed_fin_i       (feed_fin),
      .feed_err_i       (feed_err),
      .feed_resp_i      (feed_resp),
      .cks_valid_i      (cks_valid),
      .cks_crc32_i      (cks_res_crc32),
      .cks_adler32_i    (cks_res_adler32),
      .cks_isize_i      (cks_res_isize),
      .res_valid_o      (lane_res_valid[l]),
      .res_ready_i      (lane_res_ready[l]),
      .res_tag_o        (lane_res_tag[l]),
      .res_result_o     (lane_res[l])
    );

    amp_seg_feeder #(
      .CLANE_BYTES(CLANE_BYTES),
      .DATA_BYTES (DATA_BYTES)
    ) u_feeder (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_valid_i     (feed_valid),
      .start_ready_o     (feed_ready),
      .start_addr_i      (feed_addr),
      .start_len_i       (feed_len),
      .start_tag_i       (feed_tag),
      .start_gather_i    (feed_gather),
      .start_gather_cnt_i(feed_gather_cnt),
      .rd                (rd[l]),
      .bytes_o           (mlane_bytes[l]),
      .cks_req_o         (cks_req[l]),
      .cks_gnt_i         (cks_gnt[l]),
      .cks_data_o        (cks_data[l]),
      .cks_nbytes_o      (cks_nbytes[l]),
      .cks_last_o        (cks_last[l]),
      .fin_o             (feed_fin),
      .fin_err_o         (feed_err),
      .fin_resp_o        (feed_resp)
    );
  end
endmodule : amp_seg
