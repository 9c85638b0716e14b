// amp_seg_feeder: source feeder of one compression lane. On start it waits until its read port
// is idle, then issues the prime read (cmd_skip = seg_start - prime_len, prime_len bytes; none
// without a prime) and the segment read (cmd_skip = seg_start, seg_len bytes) back to back; a
// zero-length segment issues none. Returned beats enter a two-entry beat FIFO; segment beats are
// also handed to the checksum engine in the same cycle (request/grant), prime beats are not. The
// FIFO head is cut into CLANE_BYTES pieces and the lane packer (amp_seg_pack) joins the prime and
// the segment into one stream of full lane beats, the last partial. A read error beat, or stop_i
// (the job was stopped), ends the stream early: the read port is aborted (queued commands are
// dropped, outstanding bursts drain in the read DMA), a final empty beat follows what was fed,
// and the checksum engine gets an empty last beat if the segment's beats had not ended.
// fin_err_o / fin_resp_o report a read error with fin_o.
// Handshakes: start valid/ready (ready while idle); rd command valid/ready; rd return taken when
// the FIFO holds fewer than two beats and, for a segment beat, the checksum engine grants; lane
// beats valid/ready.
// Latency: a returned beat reaches the lane the cycle after it is taken; one lane beat per cycle
// (one more cycle at a stream end whose residue and last piece exceed a beat). fin_o pulses in
// the cycle the final lane beat is taken.
module amp_seg_feeder
  import amp_pkg::*;
#(
  parameter  int unsigned CLANE_BYTES = 8,
  parameter  int unsigned DATA_BYTES  = 32,
  localparam int unsigned CNT_W       = $clog2(DATA_BYTES + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Start of a segment (valid/ready) and stop of its job
  input  logic                            start_valid_i,
  output logic                            start_ready_o,
  input  seg_cmd_t                        start_cmd_i,
  input  logic                            stop_i,
  // Read DMA requester port
         amp_rd_if.req                    rd,
  // Byte stream to the match-search lane
         amp_bs_if.src                    bytes_o,
  // Beat copy to the checksum engine (request/grant)
  output logic                            cks_req_o,
  input  logic                            cks_gnt_i,
  output logic         [DATA_BYTES*8-1:0] cks_data_o,
  output logic         [       CNT_W-1:0] cks_nbytes_o,
  output logic                            cks_last_o,
  // End of the stream (one-cycle pulse) and read error
  output logic                            fin_o,
  output logic                            fin_err_o,
  output logic         [             1:0] fin_resp_o
);
  localparam int unsigned SUB_BEATS = DATA_BYTES / CLANE_BYTES;
  localparam int unsigned SUB_W = (SUB_BEATS > 1) ? $clog2(SUB_BEATS) : 1;
  localparam int unsigned LCNT_W = $clog2(CLANE_BYTES + 1);
  localparam int unsigned LCLANE = $clog2(CLANE_BYTES);  // log2 of the lane beat in bytes
  localparam int unsigned LCLANE_BITS = LCLANE + 3;  // log2 of the lane beat in bits
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  // FIFO entry: data, byte count, last beat of its read command, end of the lane stream
  localparam int unsigned ENTRY_W = DATA_BYTES * 8 + CNT_W + 2;

  typedef enum logic [2:0] {
    FEED_IDLE  = 3'd0,  // no segment
    FEED_WAIT  = 3'd1,  // waiting for the read port to be idle
    FEED_PCMD  = 3'd2,  // prime read command presented
    FEED_SCMD  = 3'd3,  // segment read command presented (prime beats may arrive)
    FEED_DATA  = 3'd4,  // taking returned beats until the stream's end
    FEED_END   = 3'd5,  // early end or zero length: final empty beat, checksum last beat
    FEED_DRAIN = 3'd6   // final beat in the FIFO; waiting for the lane to take it
  } feed_state_e;

  feed_state_e                    state_q;
  feed_state_e                    state_d;
  seg_cmd_t                       cmd_q;
  logic                           err_q;
  logic        [             1:0] resp_q;
  logic                           in_seg_q;  // returned beats belong to the segment read
  logic                           cks_end_q;  // the checksum engine has had its last beat
  logic                           fin_pushed_q;  // the stream's final beat is in the FIFO
  logic                           fin_taken_q;  // the lane has taken the stream's final beat
  // Beat FIFO
  logic                           push;
  logic                           push_ready;
  logic        [     ENTRY_W-1:0] push_entry;
  logic                           pop;
  logic                           head_valid;
  logic        [     ENTRY_W-1:0] head_entry;
  logic        [FIFO_LEVEL_W-1:0] level;
  logic                           has_space;
  logic        [DATA_BYTES*8-1:0] head_data;
  logic        [       CNT_W-1:0] head_nbytes;
  logic                           head_cmd_last;
  logic                           head_final;
  // Width conversion
  logic        [       SUB_W-1:0] sub_q;
  logic        [       CNT_W-1:0] sub_offset;
  logic        [       CNT_W-1:0] sub_remaining;
  logic                           sub_end;
  logic                           piece_ready;
  logic                           piece_fire;
  // Returned beats
  logic                           taking;  // a return beat may be taken this cycle
  logic                           take;
  logic                           rsp_err_beat;
  logic                           rsp_seg_last;
  logic                           early_end;  // stop while reading
  logic                           end_push;  // FEED_END pushes the final empty beat
  logic                           end_cks;  // FEED_END gives the engine its empty last beat
  logic                           beat_cks;  // a returned beat goes to the engine
  logic                           unused_push_ready;

  assign unused_push_ready = push_ready;
  // Command fields the feeder does not use (format, level, flags, job length, destination).
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.fmt, cmd_q.level, cmd_q.huff, cmd_q.first_seg, cmd_q.last_seg,
                        cmd_q.job_len, cmd_q.dst_addr, cmd_q.dst_cap, cmd_q.src_addr[ADDR_W-1:AXI_ADDR_W]};

  // -------------------------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------------------------
  assign start_ready_o = (state_q == FEED_IDLE);
  assign early_end = stop_i & ((state_q == FEED_PCMD) | (state_q == FEED_SCMD) |
      (state_q == FEED_DATA));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FEED_IDLE: begin
        if (start_valid_i) begin
          state_d = FEED_WAIT;
        end
      end
      FEED_WAIT: begin
        if (rd.idle) begin
          if (cmd_q.prime_len != '0) begin
            state_d = FEED_PCMD;
          end else if (cmd_q.seg_len != '0) begin
            state_d = FEED_SCMD;
          end else begin
            state_d = FEED_END;
          end
        end
      end
      FEED_PCMD: begin
        if (early_end) begin
          state_d = FEED_END;
        end else if (rd.cmd_ready) begin
          state_d = (cmd_q.seg_len != '0) ? FEED_SCMD : FEED_DATA;
        end
      end
      FEED_SCMD: begin
        if (early_end) begin
          state_d = FEED_END;
        end else if (take && rsp_err_beat) begin
          state_d = FEED_END;
        end else if (rd.cmd_ready) begin
          state_d = FEED_DATA;
        end
      end
      FEED_DATA: begin
        if (early_end) begin
          state_d = FEED_END;
        end else if (take && (rsp_err_beat || rsp_seg_last)) begin
          state_d = rsp_err_beat ? FEED_END : FEED_DRAIN;
        end
      end
      // The final beat passes the fall-through FIFO and the packer in one cycle, so the lane
      // may take it while the checksum engine's last beat still waits here.
      FEED_END: begin
        if ((fin_pushed_q || end_push) && (cks_end_q || end_cks)) begin
          state_d = (fin_taken_q || fin_o) ? FEED_IDLE : FEED_DRAIN;
        end
      end
      FEED_DRAIN: begin
        if (fin_o) begin
          state_d = FEED_IDLE;
        end
      end
      default: begin
        state_d = FEED_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= FEED_IDLE;
      err_q        <= 1'b0;
      resp_q       <= AXI_RESP_OKAY;
      in_seg_q     <= 1'b0;
      cks_end_q    <= 1'b0;
      fin_pushed_q <= 1'b0;
      fin_taken_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_valid_i && start_ready_o) begin
        err_q        <= 1'b0;
        resp_q       <= AXI_RESP_OKAY;
        in_seg_q     <= (start_cmd_i.prime_len == '0);
        cks_end_q    <= 1'b0;
        fin_pushed_q <= 1'b0;
        fin_taken_q  <= 1'b0;
      end else begin
        if (take && rsp_err_beat) begin
          err_q  <= 1'b1;
          resp_q <= rd.rsp_resp;
        end
        // The prime read's last beat: later beats belong to the segment.
        if (take && rd.rsp_last && !rsp_err_beat) begin
          in_seg_q <= 1'b1;
        end
        if ((take && beat_cks && (rd.rsp_last || rsp_err_beat)) || end_cks) begin
          cks_end_q <= 1'b1;
        end
        if ((take && (rsp_err_beat || rsp_seg_last)) || end_push) begin
          fin_pushed_q <= 1'b1;
        end
        if (fin_o) begin
          fin_taken_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i && start_ready_o) begin
      cmd_q <= start_cmd_i;
    end
  end

  // Read commands: prime, then segment; the command fields are registered.
  assign rd.cmd_valid = ((state_q == FEED_PCMD) | (state_q == FEED_SCMD)) & ~early_end;
  assign rd.cmd_addr = cmd_q.src_addr[AXI_ADDR_W-1:0];
  assign rd.cmd_len = (state_q == FEED_PCMD) ? cmd_q.prime_len : cmd_q.seg_len;
  assign rd.cmd_skip = (state_q == FEED_PCMD) ? cmd_q.seg_start - cmd_q.prime_len : cmd_q.seg_start;
  assign rd.cmd_tag = cmd_q.tag;
  assign rd.cmd_gather = cmd_q.gather;
  assign rd.cmd_gather_cnt = cmd_q.gather_cnt;
  // Abort on a stop while reading, and with a read error beat (the other command may be queued).
  assign rd.abort = early_end | (take & rsp_err_beat);

  // -------------------------------------------------------------------------------------------
  // Returned beats into the FIFO and the checksum engine
  // -------------------------------------------------------------------------------------------
  // The FIFO level is registered, so the DMA's ready does not depend on the lane's ready.
  assign has_space = (level < FIFO_LEVEL_W'(FIFO_DEPTH));
  assign taking = ((state_q == FEED_SCMD) | (state_q == FEED_DATA)) & ~early_end & has_space;
  assign rsp_err_beat = rd.rsp_err;
  assign rsp_seg_last = rd.rsp_last & in_seg_q;
  // Segment beats (and an error beat, which ends the engine's stream) go to the engine.
  assign beat_cks = (in_seg_q | rsp_err_beat) & ~cks_end_q;
  assign take = taking & rd.rsp_valid & (~beat_cks | cks_gnt_i);
  assign rd.rsp_ready = taking & (~beat_cks | cks_gnt_i);

  // FEED_END: one empty final beat for the lane, and one empty last beat for the engine when
  // its stream had not ended.
  assign end_push = (state_q == FEED_END) & ~fin_pushed_q & has_space;
  assign end_cks = (state_q == FEED_END) & ~cks_end_q & cks_gnt_i;

  always_comb begin
    cks_req_o    = 1'b0;
    cks_nbytes_o = '0;
    cks_last_o   = 1'b1;
    if (state_q == FEED_END) begin
      cks_req_o = ~cks_end_q;
    end else if (taking && rd.rsp_valid && beat_cks) begin
      cks_req_o    = 1'b1;
      cks_nbytes_o = rsp_err_beat ? '0 : rd.rsp_nbytes;
      cks_last_o   = rd.rsp_last | rsp_err_beat;
    end
  end
  assign cks_data_o = rd.rsp_data;

  assign push = (take | end_push);
  always_comb begin
    if (end_push || (take && rsp_err_beat)) begin
      push_entry = {rd.rsp_data, CNT_W'(0), 1'b1, 1'b1};
    end else begin
      push_entry = {rd.rsp_data, rd.rsp_nbytes, rd.rsp_last, rsp_seg_last};
    end
  end

  amp_fifo_sync #(
    .WIDTH(ENTRY_W),
    .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push),
    .push_ready_o(push_ready),
    .push_data_i (push_entry),
    .pop_valid_o (head_valid),
    .pop_ready_i (pop),
    .pop_data_o  (head_entry),
    .level_o     (level)
  );

  assign {head_data, head_nbytes, head_cmd_last, head_final} = head_entry;

  // -------------------------------------------------------------------------------------------
  // Width conversion: the FIFO head in CLANE_BYTES pieces, then the lane packer
  // -------------------------------------------------------------------------------------------
  assign sub_offset = CNT_W'(sub_q) << LCLANE;
  assign sub_remaining = head_nbytes - sub_offset;
  // The last piece of a beat: the last slot, or, on a command's last beat, the piece that
  // reaches nbytes.
  assign sub_end = head_cmd_last ? (sub_remaining <= CNT_W'(CLANE_BYTES))
                                 : (sub_q == SUB_W'(SUB_BEATS - 1));
  assign piece_fire = head_valid & piece_ready;
  assign pop = piece_fire & sub_end;

  amp_seg_pack #(
    .W(CLANE_BYTES)
  ) u_pack (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(head_valid),
    .in_ready_o(piece_ready),
    .in_data_i(head_data[{sub_q, LCLANE_BITS'(0)}+:CLANE_BYTES*8]),
    .in_nbytes_i ((sub_remaining >= CNT_W'(CLANE_BYTES)) ? LCNT_W'(CLANE_BYTES)
                                                         : LCNT_W'(sub_remaining)),
    .in_final_i(head_final & sub_end),
    .out_valid_o(bytes_o.valid),
    .out_ready_i(bytes_o.ready),
    .out_data_o(bytes_o.data),
    .out_nbytes_o(bytes_o.nbytes),
    .out_last_o(bytes_o.last)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sub_q <= '0;
    end else if (pop) begin
      sub_q <= '0;
    end else if (piece_fire) begin
      sub_q <= sub_q + 1'b1;
    end
  end

  assign fin_o      = bytes_o.valid & bytes_o.ready & bytes_o.last;
  assign fin_err_o  = err_q;
  assign fin_resp_o = resp_q;
endmodule : amp_seg_feeder
