// amp_seg_feeder: source feeder of one compression lane, up to two segments in two contexts
// (each with the lane's context index for its stop line). Command side, in segment order: the
// prime read (cmd_skip = seg_start - prime_len; a preset dictionary: dict_addr, no skip, no
// gather list) and the segment read (cmd_skip = seg_start, seg_len bytes; none for zero length),
// the next segment's right after the previous one's were taken (the read DMA returns a port's
// commands in order: no read-latency gap). Data side: the oldest segment's returned beats enter
// a two-entry beat FIFO; segment beats go to the checksum engine in the same cycle (request and
// grant), and so do a dictionary's prime beats, as a stream of their own ahead of the segment's
// (its Adler-32 is the zlib DICTID). The FIFO head is cut into PRIME_BYTES pieces (prime) or
// CLANE_BYTES pieces (segment); with PRIME_BYTES = CLANE_BYTES the lane packer (amp_seg_pack)
// joins prime and segment into full lane beats, with 2 * CLANE_BYTES the pieces are the beats.
// A read error beat, or the stop of the oldest segment's job while its beats are due, ends the
// stream early: the read port is aborted, a final empty beat follows what was fed, the engine
// gets an empty last beat for each of its streams not yet ended, and the next segment's commands
// are issued again once the port is idle. fin_err_o / fin_resp_o report a read error with fin_o.
// Handshakes: start valid/ready (ready while a context is free); rd command valid/ready; a return
// beat is taken when the FIFO holds fewer than two beats and, for an engine beat, the engine
// grants; lane beats valid/ready. Latency: a returned beat reaches the lane the cycle after it is
// taken. fin_o pulses in the cycle the oldest segment's final lane beat is taken.
module amp_seg_feeder
  import amp_pkg::*;
#(
  parameter  int unsigned CLANE_BYTES = 8,
  parameter  int unsigned DATA_BYTES  = 32,
  parameter  int unsigned PRIME_BYTES = CLANE_BYTES,
  localparam int unsigned CNT_W       = $clog2(DATA_BYTES + 1),
  localparam int unsigned OCNT_W      = $clog2(PRIME_BYTES + 1),
  localparam int unsigned CTX_N       = 2
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Start of a segment (valid/ready) with the lane's context index, stop per lane context
  input  logic                            start_valid_i,
  output logic                            start_ready_o,
  input  seg_cmd_t                        start_cmd_i,
  input  logic                            start_ctx_i,
  input  logic         [       CTX_N-1:0] stop_i,
  // Read DMA requester port
         amp_rd_if.req                    rd,
  // Byte stream to the match-search lane (PRIME_BYTES wide)
         amp_bs_if.src                    bytes_o,
  // Beat copy to the checksum engine (request/grant)
  output logic                            cks_req_o,
  input  logic                            cks_gnt_i,
  output logic         [DATA_BYTES*8-1:0] cks_data_o,
  output logic         [       CNT_W-1:0] cks_nbytes_o,
  output logic                            cks_last_o,
  // End of the oldest segment's stream (one-cycle pulse) and read error
  output logic                            fin_o,
  output logic                            fin_err_o,
  output logic         [             1:0] fin_resp_o
);
  localparam int unsigned LCLANE = $clog2(CLANE_BYTES);  // log2 of the lane beat in bytes
  localparam int unsigned SUB_BEATS = DATA_BYTES / CLANE_BYTES;
  localparam int unsigned SUB_W = (SUB_BEATS > 1) ? $clog2(SUB_BEATS) : 1;
  localparam int unsigned PAD_BYTES = DATA_BYTES + PRIME_BYTES;
  localparam int unsigned PAD_IDX_W = $clog2(PAD_BYTES * 8);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  // FIFO entry: data, byte count, prime beat, last beat of its read command, end of the stream
  localparam int unsigned ENTRY_W = DATA_BYTES * 8 + CNT_W + 3;
  localparam bit WIDE_PRIME = (PRIME_BYTES != CLANE_BYTES);

  if (PRIME_BYTES != CLANE_BYTES && PRIME_BYTES != 2 * CLANE_BYTES) begin : g_bad_prime_bytes
    $error("amp_seg_feeder: PRIME_BYTES must be CLANE_BYTES or 2 * CLANE_BYTES");
  end
  if ((DATA_BYTES % PRIME_BYTES) != 0) begin : g_bad_data_bytes
    $error("amp_seg_feeder: DATA_BYTES must be a multiple of PRIME_BYTES");
  end

  typedef enum logic [1:0] {
    DAT_IDLE  = 2'd0,  // no segment on the data side
    DAT_TAKE  = 2'd1,  // taking the oldest segment's returned beats until its stream's end
    DAT_END   = 2'd2,  // early end or zero length: final empty beat, checksum last beat
    DAT_DRAIN = 2'd3   // final beat in the FIFO; waiting for the lane to take it
  } dat_state_e;

  // Contexts
  logic       [        CTX_N-1:0] ctx_valid_q;
  seg_cmd_t   [        CTX_N-1:0] cmd_q;
  logic       [        CTX_N-1:0] lctx_q;  // the lane's context index (stop line)
  logic       [        CTX_N-1:0] pdone_q;  // prime read taken (or none)
  logic       [        CTX_N-1:0] sdone_q;  // segment read taken (or none)
  logic       [        CTX_N-1:0] cfin_q;  // command side is over for the context
  logic                           alloc;
  logic                           start;
  // Command side
  logic                           cp_q;  // context whose commands go out next
  logic                           cblock_q;  // an abort is draining: wait for rd.idle
  logic                           cmd_prime;  // the presented command is a prime read
  logic                           cmd_fire;
  logic                           cadv;  // the context's commands are all taken
  // Data side
  dat_state_e                     state_q;
  dat_state_e                     state_d;
  logic                           dp_q;  // oldest context: its beats are returned
  seg_cmd_t                       dcmd;
  logic                           dstart;
  logic                           err_q;
  logic       [              1:0] resp_q;
  logic                           in_seg_q;  // returned beats belong to the segment read
  logic                           cks_end_q;  // the engine's segment stream has ended
  logic                           dcks_end_q;  // its dictionary stream has ended (or has none)
  logic                           no_seg;  // the oldest segment has no own bytes
  logic                           dict_beat;  // a returned beat belongs to the dictionary stream
  logic                           end_dict;  // DAT_END's empty last beat ends the dictionary's
  logic                           fin_pushed_q;  // the stream's final beat is in the FIFO
  logic                           fin_taken_q;  // the lane has taken the stream's final beat
  logic                           abort;
  // Beat FIFO
  logic                           push;
  logic                           push_ready;
  logic       [      ENTRY_W-1:0] push_entry;
  logic                           pop;
  logic                           head_valid;
  logic       [      ENTRY_W-1:0] head_entry;
  logic       [ FIFO_LEVEL_W-1:0] level;
  logic                           has_space;
  logic       [ DATA_BYTES*8-1:0] head_data;
  logic       [        CNT_W-1:0] head_nbytes;
  logic                           head_prime;
  logic                           head_cmd_last;
  logic                           head_final;
  // Width conversion
  logic       [        SUB_W-1:0] sub_q;  // piece start in CLANE_BYTES units
  logic       [        CNT_W-1:0] sub_offset;
  logic       [        CNT_W-1:0] sub_remaining;
  logic       [        CNT_W-1:0] piece_bytes;
  logic       [        SUB_W-1:0] sub_step;
  logic                           sub_end;
  logic       [  PAD_BYTES*8-1:0] head_pad;
  logic       [    PAD_IDX_W-1:0] piece_bit;
  logic       [PRIME_BYTES*8-1:0] piece_data;
  logic       [       OCNT_W-1:0] piece_nbytes;
  logic                           piece_ready;
  logic                           piece_fire;
  // Returned beats
  logic                           taking;  // a return beat may be taken this cycle
  logic                           take;
  logic                           rsp_err_beat;
  logic                           rsp_final;  // the stream's final returned beat
  logic                           final_to_end;  // after it, DAT_END ends the engine's streams
  logic                           early_end;  // stop while the segment's beats are due
  logic                           end_push;  // DAT_END pushes the final empty beat
  logic                           end_cks;  // DAT_END gives the engine its empty last beat
  logic                           beat_cks;  // a returned beat goes to the engine
  logic                           unused_push_ready;

  assign unused_push_ready = push_ready;
  // Command fields the feeder does not use (format, level, flags, job length, destination).
  logic unused_cmd;
  assign unused_cmd = ^{dcmd.fmt, dcmd.level, dcmd.huff, dcmd.first_seg, dcmd.last_seg,
                        dcmd.job_len, dcmd.dst_addr, dcmd.dst_cap, dcmd.src_addr,
                        dcmd.gather, dcmd.gather_cnt, dcmd.tag, dcmd.seg_start,
                        dcmd.dict_addr, dcmd.dict_id, cmd_q[cp_q].dict_id,
                        cmd_q[cp_q].fmt, cmd_q[cp_q].level, cmd_q[cp_q].huff,
                        cmd_q[cp_q].first_seg, cmd_q[cp_q].last_seg, cmd_q[cp_q].job_len,
                        cmd_q[cp_q].dst_addr, cmd_q[cp_q].dst_cap,
                        cmd_q[cp_q].src_addr[ADDR_W-1:AXI_ADDR_W]};

  // -------------------------------------------------------------------------------------------
  // Contexts: filled alternately, freed oldest first at the end of the stream
  // -------------------------------------------------------------------------------------------
  assign alloc = ctx_valid_q[dp_q] ? ~dp_q : dp_q;
  assign start_ready_o = ~ctx_valid_q[alloc];
  assign start = start_valid_i & start_ready_o;

  always_ff @(posedge clk_i) begin
    if (start) begin
      cmd_q[alloc]  <= start_cmd_i;
      lctx_q[alloc] <= start_ctx_i;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Command side: prime read, then segment read, context by context. After an abort the port
  // takes no command until it is idle; the oldest segment's reads are then over, and the next
  // segment's (dropped by the abort) are issued again. A preset dictionary is read as a plain
  // buffer at dict_addr; the source prime and the segment read follow the source's gather list.
  // -------------------------------------------------------------------------------------------
  logic cmd_dict;

  assign cmd_prime = ~pdone_q[cp_q];
  assign cmd_dict = cmd_prime & cmd_q[cp_q].dict;
  assign rd.cmd_valid = ctx_valid_q[cp_q] & ~(pdone_q[cp_q] & sdone_q[cp_q]) & ~cblock_q & ~abort;
  assign cmd_fire = rd.cmd_valid & rd.cmd_ready;
  assign cadv = ctx_valid_q[cp_q] & pdone_q[cp_q] & sdone_q[cp_q] & ~cfin_q[cp_q];
  assign rd.cmd_addr = cmd_dict ? cmd_q[cp_q].dict_addr : cmd_q[cp_q].src_addr[AXI_ADDR_W-1:0];
  assign rd.cmd_len = cmd_prime ? cmd_q[cp_q].prime_len : cmd_q[cp_q].seg_len;
  always_comb begin
    if (cmd_dict) begin
      rd.cmd_skip = '0;
    end else if (cmd_prime) begin
      rd.cmd_skip = cmd_q[cp_q].seg_start - cmd_q[cp_q].prime_len;
    end else begin
      rd.cmd_skip = cmd_q[cp_q].seg_start;
    end
  end
  assign rd.cmd_tag = cmd_q[cp_q].tag;
  assign rd.cmd_gather = cmd_q[cp_q].gather & ~cmd_dict;
  assign rd.cmd_gather_cnt = cmd_dict ? '0 : cmd_q[cp_q].gather_cnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      pdone_q     <= '0;
      sdone_q     <= '0;
      cfin_q      <= '0;
      cp_q        <= 1'b0;
      cblock_q    <= 1'b0;
    end else begin
      if (abort) begin
        cblock_q <= 1'b1;
      end else if (rd.idle) begin
        cblock_q <= 1'b0;
      end
      if (abort) begin
        // The oldest segment's reads are over; the other context's reads start again.
        cp_q <= ~dp_q;
      end else if (cadv) begin
        cp_q <= ~cp_q;
      end
      for (int unsigned c = 0; c < CTX_N; c++) begin
        if (start && alloc == 1'(c)) begin
          ctx_valid_q[c] <= 1'b1;
          pdone_q[c]     <= (start_cmd_i.prime_len == '0);
          sdone_q[c]     <= (start_cmd_i.seg_len == '0);
          cfin_q[c]      <= 1'b0;
        end else begin
          if (fin_o && dp_q == 1'(c)) begin
            ctx_valid_q[c] <= 1'b0;
          end
          if (abort && dp_q == 1'(c)) begin
            pdone_q[c] <= 1'b1;
            sdone_q[c] <= 1'b1;
            cfin_q[c]  <= 1'b1;
          end else if (abort) begin
            pdone_q[c] <= (cmd_q[c].prime_len == '0);
            sdone_q[c] <= (cmd_q[c].seg_len == '0);
            cfin_q[c]  <= 1'b0;
          end else begin
            if (cmd_fire && cp_q == 1'(c)) begin
              if (cmd_prime) begin
                pdone_q[c] <= 1'b1;
              end else begin
                sdone_q[c] <= 1'b1;
              end
            end
            if (cadv && cp_q == 1'(c)) begin
              cfin_q[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Data side (the oldest context)
  // -------------------------------------------------------------------------------------------
  assign dcmd = cmd_q[dp_q];
  // Only a zero-byte job with a preset dictionary has a segment of no own bytes with a prime:
  // its stream ends with the prime's last beat.
  assign no_seg = (dcmd.seg_len == '0);
  assign dstart = (state_q == DAT_IDLE) & ctx_valid_q[dp_q];
  assign early_end = stop_i[lctx_q[dp_q]] & (state_q == DAT_TAKE);
  assign abort = early_end | (take & rsp_err_beat);
  assign rd.abort = abort;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DAT_IDLE: begin
        if (ctx_valid_q[dp_q]) begin
          state_d = (no_seg && dcmd.prime_len == '0) ? DAT_END : DAT_TAKE;
        end
      end
      DAT_TAKE: begin
        if (early_end) begin
          state_d = DAT_END;
        end else if (take && (rsp_err_beat || rsp_final)) begin
          state_d = final_to_end ? DAT_END : DAT_DRAIN;
        end
      end
      // The final beat passes the fall-through FIFO and the packer in one cycle, so the lane
      // may take it while the checksum engine's last beat still waits here.
      DAT_END: begin
        if ((fin_pushed_q || end_push) && (cks_end_q || (end_cks && !end_dict))) begin
          state_d = (fin_taken_q || fin_o) ? DAT_IDLE : DAT_DRAIN;
        end
      end
      DAT_DRAIN: begin
        if (fin_o) begin
          state_d = DAT_IDLE;
        end
      end
      default: begin
        state_d = DAT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= DAT_IDLE;
      dp_q         <= 1'b0;
      err_q        <= 1'b0;
      resp_q       <= AXI_RESP_OKAY;
      in_seg_q     <= 1'b0;
      cks_end_q    <= 1'b0;
      dcks_end_q   <= 1'b0;
      fin_pushed_q <= 1'b0;
      fin_taken_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      dp_q    <= dp_q ^ fin_o;
      if (dstart) begin
        err_q        <= 1'b0;
        resp_q       <= AXI_RESP_OKAY;
        in_seg_q     <= (dcmd.prime_len == '0);
        cks_end_q    <= 1'b0;
        dcks_end_q   <= ~dcmd.dict;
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
        // The engine's last beat of a stream: the dictionary's first, then the segment's.
        if ((take && beat_cks && dict_beat && (rd.rsp_last || rsp_err_beat)) ||
            (end_cks && end_dict)) begin
          dcks_end_q <= 1'b1;
        end
        if ((take && beat_cks && !dict_beat && (rd.rsp_last || rsp_err_beat)) ||
            (end_cks && !end_dict)) begin
          cks_end_q <= 1'b1;
        end
        if ((take && (rsp_err_beat || rsp_final)) || end_push) begin
          fin_pushed_q <= 1'b1;
        end
        if (fin_o) begin
          fin_taken_q <= 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Returned beats into the FIFO and the checksum engine
  // -------------------------------------------------------------------------------------------
  // The FIFO level is registered, so the DMA's ready does not depend on the lane's ready.
  assign has_space = (level < FIFO_LEVEL_W'(FIFO_DEPTH));
  assign taking = (state_q == DAT_TAKE) & ~early_end & has_space;
  assign rsp_err_beat = rd.rsp_err;
  assign rsp_final = rd.rsp_last & (in_seg_q | no_seg);
  // Segment beats, a dictionary's prime beats and an error beat (which ends the stream it falls
  // in) go to the engine. A source prime's beats do not.
  assign dict_beat = dcmd.dict & ~in_seg_q;
  assign beat_cks = (in_seg_q | dict_beat | rsp_err_beat) & ~cks_end_q;
  // The segment's engine stream is still open after the final beat (an error beat, or the
  // dictionary's last beat of a segment with no own bytes): DAT_END gives its empty last beat.
  assign final_to_end = rsp_err_beat | dict_beat;
  assign take = taking & rd.rsp_valid & (~beat_cks | cks_gnt_i);
  assign rd.rsp_ready = taking & (~beat_cks | cks_gnt_i);

  // DAT_END: one empty final beat for the lane, and one empty last beat for each engine stream
  // that had not ended (the dictionary's first; the engine never grants a lane twice in a row).
  assign end_push = (state_q == DAT_END) & ~fin_pushed_q & has_space;
  assign end_cks = (state_q == DAT_END) & ~cks_end_q & cks_gnt_i;
  assign end_dict = ~dcks_end_q;

  always_comb begin
    cks_req_o    = 1'b0;
    cks_nbytes_o = '0;
    cks_last_o   = 1'b1;
    if (state_q == DAT_END) begin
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
      push_entry = {rd.rsp_data, CNT_W'(0), 1'b0, 1'b1, 1'b1};
    end else begin
      push_entry = {rd.rsp_data, rd.rsp_nbytes, ~in_seg_q, rd.rsp_last, rsp_final};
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

  assign {head_data, head_nbytes, head_prime, head_cmd_last, head_final} = head_entry;

  // -------------------------------------------------------------------------------------------
  // Width conversion: the FIFO head in pieces (PRIME_BYTES for a wide prime beat, else
  // CLANE_BYTES), a mux of SUB_BEATS aligned positions
  // -------------------------------------------------------------------------------------------
  assign piece_bytes = (WIDE_PRIME && head_prime) ? CNT_W'(PRIME_BYTES) : CNT_W'(CLANE_BYTES);
  assign sub_step = (WIDE_PRIME && head_prime) ? SUB_W'(PRIME_BYTES / CLANE_BYTES) : SUB_W'(1);
  assign sub_offset = CNT_W'(sub_q) << LCLANE;
  assign sub_remaining = head_nbytes - sub_offset;
  // The last piece of a beat: the last position, or, on a command's last beat, the piece that
  // reaches nbytes.
  assign sub_end = head_cmd_last ? (sub_remaining <= piece_bytes)
                                 : (sub_offset + piece_bytes == CNT_W'(DATA_BYTES));
  assign head_pad = {(PRIME_BYTES * 8)'(0), head_data};
  assign piece_bit = PAD_IDX_W'(sub_q) << (LCLANE + 3);
  assign piece_data = head_pad[piece_bit+:PRIME_BYTES*8];
  assign piece_nbytes = (sub_remaining >= piece_bytes) ? OCNT_W'(piece_bytes)
                                                       : OCNT_W'(sub_remaining);
  assign piece_fire = head_valid & piece_ready;
  assign pop = piece_fire & sub_end;

  if (!WIDE_PRIME) begin : g_pack
    amp_seg_pack #(
      .W(CLANE_BYTES)
    ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (head_valid),
      .in_ready_o  (piece_ready),
      .in_data_i   (piece_data),
      .in_nbytes_i (piece_nbytes),
      .in_final_i  (head_final & sub_end),
      .out_valid_o (bytes_o.valid),
      .out_ready_i (bytes_o.ready),
      .out_data_o  (bytes_o.data),
      .out_nbytes_o(bytes_o.nbytes),
      .out_last_o  (bytes_o.last)
    );
  end else begin : g_direct
    // The prime and the segment are separate read commands, each realigned to byte 0, so every
    // piece is one lane beat; a segment beat carries its bytes in the low CLANE_BYTES.
    assign piece_ready    = bytes_o.ready;
    assign bytes_o.valid  = head_valid;
    assign bytes_o.data   = piece_data;
    assign bytes_o.nbytes = piece_nbytes;
    assign bytes_o.last   = head_final & sub_end;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sub_q <= '0;
    end else if (pop) begin
      sub_q <= '0;
    end else if (piece_fire) begin
      sub_q <= sub_q + sub_step;
    end
  end

  assign fin_o      = bytes_o.valid & bytes_o.ready & bytes_o.last;
  assign fin_err_o  = err_q;
  assign fin_resp_o = resp_q;
endmodule : amp_seg_feeder
