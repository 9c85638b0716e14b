// amp_seg_lane: segment control of one compression lane. On start (a one-cycle pulse while idle)
// it loads the segment command, its job slot, segment index and the bytes after it, presents the
// command to the match-search lane, the token buffer, the encoder and the placement block (each
// valid until its own ready) and starts the feeder with the prime and segment reads. The
// checksum engine's result for the lane goes to the combine unit (cks_contrib_o, with the slot
// and the bytes after the segment) and is held for enc_cks: a segment that is not the job's last
// gives its own values; the last gives the slot's combined values and the job length once the
// combine unit has them all. It takes the encoder's done once, and when the feeder has ended
// the stream as well, holds the segment result (written bytes, status) until the scheduler
// takes it (res_valid_o/res_ready_i). A read error at the feeder's end pulses rderr_o. stop_i
// (the job was stopped) ends the feeder's stream early.
// Latency: the commands are presented the cycle after start; the result the cycle after the
// last of its conditions.
module amp_seg_lane
  import amp_pkg::*;
#(
  parameter  int unsigned JOB_SLOTS = 4,
  localparam int unsigned SLOT_W    = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Start of a segment (from the scheduler)
  output logic                            idle_o,
  input  logic                            start_i,
  input  seg_cmd_t                        start_cmd_i,
  input  logic           [    SLOT_W-1:0] start_slot_i,
  input  logic           [     LEN_W-1:0] start_after_i,
  input  logic           [           1:0] start_seg_i,
  output logic           [    SLOT_W-1:0] slot_o,
  input  logic                            stop_i,
  // Segment commands to the lane's units
         amp_seg_if.src                   mlane_seg,
         amp_seg_if.src                   tokbuf_seg,
         amp_seg_if.src                   enc_seg,
  // Placement command (valid/ready)
  output logic                            pc_valid_o,
  input  logic                            pc_ready_i,
  output logic           [           1:0] pc_seg_o,
  output logic           [     TAG_W-1:0] pc_tag_o,
  output logic           [     LEN_W-1:0] pc_start_o,
  output logic           [     LEN_W-1:0] pc_len_o,
  output logic           [           1:0] pc_huff_o,
  output logic           [AXI_ADDR_W-1:0] pc_dst_o,
  output logic           [     LEN_W-1:0] pc_cap_o,
  // Checksums to the encoder and segment done from it
         amp_cks_if.src                   enc_cks,
         amp_done_if.dst                  enc_done,
  // Feeder start (valid/ready), stop and end of stream
  output logic                            feed_valid_o,
  input  logic                            feed_ready_i,
  output seg_cmd_t                        feed_cmd_o,
  output logic                            feed_stop_o,
  input  logic                            feed_fin_i,
  input  logic                            feed_err_i,
  input  logic           [           1:0] feed_resp_i,
  // Checksum engine result for this lane (one-cycle pulse) and contribution to the combine
  input  logic                            cks_valid_i,
  input  logic           [          31:0] cks_crc32_i,
  input  logic           [          31:0] cks_adler32_i,
  input  logic           [          31:0] cks_isize_i,
  output logic                            cks_contrib_o,
  output logic           [     LEN_W-1:0] cks_after_o,
  // Combined checksums of the lane's job slot
  input  logic                            comb_done_i,
  input  logic           [          31:0] comb_crc32_i,
  input  logic           [          31:0] comb_adler32_i,
  // Read error of the feeder (pulse)
  output logic                            rderr_o,
  output logic           [           1:0] rderr_resp_o,
  // Segment result to the scheduler (valid/ready)
  output logic                            res_valid_o,
  input  logic                            res_ready_i,
  output logic           [     TAG_W-1:0] res_tag_o,
  output job_result_t                     res_result_o
);
  typedef enum logic [1:0] {
    LANE_IDLE   = 2'd0,  // no segment
    LANE_RUN    = 2'd1,  // segment running
    LANE_RESULT = 2'd2   // segment result held for the scheduler
  } lane_state_e;

  lane_state_e              state_q;
  lane_state_e              state_d;
  seg_cmd_t                 cmd_q;
  logic        [SLOT_W-1:0] slot_q;
  logic        [ LEN_W-1:0] after_q;
  logic        [       1:0] seg_q;
  // Outstanding handshakes and collected results of the running segment
  logic                     mlane_pend_q;
  logic                     tokbuf_pend_q;
  logic                     enc_pend_q;
  logic                     pc_pend_q;
  logic                     feed_pend_q;
  logic                     feed_fin_q;
  logic                     cks_have_q;
  logic                     cks_sent_q;
  logic                     enc_have_q;
  logic                     rd_err_q;
  logic        [       1:0] rd_resp_q;
  logic        [      31:0] crc32_q;
  logic        [      31:0] adler32_q;
  logic        [      31:0] isize_q;
  logic        [       7:0] enc_status_q;
  logic        [       7:0] enc_err_q;
  logic        [ LEN_W-1:0] enc_produced_q;
  logic                     all_done;
  logic                     enc_done_fire;
  logic                     cks_fire;
  logic                     cks_ready_for_enc;
  logic        [       7:0] status_d;
  logic        [       7:0] err_d;

  // -------------------------------------------------------------------------------------------
  // Segment command
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == LANE_IDLE) begin
      cmd_q   <= start_cmd_i;
      slot_q  <= start_slot_i;
      after_q <= start_after_i;
      seg_q   <= start_seg_i;
    end
  end

  assign slot_o            = slot_q;
  assign mlane_seg.valid   = mlane_pend_q;
  assign mlane_seg.cmd     = cmd_q;
  assign tokbuf_seg.valid  = tokbuf_pend_q;
  assign tokbuf_seg.cmd    = cmd_q;
  assign enc_seg.valid     = enc_pend_q;
  assign enc_seg.cmd       = cmd_q;
  assign pc_valid_o        = pc_pend_q;
  assign pc_seg_o          = seg_q;
  assign pc_tag_o          = cmd_q.tag;
  assign pc_start_o        = cmd_q.seg_start;
  assign pc_len_o          = cmd_q.seg_len;
  assign pc_huff_o         = cmd_q.huff;
  assign pc_dst_o          = cmd_q.dst_addr[AXI_ADDR_W-1:0];
  assign pc_cap_o          = cmd_q.dst_cap;
  assign feed_valid_o      = feed_pend_q;
  assign feed_cmd_o        = cmd_q;
  assign feed_stop_o       = stop_i & (state_q == LANE_RUN);

  // -------------------------------------------------------------------------------------------
  // Checksums, combine contribution and encoder done
  // -------------------------------------------------------------------------------------------
  assign cks_contrib_o     = cks_valid_i & (state_q == LANE_RUN);
  assign cks_after_o       = after_q;

  // The last segment's trailer takes the job's combined values.
  assign cks_ready_for_enc = cks_have_q & ~cks_sent_q & (~cmd_q.last_seg | comb_done_i);
  assign enc_cks.valid     = cks_ready_for_enc;
  assign enc_cks.tag       = cmd_q.tag;
  assign enc_cks.crc32     = cmd_q.last_seg ? comb_crc32_i : crc32_q;
  assign enc_cks.adler32   = cmd_q.last_seg ? comb_adler32_i : adler32_q;
  assign enc_cks.isize     = cmd_q.last_seg ? cmd_q.job_len : isize_q;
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

  assign rderr_o = feed_fin_i & feed_err_i & (state_q == LANE_RUN);
  assign rderr_resp_o = feed_resp_i;

  // -------------------------------------------------------------------------------------------
  // Segment result
  // -------------------------------------------------------------------------------------------
  assign all_done = ~mlane_pend_q & ~tokbuf_pend_q & ~enc_pend_q & ~pc_pend_q & ~feed_pend_q &
      feed_fin_q & cks_sent_q & enc_have_q;

  always_comb begin
    if (rd_err_q) begin
      status_d = ST_AXI_RD_ERR;
      err_d    = (rd_resp_q == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
    end else if (enc_status_q == ST_AXI_WR_ERR || enc_status_q == ST_OUTPUT_OVERFLOW) begin
      status_d = enc_status_q;
      err_d    = enc_err_q;
    end else begin
      status_d = ST_OK;
      err_d    = ERR_NONE;
    end
  end

  logic [7:0] res_status_q;
  logic [7:0] res_err_q;

  always_ff @(posedge clk_i) begin
    if ((state_q == LANE_RUN) && all_done) begin
      res_status_q <= status_d;
      res_err_q    <= err_d;
    end
  end

  // Segment result: status, error code and the bytes the segment wrote.
  always_comb begin
    res_result_o                = '0;
    res_result_o.status         = res_status_q;
    res_result_o.err            = res_err_q;
    res_result_o.bytes_consumed = cmd_q.seg_len;
    res_result_o.bytes_produced = enc_produced_q;
  end

  assign res_valid_o = (state_q == LANE_RESULT);
  assign res_tag_o   = cmd_q.tag;
  assign idle_o      = (state_q == LANE_IDLE);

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
      pc_pend_q     <= 1'b0;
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
        pc_pend_q     <= 1'b1;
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
        if (pc_ready_i) begin
          pc_pend_q <= 1'b0;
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
