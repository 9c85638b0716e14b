// amp_enc_ctrl: sequencer of the encoder and pipeline stage E1.
// Per segment: takes the command, opens the write stream, then issues into the bit-packing
// pipeline, one beat per enabled cycle: the zlib or gzip header (first segment), the token beats
// (with hdr before a block's first token and eob after its last), the segment end (empty stored
// block of a non-last segment, final empty fixed block of the last), the trailer (last segment,
// zlib or gzip). The beat that ends the stream carries eos. Takes one checksum beat per segment.
// Handshakes: seg, tokens, cks and stream open valid/ready; E1 loads when pipe_en_i is high.
// Latency: one cycle from a token beat taken to E1.
module amp_enc_ctrl
  import amp_pkg::*;
#(
  parameter  int unsigned N_TOK      = SRV_CLANE_BYTES,
  parameter  int unsigned CWIN_BYTES = SRV_CWIN_BYTES,
  localparam int unsigned CNT_W      = $clog2(N_TOK + 1),
  localparam int unsigned CTL_W      = 96,                 // control beat payload bits
  localparam int unsigned CBITS_W    = 7                   // control beat length, 0 .. 96
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // Segment command
  input  logic                      seg_valid_i,
  output logic                      seg_ready_o,
  input  seg_cmd_t                  seg_cmd_i,
  // Token beats (from the input skid buffer)
  input  logic                      t_valid_i,
  output logic                      t_ready_o,
  input  token_t   [     N_TOK-1:0] t_tok_i,
  input  logic     [     CNT_W-1:0] t_count_i,
  input  logic                      t_eob_i,
  input  logic                      t_last_i,
  // Checksums of the segment
  input  logic                      cks_valid_i,
  output logic                      cks_ready_o,
  input  logic     [          31:0] cks_crc32_i,
  input  logic     [          31:0] cks_adler32_i,
  input  logic     [          31:0] cks_isize_i,
  // Stream open (write DMA)
  output logic                      open_valid_o,
  input  logic                      open_ready_i,
  output logic     [AXI_ADDR_W-1:0] open_addr_o,
  output logic     [     LEN_W-1:0] open_cap_o,
  output logic     [     TAG_W-1:0] open_tag_o,
  // The status queue has room for one more stream
  input  logic                      sq_room_i,
  // Pipeline enable and stage E1
  input  logic                      pipe_en_i,
  output logic                      e1_valid_o,
  output logic                      e1_ctl_o,       // control beat (payload in e1_data_o)
  output token_t   [     N_TOK-1:0] e1_tok_o,
  output logic     [     CNT_W-1:0] e1_count_o,
  output logic                      e1_hdr_o,       // block header before the first token
  output logic                      e1_eob_o,       // end-of-block after the last token
  output logic                      e1_align_o,     // zero bits to the byte boundary after
  output logic                      e1_eos_o,       // last beat of the stream
  output logic     [     CTL_W-1:0] e1_data_o,
  output logic     [   CBITS_W-1:0] e1_bits_o
);
  typedef enum logic [2:0] {
    ENC_IDLE    = 3'd0,
    ENC_OPEN    = 3'd1,
    ENC_HDR     = 3'd2,
    ENC_TOK     = 3'd3,
    ENC_END     = 3'd4,
    ENC_STORED  = 3'd5,
    ENC_TRAILER = 3'd6,
    ENC_CKS     = 3'd7
  } enc_state_e;

  // zlib header (RFC 1950): CMF and, per level, FLG with FCHECK; constants of the configuration.
  localparam int unsigned CINFO = $clog2(CWIN_BYTES) - 8;
  localparam logic [7:0] ZLIB_CMF = 8'((CINFO << 4) | 8);

  function automatic logic [7:0] zlib_flg(input int unsigned flevel);
    int unsigned base;
    base = flevel << 6;
    return 8'(base + (31 - ((32'(ZLIB_CMF) * 256 + base) % 31)) % 31);
  endfunction

  localparam logic [7:0] ZLIB_FLG_FAST = zlib_flg(1);
  localparam logic [7:0] ZLIB_FLG_DEFAULT = zlib_flg(2);
  // gzip header (RFC 1952): ID1 1F, ID2 8B, CM 08 (deflate), FLG 00; MTIME 0; XFL; OS FF.
  localparam logic [31:0] GZIP_ID_CM_FLG = 32'h0008_8B1F;
  localparam logic [31:0] GZIP_MTIME = 32'h0;
  localparam logic [7:0] GZIP_OS_UNKNOWN = 8'hFF;
  localparam logic [7:0] GZIP_XFL_FAST = 8'd4;
  localparam logic [7:0] GZIP_XFL_DEFAULT = 8'd0;
  // Segment end: BFINAL, BTYPE (and EOB for the final block), from the least significant bit.
  localparam logic [CTL_W-1:0] END_LAST_BITS = CTL_W'(3);  // BFINAL 1, BTYPE 01, EOB
  localparam logic [CBITS_W-1:0] END_LAST_LEN = CBITS_W'(10);
  localparam logic [CBITS_W-1:0] END_MID_LEN = CBITS_W'(3);  // BFINAL 0, BTYPE 00
  localparam logic [CTL_W-1:0] STORED_EMPTY = CTL_W'(32'hFFFF_0000);  // bytes 00 00 FF FF
  localparam logic [CBITS_W-1:0] STORED_LEN = CBITS_W'(32);
  localparam logic [CBITS_W-1:0] ZLIB_HDR_LEN = CBITS_W'(16);
  localparam logic [CBITS_W-1:0] GZIP_HDR_LEN = CBITS_W'(80);
  localparam logic [CBITS_W-1:0] ZLIB_TRL_LEN = CBITS_W'(32);  // Adler-32
  localparam logic [CBITS_W-1:0] GZIP_TRL_LEN = CBITS_W'(64);  // CRC-32, ISIZE

  enc_state_e                  state_q;
  enc_state_e                  state_d;
  logic       [     TAG_W-1:0] tag_q;
  logic       [           1:0] fmt_q;
  logic       [           1:0] level_q;
  logic                        first_seg_q;
  logic                        last_seg_q;
  logic       [AXI_ADDR_W-1:0] dst_addr_q;
  logic       [     LEN_W-1:0] dst_cap_q;
  logic                        blk_open_q;  // a block has had tokens and no eob yet
  logic                        cks_have_q;
  logic       [          31:0] crc32_q;
  logic       [          31:0] adler32_q;
  logic       [          31:0] isize_q;
  logic                        seg_fire;
  logic                        open_fire;
  logic                        cks_fire;
  logic                        t_fire;
  logic                        fmt_zlib;
  logic                        fmt_gzip;
  logic                        level_fast;
  logic                        tok_hdr;
  logic                        tok_eob;
  // E1 contents
  logic                        issue;
  logic                        beat_ctl;
  logic                        beat_align;
  logic                        beat_eos;
  logic       [     CTL_W-1:0] beat_data;
  logic       [   CBITS_W-1:0] beat_bits;

  assign fmt_zlib = (fmt_q == FMT_ZLIB);
  assign fmt_gzip = (fmt_q == FMT_GZIP);
  assign level_fast = (level_q == LVL_FAST);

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
  assign t_ready_o = (state_q == ENC_TOK) && pipe_en_i;
  assign t_fire = t_valid_i && t_ready_o;
  assign cks_ready_o = (state_q != ENC_IDLE) && !cks_have_q;
  assign cks_fire = cks_valid_i && cks_ready_o;

  // Block framing of a token beat: a block opens with its first token and closes on eob; a
  // final beat closes an open block in any case.
  assign tok_hdr = (t_count_i != '0) && !blk_open_q;
  assign tok_eob = (t_eob_i || t_last_i) && (blk_open_q || (t_count_i != '0));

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
        if (t_fire && t_last_i) begin
          state_d = ENC_END;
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
      tag_q       <= seg_cmd_i.tag;
      fmt_q       <= seg_cmd_i.fmt;
      level_q     <= seg_cmd_i.level;
      first_seg_q <= seg_cmd_i.first_seg;
      last_seg_q  <= seg_cmd_i.last_seg;
      dst_addr_q  <= seg_cmd_i.dst_addr[AXI_ADDR_W-1:0];
      dst_cap_q   <= seg_cmd_i.dst_cap;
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
        if (fmt_zlib) begin
          beat_data = CTL_W'({level_fast ? ZLIB_FLG_FAST : ZLIB_FLG_DEFAULT, ZLIB_CMF});
          beat_bits = ZLIB_HDR_LEN;
        end else begin
          // First byte in the least significant bits.
          beat_data = CTL_W'({
            GZIP_OS_UNKNOWN,
            level_fast ? GZIP_XFL_FAST : GZIP_XFL_DEFAULT,
            GZIP_MTIME,
            GZIP_ID_CM_FLG
          });
          beat_bits = GZIP_HDR_LEN;
        end
      end
      ENC_TOK: begin
        issue    = t_valid_i;
        beat_ctl = 1'b0;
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
      e1_hdr_o   <= !beat_ctl && tok_hdr;
      e1_eob_o   <= !beat_ctl && tok_eob;
      e1_align_o <= beat_align;
      e1_eos_o   <= beat_eos;
      e1_data_o  <= beat_data;
      e1_bits_o  <= beat_bits;
    end
  end
endmodule : amp_enc_ctrl
