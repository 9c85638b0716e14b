// amp_seg_feeder: source feeder of one compression lane, up to two segments in two contexts.
// Command side, in segment order: a segment's reads are the parts P1, P2 (prime; a preset
// dictionary at dict_addr is P1 alone) and S1, S2 (its own bytes), split at the job's prime
// forwarding length F without changing any beat (segment unit page, "Prime forwarding"); the
// next segment's commands follow as soon as the previous ones were taken. A reader (not the
// last segment, F > 0) holds S2 until its boundary is decided and skips it when forwarded. Data
// side: the oldest segment's beats (from the read DMA, a forwarded S2 from amp_seg_pbuf_rd)
// enter a two-entry beat FIFO; segment beats and a dictionary's prime beats go to the checksum
// engine in the same cycle (request/grant). A writer (segment k + 1, F > 0) opens its boundary
// before its data side starts and, on a hit, writes its P2 beats into the prime buffer. The FIFO
// head is cut into PRIME_BYTES (prime) or CLANE_BYTES (segment) pieces; with PRIME_BYTES =
// CLANE_BYTES the packer (amp_seg_pack) joins them into full lane beats. A read error beat, or
// the stop of the oldest segment's job while its beats are due, ends the stream early: the port
// is aborted, a final empty beat follows, the engine gets an empty last beat per open stream,
// and the next segment's commands are issued again once the port is idle.
// Handshakes: start valid/ready; rd command valid/ready; a beat is taken when the FIFO holds
// fewer than two and, for an engine beat, the engine grants; lane beats valid/ready; the open
// waits for open_ack_i. Latency: a beat reaches the lane the cycle after it is taken; fin_o
// pulses in the cycle the final lane beat is taken.
module amp_seg_feeder
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter  int unsigned CLANE_BYTES = 8,
  parameter  int unsigned DATA_BYTES  = 32,
  parameter  int unsigned PRIME_BYTES = CLANE_BYTES,
  parameter  int unsigned JOB_SLOTS   = 8,
  parameter  int unsigned ENT_N       = 4,
  parameter  int unsigned PB_WORDS    = 256,
  localparam int unsigned CNT_W       = $clog2(DATA_BYTES + 1),
  localparam int unsigned OCNT_W      = $clog2(PRIME_BYTES + 1),
  localparam int unsigned CTX_N       = 2,
  localparam int unsigned SLOT_W      = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned ENT_W       = (ENT_N > 1) ? $clog2(ENT_N) : 1,
  localparam int unsigned PB_WADDR_W  = $clog2(PB_WORDS),
  localparam int unsigned PB_WCNT_W   = $clog2(PB_WORDS + 1)
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  // Start of a segment (valid/ready) with the lane's context index, stop per lane context
  input  logic                                           start_valid_i,
  output logic                                           start_ready_o,
  input  seg_cmd_t                                       start_cmd_i,
  input  logic                                           start_ctx_i,
  input  logic         [      SLOT_W-1:0]                start_slot_i,
  input  logic         [   SEG_IDX_W-1:0]                start_seg_i,
  input  logic         [  PFWD_LEN_W-1:0]                start_fwd_i,
  input  logic         [       CTX_N-1:0]                stop_i,
  // Read DMA requester port
         amp_rd_if.req                                   rd,
  // Byte stream to the match-search lane (PRIME_BYTES wide)
         amp_bs_if.src                                   bytes_o,
  // Beat copy to the checksum engine (request/grant)
  output logic                                           cks_req_o,
  input  logic                                           cks_gnt_i,
  output logic         [DATA_BYTES*8-1:0]                cks_data_o,
  output logic         [       CNT_W-1:0]                cks_nbytes_o,
  output logic                                           cks_last_o,
  // End of the oldest segment's stream (one-cycle pulse) and read error
  output logic                                           fin_o,
  output logic                                           fin_err_o,
  output logic         [             1:0]                fin_resp_o,
  // Prime buffer: reader rows and their decisions
  output logic         [       CTX_N-1:0]                row_open_o,
  output logic         [       CTX_N-1:0][   SLOT_W-1:0] row_slot_o,
  output logic         [       CTX_N-1:0][SEG_IDX_W-1:0] row_seg_o,
  input  logic         [       CTX_N-1:0]                row_fwd_i,
  input  logic         [       ENT_W-1:0]                row_ent_i,
  // Prime buffer: the writer's open, P2 beats and end
  output logic                                           open_req_o,
  output logic         [      SLOT_W-1:0]                open_slot_o,
  output logic         [   SEG_IDX_W-1:0]                open_seg_o,
  input  logic                                           open_ack_i,
  input  logic                                           open_hit_i,
  output logic                                           pw_valid_o,
  output logic         [DATA_BYTES*8-1:0]                pw_data_o,
  output logic                                           pw_end_o,
  output logic                                           pw_end_err_o,
  output logic         [             1:0]                pw_end_resp_o,
  // Prime buffer: the reader's word reads and end
  output logic                                           pr_req_o,
  output logic         [       ENT_W-1:0]                pr_ent_o,
  output logic         [  PB_WADDR_W-1:0]                pr_addr_o,
  input  logic                                           pr_gnt_i,
  input  logic         [DATA_BYTES*8-1:0]                pr_data_i,
  input  logic         [   PB_WCNT_W-1:0]                pr_wcnt_i,
  input  logic                                           pr_wend_err_i,
  input  logic         [             1:0]                pr_wresp_i,
  output logic                                           pr_end_o,
  output logic         [       ENT_W-1:0]                pr_end_ent_o
);
  localparam int unsigned LCLANE = $clog2(CLANE_BYTES);  // log2 of the lane beat in bytes
  localparam int unsigned LD = $clog2(DATA_BYTES);  // log2 of the read beat in bytes
  localparam int unsigned SUB_BEATS = DATA_BYTES / CLANE_BYTES;
  localparam int unsigned SUB_W = (SUB_BEATS > 1) ? $clog2(SUB_BEATS) : 1;
  localparam int unsigned PAD_BYTES = DATA_BYTES + PRIME_BYTES;
  localparam int unsigned PAD_IDX_W = $clog2(PAD_BYTES * 8);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  // FIFO entry: data, byte count, prime beat, last beat of its read command, end of the stream
  localparam int unsigned ENTRY_W = DATA_BYTES * 8 + CNT_W + 3;
  localparam bit WIDE_PRIME = (PRIME_BYTES != CLANE_BYTES);
  // Parts of a segment's reads, in order
  localparam logic [1:0] PART_P1 = 2'd0;  // prime (older part), or the whole prime
  localparam logic [1:0] PART_P2 = 2'd1;  // a writer's forwarded range
  localparam logic [1:0] PART_S1 = 2'd2;  // the segment's own bytes (all but a reader's tail)
  localparam logic [1:0] PART_S2 = 2'd3;  // a reader's tail

  if (PRIME_BYTES != CLANE_BYTES && PRIME_BYTES != 2 * CLANE_BYTES) begin : g_bad_prime_bytes
    $error("amp_seg_feeder: PRIME_BYTES must be CLANE_BYTES or 2 * CLANE_BYTES");
  end
  if ((DATA_BYTES % PRIME_BYTES) != 0) begin : g_bad_data_bytes
    $error("amp_seg_feeder: DATA_BYTES must be a multiple of PRIME_BYTES");
  end
  if (PB_WORDS * DATA_BYTES > PFWD_MAX_BYTES) begin : g_bad_pb_words
    $error("amp_seg_feeder: PB_WORDS * DATA_BYTES must not exceed PFWD_MAX_BYTES");
  end

  typedef enum logic [1:0] {
    DAT_IDLE  = 2'd0,  // no segment on the data side (a writer waits for its open here)
    DAT_TAKE  = 2'd1,  // taking the oldest segment's beats until its stream's end
    DAT_END   = 2'd2,  // early end or zero length: final empty beat, checksum last beat
    DAT_DRAIN = 2'd3   // final beat in the FIFO; waiting for the lane to take it
  } dat_state_e;

  // Contexts
  logic       [        CTX_N-1:0]                 ctx_valid_q;
  seg_cmd_t   [        CTX_N-1:0]                 cmd_q;
  logic       [        CTX_N-1:0]                 lctx_q;  // the lane's context index (stop line)
  logic       [        CTX_N-1:0][    SLOT_W-1:0] slot_q;
  logic       [        CTX_N-1:0][ SEG_IDX_W-1:0] segi_q;
  logic       [        CTX_N-1:0][PFWD_LEN_W-1:0] f_q;  // the job's forwarding length F
  logic       [        CTX_N-1:0][PFWD_LEN_W-1:0] t_q;  // a reader's tail T
  logic       [        CTX_N-1:0][        LD-1:0] s_q;  // the tail's start in its entry
  logic       [        CTX_N-1:0][     LEN_W-1:0] end_q;  // seg_start + seg_len
  logic       [        CTX_N-1:0]                 wr_q;  // writer of boundary k - 1
  logic       [        CTX_N-1:0]                 rdr_q;  // reader of boundary k
  logic       [        CTX_N-1:0][           3:0] ne_q;  // parts with bytes
  logic       [        CTX_N-1:0][           3:0] pt_done_q;  // parts whose command was taken
  logic       [        CTX_N-1:0]                 dec_q;  // the boundary is decided
  logic       [        CTX_N-1:0]                 fwd_q;  // ... forwarded
  logic       [        CTX_N-1:0][     ENT_W-1:0] ent_q;  // ... in this entry
  logic       [        CTX_N-1:0]                 cfin_q;  // command side is over for the context
  logic                                           alloc;
  logic                                           start;
  logic                                           st_wr;
  logic                                           st_rd;
  logic       [           LD-1:0]                 st_s;
  logic       [   PFWD_LEN_W-1:0]                 st_t;
  logic       [              3:0]                 st_ne;
  // Command side
  logic                                           cp_q;  // context whose commands go out next
  logic                                           cblock_q;  // an abort is draining: wait for idle
  logic       [              1:0]                 cpart;  // the part whose command goes out next
  logic                                           cmd_dict;
  logic                                           cmd_fire;
  logic                                           cadv;  // the context's commands are all taken
  logic                                           cmd_wait;  // a reader's tail waits for a decision
  // Data side
  dat_state_e                                     state_q;
  dat_state_e                                     state_d;
  logic                                           dp_q;  // oldest context: its beats are returned
  seg_cmd_t                                       dcmd;
  logic                                           dgo;  // the data side may start the context
  logic                                           dstart;
  logic                                           err_q;
  logic       [              1:0]                 resp_q;
  logic       [              1:0]                 dpart_q;  // the part the beats belong to
  logic       [              1:0]                 dpart_first;
  logic       [              1:0]                 dpart_next;
  logic                                           has_next;
  logic                                           in_seg;  // beats belong to the segment's bytes
  logic       [        LEN_W-1:0]                 rem_q;  // S1 bytes still to take
  logic                                           close;  // the reader's deadline
  logic                                           whit_q;  // the writer writes its entry
  logic                                           wend_q;  // the writer's end was reported
  logic                                           cks_end_q;  // the engine's segment stream ended
  logic                                           dcks_end_q;  // its dictionary stream has ended
  logic                                           dict_beat;  // a beat of the dictionary stream
  logic                                           end_dict;  // DAT_END's empty last beat ends it
  logic                                           fin_pushed_q;  // the final beat is in the FIFO
  logic                                           fin_taken_q;  // the lane has taken it
  logic                                           abort;
  // Beat source: the read DMA, or the buffer reader for a forwarded tail
  logic                                           use_pb;
  logic                                           src_valid;
  logic       [ DATA_BYTES*8-1:0]                 src_data;
  logic       [        CNT_W-1:0]                 src_nbytes;
  logic                                           src_last;
  logic                                           src_err;
  logic       [              1:0]                 src_resp;
  logic                                           src_ready;
  logic                                           pb_valid;
  logic       [ DATA_BYTES*8-1:0]                 pb_data;
  logic       [        CNT_W-1:0]                 pb_nbytes;
  logic                                           pb_last;
  logic                                           pb_err;
  logic       [              1:0]                 pb_resp;
  logic                                           pb_start;
  // Beat FIFO
  logic                                           push;
  logic                                           push_ready;
  logic       [      ENTRY_W-1:0]                 push_entry;
  logic                                           pop;
  logic                                           head_valid;
  logic       [      ENTRY_W-1:0]                 head_entry;
  logic       [ FIFO_LEVEL_W-1:0]                 level;
  logic                                           has_space;
  logic       [ DATA_BYTES*8-1:0]                 head_data;
  logic       [        CNT_W-1:0]                 head_nbytes;
  logic                                           head_prime;
  logic                                           head_cmd_last;
  logic                                           head_final;
  // Width conversion
  logic       [        SUB_W-1:0]                 sub_q;  // piece start in CLANE_BYTES units
  logic       [        CNT_W-1:0]                 sub_offset;
  logic       [        CNT_W-1:0]                 sub_remaining;
  logic       [        CNT_W-1:0]                 piece_bytes;
  logic       [        SUB_W-1:0]                 sub_step;
  logic                                           sub_end;
  logic       [  PAD_BYTES*8-1:0]                 head_pad;
  logic       [    PAD_IDX_W-1:0]                 piece_bit;
  logic       [PRIME_BYTES*8-1:0]                 piece_data;
  logic       [       OCNT_W-1:0]                 piece_nbytes;
  logic                                           piece_ready;
  logic                                           piece_fire;
  // Returned beats
  logic                                           taking;  // a beat may be taken this cycle
  logic                                           take;
  logic                                           rsp_err_beat;
  logic                                           rsp_final;  // the stream's final beat
  logic                                           final_to_end;  // DAT_END ends the streams
  logic                                           early_end;  // stop while beats are due
  logic                                           end_push;  // DAT_END pushes the final beat
  logic                                           end_cks;  // DAT_END's empty engine beat
  logic                                           beat_cks;  // a beat goes to the engine
  logic                                           unused_push_ready;

  assign unused_push_ready = push_ready;
  // Command fields the feeder does not use (format, level, flags, job length, destination).
  logic unused_cmd;
  assign unused_cmd = ^{dcmd.fmt, dcmd.level, dcmd.huff, dcmd.first_seg, dcmd.last_seg,
                        dcmd.job_len, dcmd.dst_addr, dcmd.dst_cap, dcmd.src_addr,
                        dcmd.gather, dcmd.gather_cnt, dcmd.tag, dcmd.seg_start, dcmd.prime_len,
                        dcmd.dict_addr, dcmd.dict_id, cmd_q[cp_q].dict_id,
                        cmd_q[cp_q].fmt, cmd_q[cp_q].level, cmd_q[cp_q].huff,
                        cmd_q[cp_q].first_seg, cmd_q[cp_q].last_seg, cmd_q[cp_q].job_len,
                        cmd_q[cp_q].dst_addr, cmd_q[cp_q].dst_cap,
                        cmd_q[cp_q].src_addr[ADDR_W-1:AXI_ADDR_W]};

  // -------------------------------------------------------------------------------------------
  // Contexts: filled alternately, freed oldest first at the end of the stream. The parts of the
  // reads (segment unit page, "Prime forwarding"): a writer's prime is P1 (p - F bytes, a
  // multiple of DATA_BYTES) and P2 (F bytes); a reader's own bytes are S1 and its tail S2
  // (T = F - s bytes, s = (F - seg_len) mod DATA_BYTES, so S1 is a multiple of DATA_BYTES).
  // -------------------------------------------------------------------------------------------
  assign alloc = ctx_valid_q[dp_q] ? ~dp_q : dp_q;
  assign start_ready_o = ~ctx_valid_q[alloc];
  assign start = start_valid_i & start_ready_o;

  assign st_wr = ~start_cmd_i.first_seg & (start_fwd_i != '0);
  assign st_rd = ~start_cmd_i.last_seg & (start_fwd_i != '0);
  assign st_s = start_fwd_i[LD-1:0] - start_cmd_i.seg_len[LD-1:0];
  assign st_t = st_rd ? (start_fwd_i - PFWD_LEN_W'(st_s)) : '0;
  assign st_ne[PART_P1] = (start_cmd_i.prime_len != (st_wr ? LEN_W'(start_fwd_i) : '0));
  assign st_ne[PART_P2] = st_wr;
  assign st_ne[PART_S1] = (start_cmd_i.seg_len != '0);
  assign st_ne[PART_S2] = st_rd;

  always_ff @(posedge clk_i) begin
    if (start) begin
      cmd_q[alloc]  <= start_cmd_i;
      lctx_q[alloc] <= start_ctx_i;
      slot_q[alloc] <= start_slot_i;
      segi_q[alloc] <= start_seg_i;
      f_q[alloc]    <= start_fwd_i;
      t_q[alloc]    <= st_t;
      s_q[alloc]    <= st_s;
      end_q[alloc]  <= start_cmd_i.seg_start + start_cmd_i.seg_len;
      wr_q[alloc]   <= st_wr;
      rdr_q[alloc]  <= st_rd;
      ne_q[alloc]   <= st_ne;
    end
    for (int unsigned c = 0; c < CTX_N; c++) begin
      if (row_fwd_i[c]) begin
        ent_q[c] <= row_ent_i;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Command side: the parts in order, context by context. A reader's S2 waits for its decision
  // (forwarded: never issued). After an abort the port takes no command until it is idle; the
  // oldest segment's reads are then over, and the next segment's (dropped by the abort) are
  // issued again with their decision. A preset dictionary is read as a plain buffer at
  // dict_addr; the source prime and the segment read follow the source's gather list.
  // -------------------------------------------------------------------------------------------
  always_comb begin
    cpart = PART_S2;
    for (int i = 3; i >= 0; i--) begin
      if (!pt_done_q[cp_q][i]) begin
        cpart = 2'(i);
      end
    end
  end

  assign cmd_dict = (cpart == PART_P1) & cmd_q[cp_q].dict;
  assign cmd_wait = (cpart == PART_S2) & ~dec_q[cp_q];
  assign rd.cmd_valid = ctx_valid_q[cp_q] & (pt_done_q[cp_q] != 4'hF) & ~cmd_wait & ~cblock_q &
      ~abort;
  assign cmd_fire = rd.cmd_valid & rd.cmd_ready;
  assign cadv = ctx_valid_q[cp_q] & (pt_done_q[cp_q] == 4'hF) & ~cfin_q[cp_q];
  assign rd.cmd_addr = cmd_dict ? cmd_q[cp_q].dict_addr : cmd_q[cp_q].src_addr[AXI_ADDR_W-1:0];
  always_comb begin
    unique case (cpart)
      PART_P1: begin
        rd.cmd_skip = cmd_dict ? '0 : (cmd_q[cp_q].seg_start - cmd_q[cp_q].prime_len);
        rd.cmd_len  = cmd_q[cp_q].prime_len - (wr_q[cp_q] ? LEN_W'(f_q[cp_q]) : '0);
      end
      PART_P2: begin
        rd.cmd_skip = cmd_q[cp_q].seg_start - LEN_W'(f_q[cp_q]);
        rd.cmd_len  = LEN_W'(f_q[cp_q]);
      end
      PART_S1: begin
        rd.cmd_skip = cmd_q[cp_q].seg_start;
        rd.cmd_len  = cmd_q[cp_q].seg_len - LEN_W'(t_q[cp_q]);
      end
      default: begin
        rd.cmd_skip = end_q[cp_q] - LEN_W'(t_q[cp_q]);
        rd.cmd_len  = LEN_W'(t_q[cp_q]);
      end
    endcase
  end
  assign rd.cmd_tag = cmd_q[cp_q].tag;
  assign rd.cmd_gather = cmd_q[cp_q].gather & ~cmd_dict;
  assign rd.cmd_gather_cnt = cmd_dict ? '0 : cmd_q[cp_q].gather_cnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      pt_done_q   <= '0;
      dec_q       <= '0;
      fwd_q       <= '0;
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
          pt_done_q[c]   <= ~st_ne;
          dec_q[c]       <= 1'b0;
          fwd_q[c]       <= 1'b0;
          cfin_q[c]      <= 1'b0;
        end else begin
          if (fin_o && dp_q == 1'(c)) begin
            ctx_valid_q[c] <= 1'b0;
          end
          // A decision: forwarded (the open of its writer hit this row) or read (deadline).
          if (row_fwd_i[c]) begin
            dec_q[c] <= 1'b1;
            fwd_q[c] <= 1'b1;
          end else if (close && dp_q == 1'(c)) begin
            dec_q[c] <= 1'b1;
          end
          if (abort && dp_q == 1'(c)) begin
            pt_done_q[c] <= 4'hF;
            cfin_q[c]    <= 1'b1;
          end else if (abort) begin
            pt_done_q[c]          <= ~ne_q[c];
            pt_done_q[c][PART_S2] <= ~ne_q[c][PART_S2] | fwd_q[c] | row_fwd_i[c];
            cfin_q[c]             <= 1'b0;
          end else begin
            if (cmd_fire && cp_q == 1'(c)) begin
              pt_done_q[c][cpart] <= 1'b1;
            end
            if (row_fwd_i[c]) begin
              pt_done_q[c][PART_S2] <= 1'b1;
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
  // Reader rows: open while the context's boundary is undecided and its stream is not ending;
  // the deadline (fewer than PFWD_LEAD bytes of S1 left) closes the row in the cycle it is
  // reached, so that an open of the same cycle does not see it.
  // -------------------------------------------------------------------------------------------
  assign close = (state_q == DAT_TAKE) & (dpart_q == PART_S1) & rdr_q[dp_q] &
      ~dec_q[dp_q] & (rem_q < LEN_W'(PFWD_LEAD));

  for (genvar c = 0; c < CTX_N; c++) begin : g_row
    logic ending;

    assign ending = (dp_q == 1'(c)) & ((state_q == DAT_END) | (state_q == DAT_DRAIN) | close);
    assign row_open_o[c] = ctx_valid_q[c] & rdr_q[c] & ~dec_q[c] & ~ending;
    assign row_slot_o[c] = slot_q[c];
    assign row_seg_o[c] = segi_q[c];
  end

  // -------------------------------------------------------------------------------------------
  // Data side (the oldest context)
  // -------------------------------------------------------------------------------------------
  assign dcmd = cmd_q[dp_q];
  // A writer's data side starts once its open is answered.
  assign open_req_o = (state_q == DAT_IDLE) & ctx_valid_q[dp_q] & wr_q[dp_q];
  assign open_slot_o = slot_q[dp_q];
  assign open_seg_o = segi_q[dp_q] - 1'b1;
  assign dgo = ctx_valid_q[dp_q] & (~wr_q[dp_q] | open_ack_i);
  assign dstart = (state_q == DAT_IDLE) & dgo;
  assign early_end = stop_i[lctx_q[dp_q]] & (state_q == DAT_TAKE);
  assign abort = early_end | (take & rsp_err_beat);
  assign rd.abort = abort;

  // The part after the current one, and the first part of the context, among the parts with
  // bytes.
  always_comb begin
    dpart_next = PART_S2;
    has_next   = 1'b0;
    for (int i = 3; i >= 0; i--) begin
      if (ne_q[dp_q][i] && 2'(i) > dpart_q) begin
        dpart_next = 2'(i);
        has_next   = 1'b1;
      end
    end
    dpart_first = PART_S2;
    for (int i = 3; i >= 0; i--) begin
      if (ne_q[dp_q][i]) begin
        dpart_first = 2'(i);
      end
    end
  end

  assign in_seg = dpart_q[1];

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DAT_IDLE: begin
        if (dgo) begin
          state_d = (ne_q[dp_q] == '0) ? DAT_END : DAT_TAKE;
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
      dpart_q      <= PART_P1;
      whit_q       <= 1'b0;
      wend_q       <= 1'b0;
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
        dpart_q      <= dpart_first;
        whit_q       <= wr_q[dp_q] & open_hit_i;
        wend_q       <= 1'b0;
        cks_end_q    <= 1'b0;
        dcks_end_q   <= ~dcmd.dict;
        fin_pushed_q <= 1'b0;
        fin_taken_q  <= 1'b0;
      end else begin
        if (take && rsp_err_beat) begin
          err_q  <= 1'b1;
          resp_q <= src_resp;
        end
        // A part's last beat: later beats belong to the next part with bytes.
        if (take && src_last && !rsp_err_beat && has_next) begin
          dpart_q <= dpart_next;
        end
        if (pw_end_o) begin
          wend_q <= 1'b1;
        end
        // The engine's last beat of a stream: the dictionary's first, then the segment's.
        if ((take && beat_cks && dict_beat && (src_last || rsp_err_beat)) ||
            (end_cks && end_dict)) begin
          dcks_end_q <= 1'b1;
        end
        if ((take && beat_cks && !dict_beat && (rsp_final || rsp_err_beat)) ||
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

  // S1 bytes still to take (the reader's deadline), loaded when S1 begins.
  always_ff @(posedge clk_i) begin
    if ((dstart && dpart_first == PART_S1) ||
        (take && src_last && !rsp_err_beat && has_next && dpart_next == PART_S1)) begin
      rem_q <= dcmd.seg_len - LEN_W'(t_q[dp_q]);
    end else if (take && dpart_q == PART_S1 && !rsp_err_beat) begin
      rem_q <= rem_q - LEN_W'(src_nbytes);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Prime buffer: the writer's P2 beats and end, the reader's tail and end
  // -------------------------------------------------------------------------------------------
  assign pw_valid_o = take & (dpart_q == PART_P2) & ~rsp_err_beat & whit_q;
  assign pw_data_o = rd.rsp_data;
  // The end: P2's last beat written, or the stream's end before it (with its read error).
  assign pw_end_o = whit_q & ~wend_q & ((pw_valid_o & src_last) | fin_o);
  assign pw_end_err_o = err_q & ~pw_valid_o;
  assign pw_end_resp_o = resp_q;

  assign use_pb = (dpart_q == PART_S2) & fwd_q[dp_q];
  assign pb_start = take & src_last & ~rsp_err_beat & has_next & (dpart_next == PART_S2) &
      fwd_q[dp_q];
  assign pr_ent_o = ent_q[dp_q];
  assign pr_end_o = fin_o & fwd_q[dp_q];
  assign pr_end_ent_o = ent_q[dp_q];

  amp_seg_pbuf_rd #(
    .DATA_BYTES(DATA_BYTES),
    .WORDS     (PB_WORDS),
    .LEN_BITS  (PFWD_LEN_W)
  ) u_pbuf_rd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (pb_start),
    .shift_i     (s_q[dp_q]),
    .tail_i      (t_q[dp_q]),
    .words_i     (PB_WCNT_W'((f_q[dp_q] + PFWD_LEN_W'(DATA_BYTES - 1)) >> LD)),
    .clear_i     (early_end),
    .req_o       (pr_req_o),
    .addr_o      (pr_addr_o),
    .gnt_i       (pr_gnt_i),
    .data_i      (pr_data_i),
    .wcnt_i      (pr_wcnt_i),
    .wend_err_i  (pr_wend_err_i),
    .wresp_i     (pr_wresp_i),
    .out_valid_o (pb_valid),
    .out_ready_i (src_ready & use_pb),
    .out_data_o  (pb_data),
    .out_nbytes_o(pb_nbytes),
    .out_last_o  (pb_last),
    .out_err_o   (pb_err),
    .out_resp_o  (pb_resp)
  );

  assign src_valid  = use_pb ? pb_valid : rd.rsp_valid;
  assign src_data   = use_pb ? pb_data : rd.rsp_data;
  assign src_nbytes = use_pb ? pb_nbytes : rd.rsp_nbytes;
  assign src_last   = use_pb ? pb_last : rd.rsp_last;
  assign src_err    = use_pb ? pb_err : rd.rsp_err;
  assign src_resp   = use_pb ? pb_resp : rd.rsp_resp;

  // -------------------------------------------------------------------------------------------
  // Returned beats into the FIFO and the checksum engine
  // -------------------------------------------------------------------------------------------
  // The FIFO level is registered, so the source's ready does not depend on the lane's ready.
  assign has_space = (level < FIFO_LEVEL_W'(FIFO_DEPTH));
  assign taking = (state_q == DAT_TAKE) & ~early_end & has_space;
  assign rsp_err_beat = src_err;
  assign rsp_final = src_last & ~has_next;
  // Segment beats, a dictionary's prime beats and an error beat (which ends the stream it falls
  // in) go to the engine. A source prime's beats do not.
  assign dict_beat = dcmd.dict & ~in_seg;
  assign beat_cks = (in_seg | dict_beat | rsp_err_beat) & ~cks_end_q;
  // The segment's engine stream is still open after the final beat (an error beat, or the
  // dictionary's last beat of a segment with no own bytes): DAT_END gives its empty last beat.
  assign final_to_end = rsp_err_beat | dict_beat;
  assign src_ready = taking & (~beat_cks | cks_gnt_i);
  assign take = src_valid & src_ready;
  assign rd.rsp_ready = src_ready & ~use_pb;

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
    end else if (taking && src_valid && beat_cks) begin
      cks_req_o    = 1'b1;
      cks_nbytes_o = rsp_err_beat ? '0 : src_nbytes;
      cks_last_o   = (dict_beat ? src_last : rsp_final) | rsp_err_beat;
    end
  end
  assign cks_data_o = src_data;

  assign push = (take | end_push);
  always_comb begin
    if (end_push || (take && rsp_err_beat)) begin
      push_entry = {src_data, CNT_W'(0), 1'b0, 1'b1, 1'b1};
    end else begin
      push_entry = {src_data, src_nbytes, ~in_seg, src_last, rsp_final};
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
