// amp_enc_ctrl: sequencer of the encoder and pipeline stage E1.
// Per segment: takes the command, opens the write stream, then issues into the bit-packing
// pipeline, one beat per enabled cycle: the zlib (with FDICT and the command's DICTID when it
// names a preset dictionary) or gzip header (first segment), the blocks, the
// segment end (empty stored block of a non-last segment, final empty fixed block of the last),
// the trailer (last segment, zlib or gzip). The beat that ends the stream carries eos. Blocks:
// fixed (token beats with hdr and eob); unless huff = fixed, each block takes its type from the
// builder's queue first: dynamic (header words, token beats coded with the table half, the
// end-of-block code) or stored (tokens dropped, source re-read, header, LEN/NLEN, payload).
// In early stop (drop_i) tokens are taken and dropped. Takes one checksum beat per segment.
// Halt (hold_i, from amp_enc_halt): no block starts while it is high at a block boundary.
// Handshakes: seg, tokens, cks, stream open, read command and response valid/ready; E1 loads
// when pipe_en_i is high. Latency: one cycle from a token beat taken to E1.
module amp_enc_ctrl
  import amp_pkg::*;
#(
  parameter  int unsigned N_TOK      = SRV_CLANE_BYTES,
  parameter  int unsigned CWIN_BYTES = SRV_CWIN_BYTES,
  parameter  int unsigned DATA_BYTES = SRV_AXI_DATA_W / 8,
  localparam int unsigned CNT_W      = $clog2(N_TOK + 1),
  localparam int unsigned RCNT_W     = $clog2(DATA_BYTES + 1),
  localparam int unsigned CTL_W      = N_TOK * 32,              // control beat payload bits
  localparam int unsigned CBITS_W    = $clog2(CTL_W + 1),       // control beat length
  localparam int unsigned HWORD_W    = 6,
  localparam int unsigned HBITS_W    = 7
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // Segment command
  input  logic                        seg_valid_i,
  output logic                        seg_ready_o,
  input  seg_cmd_t                    seg_cmd_i,
  // Token beats (from the input skid buffer)
  input  logic                        t_valid_i,
  output logic                        t_ready_o,
  input  token_t   [       N_TOK-1:0] t_tok_i,
  input  logic     [       CNT_W-1:0] t_count_i,
  input  logic                        t_eob_i,
  input  logic                        t_cred_i,
  input  logic                        t_last_i,
  // Checksums of the segment
  input  logic                        cks_valid_i,
  output logic                        cks_ready_o,
  input  logic     [            31:0] cks_crc32_i,
  input  logic     [            31:0] cks_adler32_i,
  input  logic     [            31:0] cks_isize_i,
  // Stream open (write DMA)
  output logic                        open_valid_o,
  input  logic                        open_ready_i,
  output logic     [  AXI_ADDR_W-1:0] open_addr_o,
  output logic     [       LEN_W-1:0] open_cap_o,
  output logic     [       TAG_W-1:0] open_tag_o,
  // The status queue has room for one more stream
  input  logic                        sq_room_i,
  // Early stop: the stream has reached its capacity
  input  logic                        drop_i,
  // Halt at a block boundary (amp_enc_halt)
  input  logic                        hold_i,
  output logic                        idle_o,
  output logic                        bnd_o,
  output logic                        bnd_stay_o,
  output logic                        blk_start_o,
  // Table credit: the block with a credit of the last eob beat taken holds no type entry or
  // table half
  output logic                        blk_end_o,
  // Block types and code tables (amp_enc_tbl)
  input  logic                        bt_valid_i,
  input  logic     [             1:0] bt_type_i,
  output logic                        bt_pop_o,
  input  logic                        tbl_avail_i,
  output logic                        tbl_take_o,
  output logic                        tbl_free_o,
  input  logic                        use_half_i,
  input  logic     [     HWORD_W-1:0] hdr_words_i,
  input  logic     [     HBITS_W-1:0] hdr_lastbits_i,
  input  logic     [MAX_CODE_LEN-1:0] eob_code_i,
  input  logic     [             3:0] eob_len_i,
  output logic                        hdr_re_o,
  output logic     [     HWORD_W-1:0] hdr_word_o,
  input  logic     [            63:0] hdr_rdata_i,
  // Block byte count (amp_enc_cnt)
  output logic                        cnt_seg_o,
  output logic     [       LEN_W-1:0] cnt_first_o,
  output logic                        cnt_beat_o,
  output logic                        cnt_end_o,
  input  logic                        cnt_busy_i,
  input  logic     [            15:0] cnt_bytes_i,
  input  logic     [       LEN_W-1:0] cnt_src_i,
  // Source re-read of stored blocks (read DMA requester)
  output logic                        rd_cmd_valid_o,
  input  logic                        rd_cmd_ready_i,
  output logic     [  AXI_ADDR_W-1:0] rd_cmd_addr_o,
  output logic     [       LEN_W-1:0] rd_cmd_len_o,
  output logic     [       TAG_W-1:0] rd_cmd_tag_o,
  output logic                        rd_cmd_gather_o,
  output logic     [            15:0] rd_cmd_gather_cnt_o,
  output logic     [       LEN_W-1:0] rd_cmd_skip_o,
  input  logic                        rd_rsp_valid_i,
  output logic                        rd_rsp_ready_o,
  input  logic     [DATA_BYTES*8-1:0] rd_rsp_data_i,
  input  logic     [      RCNT_W-1:0] rd_rsp_nbytes_i,
  input  logic                        rd_rsp_last_i,
  input  logic                        rd_rsp_err_i,
  input  logic     [             1:0] rd_rsp_resp_i,
  // Segment flags: a re-read of the stream's segment failed, with its response
  output logic                        rd_err_o,
  output logic     [             1:0] rd_resp_o,
  // Pipeline enable and stage E1
  input  logic                        pipe_en_i,
  output logic                        e1_valid_o,
  output logic                        e1_ctl_o,             // control beat (payload in e1_data_o)
  output token_t   [       N_TOK-1:0] e1_tok_o,
  output logic     [       CNT_W-1:0] e1_count_o,
  output logic                        e1_hdr_o,             // block header before the first token
  output logic                        e1_eob_o,             // end-of-block after the last token
  output logic                        e1_align_o,           // zero bits to the byte boundary after
  output logic                        e1_eos_o,             // last beat of the stream
  output logic     [       CTL_W-1:0] e1_data_o,
  output logic     [     CBITS_W-1:0] e1_bits_o,
  output logic                        e1_dyn_o,             // token beat of a dynamic block
  output logic                        e1_thalf_o            // its code table half
);
  typedef enum logic [4:0] {
    ENC_IDLE    = 5'd0,   // waits for a segment command
    ENC_OPEN    = 5'd1,   // opens the stream
    ENC_HDR     = 5'd2,   // zlib or gzip header
    ENC_TOK     = 5'd3,   // token beats
    ENC_BLK     = 5'd4,   // takes the next block's type
    ENC_DRD     = 5'd5,   // reads header word 0 of a dynamic block
    ENC_DHDR    = 5'd6,   // dynamic block header words
    ENC_DEOB    = 5'd7,   // dynamic end-of-block code
    ENC_SDROP   = 5'd8,   // stored block: takes its tokens
    ENC_SWAIT   = 5'd9,   // stored block: waits for its byte count
    ENC_SCMD    = 5'd10,  // stored block: read command
    ENC_SHDR    = 5'd11,  // stored block: BFINAL, BTYPE, alignment
    ENC_SLEN    = 5'd12,  // stored block: LEN, NLEN
    ENC_SDATA   = 5'd13,  // stored block: payload
    ENC_END     = 5'd14,  // segment end
    ENC_STORED  = 5'd15,  // empty stored block of a non-last segment
    ENC_TRAILER = 5'd16,  // zlib or gzip trailer
    ENC_CKS     = 5'd17   // waits for the checksum beat
  } enc_state_e;

  // zlib header (RFC 1950): CMF and, per level and FDICT, FLG with FCHECK; constants of the
  // configuration. With FDICT the DICTID (Adler-32 of the preset dictionary) follows FLG.
  localparam int unsigned CINFO = $clog2(CWIN_BYTES) - 8;
  localparam logic [7:0] ZLIB_CMF = 8'((CINFO << 4) | 8);

  function automatic logic [7:0] zlib_flg(input int unsigned flevel, input int unsigned fdict);
    int unsigned base;
    base = (flevel << 6) | (fdict << 5);
    return 8'(base + (31 - ((32'(ZLIB_CMF) * 256 + base) % 31)) % 31);
  endfunction

  localparam logic [7:0] ZLIB_FLG_FAST = zlib_flg(1, 0);
  localparam logic [7:0] ZLIB_FLG_DEFAULT = zlib_flg(2, 0);
  localparam logic [7:0] ZLIB_FLG_BEST = zlib_flg(3, 0);
  localparam logic [7:0] ZLIB_FLG_DICT_FAST = zlib_flg(1, 1);
  localparam logic [7:0] ZLIB_FLG_DICT_DEFAULT = zlib_flg(2, 1);
  localparam logic [7:0] ZLIB_FLG_DICT_BEST = zlib_flg(3, 1);
  // gzip header (RFC 1952): ID1 1F, ID2 8B, CM 08 (deflate), FLG 00; MTIME 0; XFL; OS FF.
  localparam logic [31:0] GZIP_ID_CM_FLG = 32'h0008_8B1F;
  localparam logic [31:0] GZIP_MTIME = 32'h0;
  localparam logic [7:0] GZIP_OS_UNKNOWN = 8'hFF;
  localparam logic [7:0] GZIP_XFL_FAST = 8'd4;
  localparam logic [7:0] GZIP_XFL_DEFAULT = 8'd0;
  localparam logic [7:0] GZIP_XFL_BEST = 8'd2;
  // Segment end: BFINAL, BTYPE (and EOB for the final block), from the least significant bit.
  localparam logic [CTL_W-1:0] END_LAST_BITS = CTL_W'(3);  // BFINAL 1, BTYPE 01, EOB
  localparam logic [CBITS_W-1:0] END_LAST_LEN = CBITS_W'(10);
  localparam logic [CBITS_W-1:0] END_MID_LEN = CBITS_W'(3);  // BFINAL 0, BTYPE 00
  localparam logic [CTL_W-1:0] STORED_EMPTY = CTL_W'(32'hFFFF_0000);  // bytes 00 00 FF FF
  localparam logic [CBITS_W-1:0] STORED_LEN = CBITS_W'(32);
  localparam logic [CBITS_W-1:0] ZLIB_HDR_LEN = CBITS_W'(16);
  localparam logic [CBITS_W-1:0] ZLIB_DICT_HDR_LEN = CBITS_W'(48);  // CMF, FLG, DICTID
  localparam logic [CBITS_W-1:0] GZIP_HDR_LEN = CBITS_W'(80);
  localparam logic [CBITS_W-1:0] ZLIB_TRL_LEN = CBITS_W'(32);  // Adler-32
  localparam logic [CBITS_W-1:0] GZIP_TRL_LEN = CBITS_W'(64);  // CRC-32, ISIZE
  localparam logic [2:0] HDR_DYNAMIC = 3'b100;  // BFINAL 0, BTYPE 10 from the least significant
  localparam logic [CBITS_W-1:0] HDR_LEN = CBITS_W'(3);
  localparam logic [CBITS_W-1:0] LEN_NLEN_LEN = CBITS_W'(32);

  enc_state_e                    state_q;
  enc_state_e                    state_d;
  logic       [       TAG_W-1:0] tag_q;
  logic       [             1:0] fmt_q;
  logic       [             1:0] level_q;
  logic                          first_seg_q;
  logic                          dict_q;  // FDICT, with dict_id_q as DICTID
  logic       [            31:0] dict_id_q;
  logic                          last_seg_q;
  logic       [  AXI_ADDR_W-1:0] dst_addr_q;
  logic       [       LEN_W-1:0] dst_cap_q;
  logic       [             1:0] huff_q;
  logic       [  AXI_ADDR_W-1:0] src_addr_q;
  logic                          gather_q;
  logic       [            15:0] gather_cnt_q;
  logic                          blk_open_q;  // a block has had tokens (or its header) and no eob
  logic                          blk_typed_q;  // the open or next block's type has been taken
  logic       [             1:0] blk_type_q;  // btype_e of that block
  logic                          blk_last_q;  // the block ended with the segment's last beat
  logic       [     HWORD_W-1:0] hword_q;  // header word in E1's source
  logic                          rd_err_q;
  logic       [             1:0] rd_resp_q;
  logic                          seg_fixed;
  logic                          blk_fixed;
  logic                          blk_dyn;
  logic                          need_type;
  logic                          hword_last;
  logic       [     HBITS_W-1:0] hword_bits;
  logic                          rsp_fire;
  logic       [DATA_BYTES*8-1:0] rsp_masked;
  logic                          cks_have_q;
  logic       [            31:0] crc32_q;
  logic       [            31:0] adler32_q;
  logic       [            31:0] isize_q;
  logic                          seg_fire;
  logic                          open_fire;
  logic                          cks_fire;
  logic                          t_fire;
  logic                          fmt_zlib;
  logic                          fmt_gzip;
  logic                          level_fast;
  logic                          level_best;
  logic       [             7:0] zlib_flg_lvl;
  logic       [             7:0] zlib_flg_dict_lvl;
  logic       [             7:0] gzip_xfl_lvl;
  logic                          tok_hdr;
  logic                          tok_eob;
  logic                          at_bnd;
  logic                          blk_hold;
  logic                          tok_gate;
  // E1 contents
  logic                          issue;
  logic                          beat_ctl;
  logic                          beat_align;
  logic                          beat_eos;
  logic       [       CTL_W-1:0] beat_data;
  logic       [     CBITS_W-1:0] beat_bits;

  assign fmt_zlib = (fmt_q == FMT_ZLIB);
  assign fmt_gzip = (fmt_q == FMT_GZIP);
  assign level_fast = (level_q == LVL_FAST);
  assign level_best = (level_q == LVL_BEST);
  assign zlib_flg_lvl = level_fast ? ZLIB_FLG_FAST : level_best ? ZLIB_FLG_BEST : ZLIB_FLG_DEFAULT;
  assign zlib_flg_dict_lvl = level_fast ? ZLIB_FLG_DICT_FAST :
                             level_best ? ZLIB_FLG_DICT_BEST : ZLIB_FLG_DICT_DEFAULT;
  assign gzip_xfl_lvl = level_fast ? GZIP_XFL_FAST : level_best ? GZIP_XFL_BEST : GZIP_XFL_DEFAULT;
  assign seg_fixed = (huff_q == HUFF_FIXED);
  assign blk_fixed = seg_fixed || (blk_type_q == BT_FIXED);
  assign blk_dyn = !seg_fixed && (blk_type_q == BT_DYNAMIC);
  // The first beat of a block in a segment that is not fixed waits for the block's type.
  assign need_type = !seg_fixed && !blk_open_q && !blk_typed_q && (t_count_i != '0);
  // Block boundary: no block open and none typed, so the next token beat starts a block (after
  // its type under huff = dynamic or auto). A held boundary takes no beat with tokens; a
  // segment's final empty beat still passes to the segment end.
  assign at_bnd = (state_q == ENC_TOK) && !blk_open_q && !blk_typed_q;
  assign blk_hold = at_bnd && hold_i;
  assign idle_o = (state_q == ENC_IDLE);
  assign bnd_o = at_bnd;
  assign bnd_stay_o = at_bnd && (state_d == ENC_TOK) && !t_fire;
  assign blk_start_o = at_bnd && ((t_valid_i && need_type && !blk_hold) || (t_fire && tok_hdr));

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  assign seg_ready_o = (state_q == ENC_IDLE);
  assign seg_fire = seg_valid_i && seg_ready_o;
  assign open_valid_o = (state_q == ENC_OPEN) && sq_room_i;
  assign open_fire = open_valid_o && open_ready_i;
  assign open_addr_o = dst_addr_q;
  assign open_cap_o = dst_cap_q;
  assign open_tag_o = tag_q;
  // ENC_TOK takes a token beat unless it waits for the block's type or a boundary hold stops a
  // beat with tokens. This one term gates both the token handshake and the E1 issue, so a
  // beat enters E1 exactly in the cycle the token port takes it (in early stop it is taken
  // and dropped); a held or untyped beat is never packed while it waits.
  assign tok_gate = (state_q == ENC_TOK) && !need_type && !(blk_hold && (t_count_i != '0));
  assign t_ready_o = (tok_gate && (pipe_en_i || drop_i)) || (state_q == ENC_SDROP);
  assign t_fire = t_valid_i && t_ready_o;
  assign cks_ready_o = (state_q != ENC_IDLE) && !cks_have_q;
  assign cks_fire = cks_valid_i && cks_ready_o;

  // Block framing of a token beat: a block opens with its first token and closes on eob; a
  // final beat closes an open block in any case. Only a fixed block's beats carry the 3-bit
  // header and the 7-bit end-of-block in the packer.
  assign tok_hdr = (t_count_i != '0) && !blk_open_q;
  assign tok_eob = (t_eob_i || t_last_i) && (blk_open_q || (t_count_i != '0));

  // Builder results and byte count
  assign bt_pop_o = (state_q == ENC_BLK) && bt_valid_i &&
                    ((bt_type_i != BT_DYNAMIC) || tbl_avail_i);
  assign tbl_take_o = bt_pop_o && (bt_type_i == BT_DYNAMIC);
  assign tbl_free_o = (state_q == ENC_DEOB) && (pipe_en_i || drop_i);
  // Block end for the table credit, only of a block with a credit (t_cred_i): the type entry
  // was popped at the block's start; a dynamic block gives its half back with the end-of-block
  // code, any other block with its last beat.
  assign blk_end_o = (t_fire && tok_eob && t_cred_i && !((state_q == ENC_TOK) && blk_dyn)) ||
      tbl_free_o;
  assign cnt_seg_o = seg_fire;
  assign cnt_first_o = seg_cmd_i.seg_start;
  assign cnt_beat_o = t_fire;
  assign cnt_end_o = tok_eob;

  // Header words of a dynamic block: word hword_q is on hdr_rdata_i (read the cycle before).
  assign hword_last = (hword_q == hdr_words_i - HWORD_W'(1));
  assign hword_bits = hword_last ? hdr_lastbits_i : HBITS_W'(64);
  assign hdr_re_o = (state_q == ENC_DRD) || ((state_q == ENC_DHDR) && pipe_en_i && !hword_last);
  assign hdr_word_o = (state_q == ENC_DRD) ? '0 : (hword_q + HWORD_W'(1));

  // Stored-block re-read: the job's source (plain or gather list) from the block's first byte.
  assign rd_cmd_valid_o = (state_q == ENC_SCMD);
  assign rd_cmd_addr_o = src_addr_q;
  assign rd_cmd_skip_o = cnt_src_i;
  assign rd_cmd_len_o = LEN_W'(cnt_bytes_i);
  assign rd_cmd_tag_o = tag_q;
  assign rd_cmd_gather_o = gather_q;
  assign rd_cmd_gather_cnt_o = gather_cnt_q;
  assign rd_rsp_ready_o = (state_q == ENC_SDATA) && (pipe_en_i || drop_i);
  assign rsp_fire = rd_rsp_valid_i && rd_rsp_ready_o;
  assign rd_err_o = rd_err_q;
  assign rd_resp_o = rd_resp_q;

  // Response bytes at or above rsp_nbytes are not defined: they are cleared.
  always_comb begin
    for (int unsigned b = 0; b < DATA_BYTES; b++) begin
      rsp_masked[8*b+:8] = (RCNT_W'(b) < rd_rsp_nbytes_i) ? rd_rsp_data_i[8*b+:8] : 8'h00;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ENC_IDLE: begin
        if (seg_fire) begin
          state_d = ENC_OPEN;
        end
      end
      ENC_OPEN: begin
        if (open_fire) begin
          state_d = (first_seg_q && (fmt_zlib || fmt_gzip)) ? ENC_HDR : ENC_TOK;
        end
      end
      ENC_HDR: begin
        if (pipe_en_i) begin
          state_d = ENC_TOK;
        end
      end
      ENC_TOK: begin
        if (t_valid_i && need_type && !blk_hold) begin
          state_d = ENC_BLK;
        end else if (t_fire && tok_eob && blk_dyn) begin
          state_d = ENC_DEOB;
        end else if (t_fire && t_last_i) begin
          state_d = ENC_END;
        end
      end
      ENC_BLK: begin
        if (bt_pop_o) begin
          if (bt_type_i == BT_STORED) begin
            state_d = ENC_SDROP;
          end else if ((bt_type_i == BT_DYNAMIC) && !drop_i) begin
            state_d = ENC_DRD;
          end else begin
            state_d = ENC_TOK;
          end
        end
      end
      ENC_DRD: begin
        state_d = ENC_DHDR;
      end
      ENC_DHDR: begin
        if (pipe_en_i && hword_last) begin
          state_d = ENC_TOK;
        end
      end
      ENC_DEOB: begin
        if (pipe_en_i || drop_i) begin
          state_d = blk_last_q ? ENC_END : ENC_TOK;
        end
      end
      ENC_SDROP: begin
        if (t_fire && tok_eob) begin
          state_d = ENC_SWAIT;
        end
      end
      ENC_SWAIT: begin
        if (!cnt_busy_i) begin
          if (drop_i) begin
            state_d = blk_last_q ? ENC_END : ENC_TOK;
          end else begin
            state_d = ENC_SCMD;
          end
        end
      end
      ENC_SCMD: begin
        if (rd_cmd_ready_i) begin
          state_d = ENC_SHDR;
        end
      end
      ENC_SHDR: begin
        if (pipe_en_i) begin
          state_d = ENC_SLEN;
        end
      end
      ENC_SLEN: begin
        if (pipe_en_i) begin
          state_d = ENC_SDATA;
        end
      end
      ENC_SDATA: begin
        if (rsp_fire && rd_rsp_last_i) begin
          state_d = blk_last_q ? ENC_END : ENC_TOK;
        end
      end
      ENC_END: begin
        if (pipe_en_i) begin
          if (!last_seg_q) begin
            state_d = ENC_STORED;
          end else if (fmt_zlib || fmt_gzip) begin
            state_d = ENC_TRAILER;
          end else begin
            state_d = ENC_CKS;
          end
        end
      end
      ENC_STORED: begin
        if (pipe_en_i) begin
          state_d = ENC_CKS;
        end
      end
      ENC_TRAILER: begin
        if (pipe_en_i && cks_have_q) begin
          state_d = ENC_IDLE;
        end
      end
      ENC_CKS: begin
        if (cks_have_q) begin
          state_d = ENC_IDLE;
        end
      end
      default: state_d = ENC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ENC_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_fire) begin
      tag_q        <= seg_cmd_i.tag;
      fmt_q        <= seg_cmd_i.fmt;
      level_q      <= seg_cmd_i.level;
      first_seg_q  <= seg_cmd_i.first_seg;
      dict_q       <= seg_cmd_i.dict;
      dict_id_q    <= seg_cmd_i.dict_id;
      last_seg_q   <= seg_cmd_i.last_seg;
      dst_addr_q   <= seg_cmd_i.dst_addr[AXI_ADDR_W-1:0];
      dst_cap_q    <= seg_cmd_i.dst_cap;
      huff_q       <= seg_cmd_i.huff;
      src_addr_q   <= seg_cmd_i.src_addr[AXI_ADDR_W-1:0];
      gather_q     <= seg_cmd_i.gather;
      gather_cnt_q <= seg_cmd_i.gather_cnt;
    end
  end

  // Block type and header word
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blk_typed_q <= 1'b0;
      blk_type_q  <= BT_FIXED;
      blk_last_q  <= 1'b0;
      hword_q     <= '0;
    end else begin
      if (bt_pop_o) begin
        blk_typed_q <= 1'b1;
        blk_type_q  <= bt_type_i;
      end else if (t_fire && tok_eob) begin
        blk_typed_q <= 1'b0;
      end
      if (t_fire && tok_eob) begin
        blk_last_q <= t_last_i;
      end
      if (state_q == ENC_DRD) begin
        hword_q <= '0;
      end else if ((state_q == ENC_DHDR) && pipe_en_i) begin
        hword_q <= hword_q + HWORD_W'(1);
      end
    end
  end

  // A failed re-read marks the stream; cleared when the next stream opens, after the flags of
  // this one have been taken with its final beat.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_err_q <= 1'b0;
    end else if (open_fire) begin
      rd_err_q <= 1'b0;
    end else if (rsp_fire && rd_rsp_err_i) begin
      rd_err_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire && rd_rsp_err_i && !rd_err_q) begin
      rd_resp_q <= rd_rsp_resp_i;
    end
  end

  // Block and checksum flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blk_open_q <= 1'b0;
      cks_have_q <= 1'b0;
    end else begin
      if (open_fire) begin
        blk_open_q <= 1'b0;
      end else if (t_fire) begin
        blk_open_q <= (blk_open_q || (t_count_i != '0)) && !tok_eob;
      end else if ((state_q == ENC_BLK) && bt_pop_o && (bt_type_i == BT_DYNAMIC) && drop_i) begin
        blk_open_q <= 1'b1;
      end else if ((state_q == ENC_DHDR) && pipe_en_i && hword_last) begin
        blk_open_q <= 1'b1;
      end
      if (cks_fire) begin
        cks_have_q <= 1'b1;
      end else if ((state_q != state_d) && (state_d == ENC_IDLE)) begin
        cks_have_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cks_fire) begin
      crc32_q   <= cks_crc32_i;
      adler32_q <= cks_adler32_i;
      isize_q   <= cks_isize_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // E1 beat
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    issue      = 1'b0;
    beat_ctl   = 1'b1;
    beat_align = 1'b0;
    beat_eos   = 1'b0;
    beat_data  = '0;
    beat_bits  = '0;
    unique case (state_q)
      ENC_HDR: begin
        issue = 1'b1;
        if (fmt_zlib && dict_q) begin
          // CMF, FLG, then DICTID most significant byte first
          beat_data = CTL_W'({
            dict_id_q[7:0],
            dict_id_q[15:8],
            dict_id_q[23:16],
            dict_id_q[31:24],
            zlib_flg_dict_lvl,
            ZLIB_CMF
          });
          beat_bits = ZLIB_DICT_HDR_LEN;
        end else if (fmt_zlib) begin
          beat_data = CTL_W'({zlib_flg_lvl, ZLIB_CMF});
          beat_bits = ZLIB_HDR_LEN;
        end else begin
          // First byte in the least significant bits.
          beat_data = CTL_W'({GZIP_OS_UNKNOWN, gzip_xfl_lvl, GZIP_MTIME, GZIP_ID_CM_FLG});
          beat_bits = GZIP_HDR_LEN;
        end
      end
      ENC_TOK: begin
        issue    = t_valid_i && tok_gate && !drop_i;
        beat_ctl = 1'b0;
      end
      ENC_DHDR: begin
        issue = 1'b1;
        if (hword_q == '0) begin
          beat_data = CTL_W'({hdr_rdata_i, HDR_DYNAMIC});
          beat_bits = CBITS_W'(hword_bits) + HDR_LEN;
        end else begin
          beat_data = CTL_W'(hdr_rdata_i);
          beat_bits = CBITS_W'(hword_bits);
        end
      end
      ENC_DEOB: begin
        issue     = !drop_i;
        beat_data = CTL_W'(eob_code_i);
        beat_bits = CBITS_W'(eob_len_i);
      end
      ENC_SHDR: begin
        issue      = 1'b1;
        beat_bits  = HDR_LEN;
        beat_align = 1'b1;
      end
      ENC_SLEN: begin
        issue     = 1'b1;
        beat_data = CTL_W'({~cnt_bytes_i, cnt_bytes_i});
        beat_bits = LEN_NLEN_LEN;
      end
      ENC_SDATA: begin
        issue     = rd_rsp_valid_i && !rd_rsp_err_i && !drop_i;
        beat_data = CTL_W'(rsp_masked);
        beat_bits = CBITS_W'({rd_rsp_nbytes_i, 3'b000});
      end
      ENC_END: begin
        issue      = 1'b1;
        beat_align = 1'b1;
        if (last_seg_q) begin
          beat_data = END_LAST_BITS;
          beat_bits = END_LAST_LEN;
          beat_eos  = !(fmt_zlib || fmt_gzip);
        end else begin
          beat_bits = END_MID_LEN;
        end
      end
      ENC_STORED: begin
        issue     = 1'b1;
        beat_data = STORED_EMPTY;
        beat_bits = STORED_LEN;
        beat_eos  = 1'b1;
      end
      ENC_TRAILER: begin
        issue    = cks_have_q;
        beat_eos = 1'b1;
        if (fmt_zlib) begin
          // Adler-32, most significant byte first
          beat_data = CTL_W'({adler32_q[7:0], adler32_q[15:8], adler32_q[23:16], adler32_q[31:24]});
          beat_bits = ZLIB_TRL_LEN;
        end else begin
          // CRC-32, then ISIZE, each least significant byte first
          beat_data = CTL_W'({isize_q, crc32_q});
          beat_bits = GZIP_TRL_LEN;
        end
      end
      default: begin
        issue = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      e1_valid_o <= 1'b0;
    end else if (pipe_en_i) begin
      e1_valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_en_i && issue) begin
      e1_ctl_o   <= beat_ctl;
      e1_tok_o   <= t_tok_i;
      e1_count_o <= beat_ctl ? '0 : t_count_i;
      e1_hdr_o   <= !beat_ctl && tok_hdr && blk_fixed;
      e1_eob_o   <= !beat_ctl && tok_eob && blk_fixed;
      e1_dyn_o   <= !beat_ctl && blk_dyn;
      e1_thalf_o <= use_half_i;
      e1_align_o <= beat_align;
      e1_eos_o   <= beat_eos;
      e1_data_o  <= beat_data;
      e1_bits_o  <= beat_bits;
    end
  end
endmodule : amp_enc_ctrl
