// amp_seg_lane: job control of one compression lane. On start (a one-cycle pulse while idle) it
// loads the segment command of the whole job, presents it to the match-search lane, the token
// buffer and the encoder (each valid until its own ready) and starts the feeder. It holds the
// checksum engine's result for the lane and presents it on enc_cks until taken, takes the
// encoder's segment done once, and, when the feeder has ended the stream as well, forms the
// job result (read error, then write error, then overflow, then OK) and holds it until the
// scheduler takes it (res_valid_o/res_ready_i). idle_o is high from then on.
// Latency: the commands are presented the cycle after start; the result the cycle after the
// last of its conditions.
module amp_seg_lane
  import amp_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Start of a job (from the scheduler)
  output logic                            idle_o,
  input  logic                            start_i,
  input  logic           [     TAG_W-1:0] start_tag_i,
  input  desc_t                           start_desc_i,
  // Segment commands to the lane's units
         amp_seg_if.src                   mlane_seg,
         amp_seg_if.src                   tokbuf_seg,
         amp_seg_if.src                   enc_seg,
  // Checksums to the encoder and segment done from it
         amp_cks_if.src                   enc_cks,
         amp_done_if.dst                  enc_done,
  // Feeder start (valid/ready) and end of stream
  output logic                            feed_valid_o,
  input  logic                            feed_ready_i,
  output logic           [AXI_ADDR_W-1:0] feed_addr_o,
  output logic           [     LEN_W-1:0] feed_len_o,
  output logic           [     TAG_W-1:0] feed_tag_o,
  output logic                            feed_gather_o,
  output logic           [          15:0] feed_gather_cnt_o,
  input  logic                            feed_fin_i,
  input  logic                            feed_err_i,
  input  logic           [           1:0] feed_resp_i,
  // Checksum engine result for this lane (one-cycle pulse)
  input  logic                            cks_valid_i,
  input  logic           [          31:0] cks_crc32_i,
  input  logic           [          31:0] cks_adler32_i,
  input  logic           [          31:0] cks_isize_i,
  // Job result to the scheduler (valid/ready)
  output logic                            res_valid_o,
  input  logic                            res_ready_i,
  output logic           [     TAG_W-1:0] res_tag_o,
  output job_result_t                     res_result_o
);
  typedef enum logic [1:0] {
    LANE_IDLE   = 2'd0,  // no job
    LANE_RUN    = 2'd1,  // job running
    LANE_RESULT = 2'd2   // job result held for the scheduler
  } lane_state_e;

  lane_state_e             state_q;
  lane_state_e             state_d;
  seg_cmd_t                cmd_q;
  seg_cmd_t                cmd_d;
  // Outstanding handshakes and collected results of the running job
  logic                    mlane_pend_q;
  logic                    tokbuf_pend_q;
  logic                    enc_pend_q;
  logic                    feed_pend_q;
  logic                    feed_fin_q;
  logic                    cks_have_q;
  logic                    cks_sent_q;
  logic                    enc_have_q;
  logic                    rd_err_q;
  logic        [      1:0] rd_resp_q;
  logic        [     31:0] crc32_q;
  logic        [     31:0] adler32_q;
  logic        [     31:0] isize_q;
  logic        [      7:0] enc_status_q;
  logic        [      7:0] enc_err_q;
  logic        [LEN_W-1:0] enc_produced_q;
  logic                    unused_desc;
  job_result_t             result_q;
  job_result_t             result_d;
  logic                    all_done;
  logic                    enc_done_fire;
  logic                    cks_fire;

  // -------------------------------------------------------------------------------------------
  // Segment command: the whole job as one segment
  // -------------------------------------------------------------------------------------------
  // The descriptor fields that do not enter the command (job id, completion and context
  // addresses, prime, lanes, flags of decompress jobs, reserved) are not used here.
  assign unused_desc = ^start_desc_i;

  always_comb begin
    cmd_d            = '0;
    cmd_d.tag        = start_tag_i;
    cmd_d.fmt        = start_desc_i.ctrl.fmt;
    cmd_d.level      = start_desc_i.ctrl.level;
    cmd_d.huff       = start_desc_i.ctrl.huff;
    cmd_d.first_seg  = 1'b1;
    cmd_d.last_seg   = 1'b1;
    cmd_d.gather     = start_desc_i.ctrl.flag_gather;
    cmd_d.gather_cnt = start_desc_i.gather_cnt;
    cmd_d.src_addr   = start_desc_i.src_addr;
    cmd_d.job_len    = start_desc_i.src_len;
    cmd_d.seg_start  = '0;
    cmd_d.seg_len    = start_desc_i.src_len;
    cmd_d.prime_len  = '0;
    cmd_d.dst_addr   = start_desc_i.dst_addr;
    cmd_d.dst_cap    = start_desc_i.dst_cap;
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cmd_q <= cmd_d;
    end
  end

  assign mlane_seg.valid   = mlane_pend_q;
  assign mlane_seg.cmd     = cmd_q;
  assign tokbuf_seg.valid  = tokbuf_pend_q;
  assign tokbuf_seg.cmd    = cmd_q;
  assign enc_seg.valid     = enc_pend_q;
  assign enc_seg.cmd       = cmd_q;
  assign feed_valid_o      = feed_pend_q;
  assign feed_addr_o       = cmd_q.src_addr[AXI_ADDR_W-1:0];
  assign feed_len_o        = cmd_q.job_len;
  assign feed_tag_o        = cmd_q.tag;
  assign feed_gather_o     = cmd_q.gather;
  assign feed_gather_cnt_o = cmd_q.gather_cnt;

  // -------------------------------------------------------------------------------------------
  // Checksums and encoder done
  // -------------------------------------------------------------------------------------------
  assign enc_cks.valid     = cks_have_q & ~cks_sent_q;
  assign enc_cks.tag       = cmd_q.tag;
  assign enc_cks.crc32     = crc32_q;
  assign enc_cks.adler32   = adler32_q;
  assign enc_cks.isize     = isize_q;
  assign cks_fire          = enc_cks.valid & enc_cks.ready;

  assign enc_done.ready    = (state_q == LANE_RUN) & ~enc_have_q;
  assign enc_done_fire     = enc_done.valid & enc_done.ready;

  always_ff @(posedge clk_i) begin
    if (cks_valid_i) begin
      crc32_q   <= cks_crc32_i;
      adler32_q <= cks_adler32_i;
      isize_q   <= cks_isize_i;
    end
    if (enc_done_fire) begin
      enc_status_q   <= enc_done.result.status;
      enc_err_q      <= enc_done.result.err;
      enc_produced_q <= enc_done.result.bytes_produced;
    end
    if (feed_fin_i) begin
      rd_resp_q <= feed_resp_i;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Job result
  // -------------------------------------------------------------------------------------------
  assign all_done = ~mlane_pend_q & ~tokbuf_pend_q & ~enc_pend_q & ~feed_pend_q & feed_fin_q
                  & cks_sent_q & enc_have_q;

  always_comb begin
    result_d                = '0;
    result_d.bytes_consumed = cmd_q.job_len;
    result_d.bytes_produced = enc_produced_q;
    result_d.checksum       = (cmd_q.fmt == FMT_ZLIB) ? adler32_q : crc32_q;
    if (rd_err_q) begin
      result_d.status = ST_AXI_RD_ERR;
      result_d.err    = (rd_resp_q == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
    end else if (enc_status_q == ST_AXI_WR_ERR) begin
      result_d.status = ST_AXI_WR_ERR;
      result_d.err    = enc_err_q;
    end else if (enc_status_q == ST_OUTPUT_OVERFLOW) begin
      result_d.status = ST_OUTPUT_OVERFLOW;
      result_d.err    = enc_err_q;
    end else begin
      result_d.status = ST_OK;
      result_d.err    = ERR_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == LANE_RUN) && all_done) begin
      result_q <= result_d;
    end
  end

  assign res_valid_o  = (state_q == LANE_RESULT);
  assign res_tag_o    = cmd_q.tag;
  assign res_result_o = result_q;
  assign idle_o       = (state_q == LANE_IDLE);

  // -------------------------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LANE_IDLE: begin
        if (start_i) begin
          state_d = LANE_RUN;
        end
      end
      LANE_RUN: begin
        if (all_done) begin
          state_d = LANE_RESULT;
        end
      end
      LANE_RESULT: begin
        if (res_ready_i) begin
          state_d = LANE_IDLE;
        end
      end
      default: begin
        state_d = LANE_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= LANE_IDLE;
      mlane_pend_q  <= 1'b0;
      tokbuf_pend_q <= 1'b0;
      enc_pend_q    <= 1'b0;
      feed_pend_q   <= 1'b0;
      feed_fin_q    <= 1'b0;
      cks_have_q    <= 1'b0;
      cks_sent_q    <= 1'b0;
      enc_have_q    <= 1'b0;
      rd_err_q      <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == LANE_IDLE) && start_i) begin
        mlane_pend_q  <= 1'b1;
        tokbuf_pend_q <= 1'b1;
        enc_pend_q    <= 1'b1;
        feed_pend_q   <= 1'b1;
        feed_fin_q    <= 1'b0;
        cks_have_q    <= 1'b0;
        cks_sent_q    <= 1'b0;
        enc_have_q    <= 1'b0;
        rd_err_q      <= 1'b0;
      end else begin
        if (mlane_seg.ready) begin
          mlane_pend_q <= 1'b0;
        end
        if (tokbuf_seg.ready) begin
          tokbuf_pend_q <= 1'b0;
        end
        if (enc_seg.ready) begin
          enc_pend_q <= 1'b0;
        end
        if (feed_ready_i) begin
          feed_pend_q <= 1'b0;
        end
        if (feed_fin_i) begin
          feed_fin_q <= 1'b1;
          rd_err_q   <= feed_err_i;
        end
        if (cks_valid_i) begin
          cks_have_q <= 1'b1;
        end
        if (cks_fire) begin
          cks_sent_q <= 1'b1;
        end
        if (enc_done_fire) begin
          enc_have_q <= 1'b1;
        end
      end
    end
  end
endmodule : amp_seg_lane
