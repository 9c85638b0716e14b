// amp_seg_lane: segment control of one compression lane, up to two segments at once. A segment
// enters one of two contexts on start (a one-cycle pulse while idle_o). Its front side is the
// feeder start, the match-search lane's and the token buffer's commands, the feeder's end of
// stream and the checksum engine's result; its back side is the encoder's command, the
// placement command, enc_cks, the encoder's done and the segment result. Every handshake serves
// the contexts in start order (a pointer per handshake), so each unit takes its commands in
// segment order, when it is ready for the next one. The lane is free for a new segment when a
// context is free and the other one, if busy, has had its feeder start and its match-search and
// token-buffer commands taken: the new segment's reads then follow the other one's, and its
// search starts when the other's search is over. Results leave oldest first
// (res_valid_o/res_ready_i). The checksum result goes to the combine unit (cks_contrib_o, with
// the slot and the bytes after the segment) and is held for enc_cks: a segment that is not the
// job's last gives its own values; the last gives the slot's combined values and the job length
// once the combine unit has them all (comb_slot_o selects the slot). A segment whose prime is a
// preset dictionary gets the dictionary's result first: its Adler-32 is held as the DICTID (no
// contribution), and the encoder's command waits for it and carries it in dict_id. A read error
// at the feeder's end pulses rderr_o. feed_stop_o[c]: the job of context c was stopped.
// Latency: commands are presented the cycle after start; a result the cycle after the last of
// its conditions.
module amp_seg_lane
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter  int unsigned JOB_SLOTS = 8,
  parameter  int unsigned FWD_W     = 14,
  localparam int unsigned SLOT_W    = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned CTX_N     = 2
) (
  input logic clk_i,
  input logic rst_ni,
  // Start of a segment (from the scheduler)
  output logic idle_o,  // free for a segment
  output logic empty_o,  // no segment
  input logic start_i,
  input seg_cmd_t start_cmd_i,
  input logic [SLOT_W-1:0] start_slot_i,
  input logic [LEN_W-1:0] start_after_i,
  input logic [SEG_IDX_W-1:0] start_seg_i,
  input logic [FWD_W-1:0] start_fwd_i,  // the job's forwarding length F
  // Contexts' valid bits and job slots (the scheduler's lane limit)
  output logic [CTX_N-1:0] ctx_valid_o,
  output logic [CTX_N-1:0][SLOT_W-1:0] ctx_slot_o,
  // Stop lines of the job slots
  input logic [JOB_SLOTS-1:0] slot_stop_i,
  // Segment commands to the lane's units
  amp_seg_if.src mlane_seg,
  amp_seg_if.src tokbuf_seg,
  amp_seg_if.src enc_seg,
  // Placement command (valid/ready)
  output logic pc_valid_o,
  input logic pc_ready_i,
  output logic [SLOT_W-1:0] pc_slot_o,
  output logic [SEG_IDX_W-1:0] pc_seg_o,
  output logic [TAG_W-1:0] pc_tag_o,
  output logic [LEN_W-1:0] pc_start_o,
  output logic [LEN_W-1:0] pc_len_o,
  output logic [1:0] pc_huff_o,
  output logic [AXI_ADDR_W-1:0] pc_dst_o,
  output logic [LEN_W-1:0] pc_cap_o,
  // Checksums to the encoder and segment done from it
  amp_cks_if.src enc_cks,
  amp_done_if.dst enc_done,
  // Feeder start (valid/ready) with its context, stop per context, end of stream
  output logic feed_valid_o,
  input logic feed_ready_i,
  output seg_cmd_t feed_cmd_o,
  output logic feed_ctx_o,
  output logic [SLOT_W-1:0] feed_slot_o,
  output logic [SEG_IDX_W-1:0] feed_seg_o,
  output logic [FWD_W-1:0] feed_fwd_o,
  output logic [CTX_N-1:0] feed_stop_o,
  input logic feed_fin_i,
  input logic feed_err_i,
  input logic [1:0] feed_resp_i,
  // Checksum engine result for this lane (one-cycle pulse) and contribution to the combine
  input logic cks_valid_i,
  input logic [31:0] cks_crc32_i,
  input logic [31:0] cks_adler32_i,
  input logic [31:0] cks_isize_i,
  output logic cks_contrib_o,
  output logic [SLOT_W-1:0] cks_slot_o,
  output logic [LEN_W-1:0] cks_after_o,
  // Combined checksums of the job slot of the segment waiting for enc_cks
  output logic [SLOT_W-1:0] comb_slot_o,
  input logic comb_done_i,
  input logic [31:0] comb_crc32_i,
  input logic [31:0] comb_adler32_i,
  // Read error of the feeder (pulse) with its job slot
  output logic rderr_o,
  output logic [1:0] rderr_resp_o,
  output logic [SLOT_W-1:0] rderr_slot_o,
  // Segment result of the oldest context to the scheduler (valid/ready)
  output logic res_valid_o,
  input logic res_ready_i,
  output logic [SLOT_W-1:0] res_slot_o,
  output logic [TAG_W-1:0] res_tag_o,
  output job_result_t res_result_o
);
  // Contexts
  logic     [CTX_N-1:0]                ctx_valid_q;
  seg_cmd_t [CTX_N-1:0]                cmd_q;
  logic     [CTX_N-1:0][   SLOT_W-1:0] slot_q;
  logic     [CTX_N-1:0][    LEN_W-1:0] after_q;
  logic     [CTX_N-1:0][SEG_IDX_W-1:0] seg_q;
  logic     [CTX_N-1:0][    FWD_W-1:0] fwd_q;
  // Front side: pending handshakes and collected events
  logic     [CTX_N-1:0]                mlane_pend_q;
  logic     [CTX_N-1:0]                tokbuf_pend_q;
  logic     [CTX_N-1:0]                feed_pend_q;
  logic     [CTX_N-1:0]                feed_fin_q;
  logic     [CTX_N-1:0]                rd_err_q;
  logic     [CTX_N-1:0][          1:0] rd_resp_q;
  logic     [CTX_N-1:0]                cks_have_q;
  logic     [CTX_N-1:0][         31:0] crc32_q;
  logic     [CTX_N-1:0][         31:0] adler32_q;
  logic     [CTX_N-1:0][         31:0] isize_q;
  logic     [CTX_N-1:0]                did_have_q;  // the dictionary's Adler-32 is held
  logic     [CTX_N-1:0][         31:0] dict_id_q;
  // Back side
  logic     [CTX_N-1:0]                enc_pend_q;
  logic     [CTX_N-1:0]                pc_pend_q;
  logic     [CTX_N-1:0]                cks_sent_q;
  logic     [CTX_N-1:0]                enc_have_q;
  logic     [CTX_N-1:0][          7:0] enc_status_q;
  logic     [CTX_N-1:0][          7:0] enc_err_q;
  logic     [CTX_N-1:0][    LEN_W-1:0] enc_produced_q;
  // Pointers: the oldest context and, per handshake, the context it serves next
  logic                                old_q;
  logic                                mlane_ptr_q;
  logic                                tokbuf_ptr_q;
  logic                                feed_ptr_q;
  logic                                fin_ptr_q;
  logic                                cks_ptr_q;
  logic                                enc_ptr_q;
  logic                                pc_ptr_q;
  logic                                ecks_ptr_q;
  logic                                done_ptr_q;
  // Events
  logic                                alloc;
  logic                                start;
  logic                                mlane_fire;
  logic                                tokbuf_fire;
  logic                                feed_fire;
  logic                                enc_fire;
  logic                                pc_fire;
  logic                                ecks_fire;
  logic                                done_fire;
  logic                                cks_take;
  logic                                cks_dict;  // the result is the dictionary's
  logic                                cks_seg;  // the result is the segment's
  logic                                did_ready;  // the encoder's context has its DICTID
  seg_cmd_t                            enc_cmd;
  logic                                res_fire;
  logic     [CTX_N-1:0]                front_started;
  logic     [CTX_N-1:0]                all_done;
  logic     [CTX_N-1:0][          7:0] status_d;
  logic     [CTX_N-1:0][          7:0] err_d;

  // -------------------------------------------------------------------------------------------
  // Allocation: contexts are filled alternately, so every pointer follows the start order. The
  // oldest context is empty only when both are.
  // -------------------------------------------------------------------------------------------
  assign alloc = ctx_valid_q[old_q] ? ~old_q : old_q;
  assign start = start_i & idle_o;

  for (genvar c = 0; c < CTX_N; c++) begin : g_front
    assign front_started[c] = ~mlane_pend_q[c] & ~tokbuf_pend_q[c] & ~feed_pend_q[c];
  end

  assign empty_o = ~ctx_valid_q[old_q];
  assign idle_o  = ~ctx_valid_q[old_q] | (~ctx_valid_q[~old_q] & front_started[old_q]);

  always_ff @(posedge clk_i) begin
    if (start) begin
      cmd_q[alloc]   <= start_cmd_i;
      slot_q[alloc]  <= start_slot_i;
      after_q[alloc] <= start_after_i;
      seg_q[alloc]   <= start_seg_i;
      fwd_q[alloc]   <= start_fwd_i;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Front side
  // -------------------------------------------------------------------------------------------
  assign mlane_seg.valid  = mlane_pend_q[mlane_ptr_q];
  assign mlane_seg.cmd    = cmd_q[mlane_ptr_q];
  assign tokbuf_seg.valid = tokbuf_pend_q[tokbuf_ptr_q];
  assign tokbuf_seg.cmd   = cmd_q[tokbuf_ptr_q];
  assign feed_valid_o     = feed_pend_q[feed_ptr_q];
  assign feed_cmd_o       = cmd_q[feed_ptr_q];
  assign feed_ctx_o       = feed_ptr_q;
  assign feed_slot_o      = slot_q[feed_ptr_q];
  assign feed_seg_o       = seg_q[feed_ptr_q];
  assign feed_fwd_o       = fwd_q[feed_ptr_q];
  assign ctx_valid_o      = ctx_valid_q;
  assign ctx_slot_o       = slot_q;
  assign mlane_fire       = mlane_seg.valid & mlane_seg.ready;
  assign tokbuf_fire      = tokbuf_seg.valid & tokbuf_seg.ready;
  assign feed_fire        = feed_valid_o & feed_ready_i;

  for (genvar c = 0; c < CTX_N; c++) begin : g_stop
    assign feed_stop_o[c] = ctx_valid_q[c] & slot_stop_i[slot_q[c]];
  end

  // The checksum engine gives one result per segment, in the lane's segment order, and for a
  // segment with a preset dictionary the dictionary's result before it.
  assign cks_take      = cks_valid_i & ctx_valid_q[cks_ptr_q] & ~cks_have_q[cks_ptr_q];
  assign cks_dict      = cks_take & cmd_q[cks_ptr_q].dict & ~did_have_q[cks_ptr_q];
  assign cks_seg       = cks_take & ~cks_dict;
  assign cks_contrib_o = cks_seg;
  assign cks_slot_o    = slot_q[cks_ptr_q];
  assign cks_after_o   = after_q[cks_ptr_q];

  assign rderr_o       = feed_fin_i & feed_err_i & ctx_valid_q[fin_ptr_q];
  assign rderr_resp_o  = feed_resp_i;
  assign rderr_slot_o  = slot_q[fin_ptr_q];

  always_ff @(posedge clk_i) begin
    if (cks_dict) begin
      dict_id_q[cks_ptr_q] <= cks_adler32_i;
    end
    if (cks_seg) begin
      crc32_q[cks_ptr_q]   <= cks_crc32_i;
      adler32_q[cks_ptr_q] <= cks_adler32_i;
      isize_q[cks_ptr_q]   <= cks_isize_i;
    end
    if (feed_fin_i) begin
      rd_resp_q[fin_ptr_q] <= feed_resp_i;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Back side
  // -------------------------------------------------------------------------------------------
  // The zlib header comes first in the encoder's stream: a segment with a preset dictionary
  // waits for its DICTID (held about 14 cycles after the dictionary's last beat, before any of
  // the segment's own bytes reach the lane).
  assign did_ready = ~cmd_q[enc_ptr_q].dict | did_have_q[enc_ptr_q];
  always_comb begin
    enc_cmd         = cmd_q[enc_ptr_q];
    enc_cmd.dict_id = cmd_q[enc_ptr_q].dict ? dict_id_q[enc_ptr_q] : '0;
  end
  assign enc_seg.valid = enc_pend_q[enc_ptr_q] & did_ready;
  assign enc_seg.cmd = enc_cmd;
  assign enc_fire = enc_seg.valid & enc_seg.ready;
  assign pc_valid_o = pc_pend_q[pc_ptr_q];
  assign pc_fire = pc_valid_o & pc_ready_i;
  assign pc_slot_o = slot_q[pc_ptr_q];
  assign pc_seg_o = seg_q[pc_ptr_q];
  assign pc_tag_o = cmd_q[pc_ptr_q].tag;
  assign pc_start_o = cmd_q[pc_ptr_q].seg_start;
  assign pc_len_o = cmd_q[pc_ptr_q].seg_len;
  assign pc_huff_o = cmd_q[pc_ptr_q].huff;
  assign pc_dst_o = cmd_q[pc_ptr_q].dst_addr[AXI_ADDR_W-1:0];
  assign pc_cap_o = cmd_q[pc_ptr_q].dst_cap;

  // The last segment's trailer takes the job's combined values.
  assign comb_slot_o = slot_q[ecks_ptr_q];
  assign enc_cks.valid   = cks_have_q[ecks_ptr_q] & ~cks_sent_q[ecks_ptr_q] &
      (~cmd_q[ecks_ptr_q].last_seg | comb_done_i);
  assign enc_cks.tag = cmd_q[ecks_ptr_q].tag;
  assign enc_cks.crc32 = cmd_q[ecks_ptr_q].last_seg ? comb_crc32_i : crc32_q[ecks_ptr_q];
  assign enc_cks.adler32 = cmd_q[ecks_ptr_q].last_seg ? comb_adler32_i : adler32_q[ecks_ptr_q];
  assign enc_cks.isize   = cmd_q[ecks_ptr_q].last_seg ? cmd_q[ecks_ptr_q].job_len
                                                      : isize_q[ecks_ptr_q];
  assign ecks_fire = enc_cks.valid & enc_cks.ready;

  assign enc_done.ready = ctx_valid_q[done_ptr_q] & ~enc_have_q[done_ptr_q];
  assign done_fire = enc_done.valid & enc_done.ready;

  always_ff @(posedge clk_i) begin
    if (done_fire) begin
      enc_status_q[done_ptr_q]   <= enc_done.result.status;
      enc_err_q[done_ptr_q]      <= enc_done.result.err;
      enc_produced_q[done_ptr_q] <= enc_done.result.bytes_produced;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Segment results, oldest first
  // -------------------------------------------------------------------------------------------
  for (genvar c = 0; c < CTX_N; c++) begin : g_res
    assign all_done[c] = ctx_valid_q[c] & front_started[c] & ~enc_pend_q[c] & ~pc_pend_q[c] &
        feed_fin_q[c] & cks_sent_q[c] & enc_have_q[c];

    always_comb begin
      if (rd_err_q[c]) begin
        status_d[c] = ST_AXI_RD_ERR;
        err_d[c]    = (rd_resp_q[c] == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
      end else if (enc_status_q[c] == ST_AXI_WR_ERR || enc_status_q[c] == ST_OUTPUT_OVERFLOW) begin
        status_d[c] = enc_status_q[c];
        err_d[c]    = enc_err_q[c];
      end else begin
        status_d[c] = ST_OK;
        err_d[c]    = ERR_NONE;
      end
    end
  end

  always_comb begin
    res_result_o                = '0;
    res_result_o.status         = status_d[old_q];
    res_result_o.err            = err_d[old_q];
    res_result_o.bytes_consumed = cmd_q[old_q].seg_len;
    res_result_o.bytes_produced = enc_produced_q[old_q];
  end

  assign res_valid_o = all_done[old_q];
  assign res_fire    = res_valid_o & res_ready_i;
  assign res_slot_o  = slot_q[old_q];
  assign res_tag_o   = cmd_q[old_q].tag;

  // -------------------------------------------------------------------------------------------
  // Control: context flags and pointers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_valid_q   <= '0;
      mlane_pend_q  <= '0;
      tokbuf_pend_q <= '0;
      feed_pend_q   <= '0;
      feed_fin_q    <= '0;
      rd_err_q      <= '0;
      cks_have_q    <= '0;
      did_have_q    <= '0;
      enc_pend_q    <= '0;
      pc_pend_q     <= '0;
      cks_sent_q    <= '0;
      enc_have_q    <= '0;
    end else begin
      for (int unsigned c = 0; c < CTX_N; c++) begin
        if (start && alloc == 1'(c)) begin
          ctx_valid_q[c]   <= 1'b1;
          mlane_pend_q[c]  <= 1'b1;
          tokbuf_pend_q[c] <= 1'b1;
          feed_pend_q[c]   <= 1'b1;
          feed_fin_q[c]    <= 1'b0;
          rd_err_q[c]      <= 1'b0;
          cks_have_q[c]    <= 1'b0;
          did_have_q[c]    <= 1'b0;
          enc_pend_q[c]    <= 1'b1;
          pc_pend_q[c]     <= 1'b1;
          cks_sent_q[c]    <= 1'b0;
          enc_have_q[c]    <= 1'b0;
        end else begin
          if (res_fire && old_q == 1'(c)) begin
            ctx_valid_q[c] <= 1'b0;
          end
          if (mlane_fire && mlane_ptr_q == 1'(c)) begin
            mlane_pend_q[c] <= 1'b0;
          end
          if (tokbuf_fire && tokbuf_ptr_q == 1'(c)) begin
            tokbuf_pend_q[c] <= 1'b0;
          end
          if (feed_fire && feed_ptr_q == 1'(c)) begin
            feed_pend_q[c] <= 1'b0;
          end
          if (feed_fin_i && fin_ptr_q == 1'(c)) begin
            feed_fin_q[c] <= 1'b1;
            rd_err_q[c]   <= feed_err_i;
          end
          if (cks_dict && cks_ptr_q == 1'(c)) begin
            did_have_q[c] <= 1'b1;
          end
          if (cks_seg && cks_ptr_q == 1'(c)) begin
            cks_have_q[c] <= 1'b1;
          end
          if (enc_fire && enc_ptr_q == 1'(c)) begin
            enc_pend_q[c] <= 1'b0;
          end
          if (pc_fire && pc_ptr_q == 1'(c)) begin
            pc_pend_q[c] <= 1'b0;
          end
          if (ecks_fire && ecks_ptr_q == 1'(c)) begin
            cks_sent_q[c] <= 1'b1;
          end
          if (done_fire && done_ptr_q == 1'(c)) begin
            enc_have_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      old_q        <= 1'b0;
      mlane_ptr_q  <= 1'b0;
      tokbuf_ptr_q <= 1'b0;
      feed_ptr_q   <= 1'b0;
      fin_ptr_q    <= 1'b0;
      cks_ptr_q    <= 1'b0;
      enc_ptr_q    <= 1'b0;
      pc_ptr_q     <= 1'b0;
      ecks_ptr_q   <= 1'b0;
      done_ptr_q   <= 1'b0;
    end else begin
      old_q        <= old_q ^ res_fire;
      mlane_ptr_q  <= mlane_ptr_q ^ mlane_fire;
      tokbuf_ptr_q <= tokbuf_ptr_q ^ tokbuf_fire;
      feed_ptr_q   <= feed_ptr_q ^ feed_fire;
      fin_ptr_q    <= fin_ptr_q ^ (feed_fin_i & ctx_valid_q[fin_ptr_q]);
      cks_ptr_q    <= cks_ptr_q ^ cks_seg;
      enc_ptr_q    <= enc_ptr_q ^ enc_fire;
      pc_ptr_q     <= pc_ptr_q ^ pc_fire;
      ecks_ptr_q   <= ecks_ptr_q ^ ecks_fire;
      done_ptr_q   <= done_ptr_q ^ done_fire;
    end
  end
endmodule : amp_seg_lane
