// amp_ilane_frame: zlib / gzip header and trailer parser of the inflate lane, run by the block
// decoder on the bit reader's window. hdr_start_i: parse the header of fmt_i (raw: done at
// once); hdr_done_o pulses when the blocks may start. trl_start_i (after the final block): align
// to a byte and read the trailer. A verdict (header error, truncation, read error, or the end of
// the trailer with the values to compare) pulses end_o with end_rec_o. One byte (gzip header),
// two bytes (zlib header, HCRC) or four bytes (trailer fields) per cycle; the gzip header CRC
// runs 8 bits per cycle. cons_o is the consumption in bits in this cycle (registers only).
// A field cut by the end of a source that is not the stream's last (last_i low) gives a
// suspend record and keeps the state (state_o, flg_o, cnt_o, crc_o in the context record's
// encoding), unless the source ended with a read error (err_i): then, last or not, the cut is
// the read error; a restore (rs_valid_i) starts at the header or trailer field of a record.
// zlib FDICT: DICTID (32 bits) against the stream's preset dictionary on rs_i (dict_len,
// dict_id, valid for every job: the lane loads the dictionary before the decoder starts).
module amp_ilane_frame
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    clr_i,
  // Control from the block decoder
  input  logic       [       1:0] fmt_i,
  input  logic                    last_i,
  input  logic                    hdr_start_i,
  input  logic                    trl_start_i,
  input  logic                    rs_valid_i,
  input  ctx_state_t              rs_i,
  output logic                    hdr_done_o,
  // Bit reader window
  input  logic       [      31:0] bits_i,
  input  logic       [BCNT_W-1:0] bcnt_i,
  input  logic                    end_i,
  input  logic                    err_i,
  input  logic       [       1:0] resp_i,
  input  logic       [ POS_W-1:0] pos_i,
  output logic       [       5:0] cons_o,
  // Verdict
  output logic                    end_o,
  output dec_end_t                end_rec_o,
  // State for the context save
  output logic       [       4:0] state_o,
  output logic       [       7:0] flg_o,
  output logic       [      15:0] cnt_o,
  output logic       [      31:0] crc_o
);
  typedef enum logic [4:0] {
    R_IDLE,
    R_ZLIB,
    R_ZDICT,
    R_GID1,
    R_GID2,
    R_GCM,
    R_GFLG,
    R_GSKIP,
    R_GXLEN0,
    R_GXLEN1,
    R_GEXTRA,
    R_GNAME,
    R_GCOMM,
    R_GHCRC,
    R_HDONE,
    R_TALIGN,
    R_TZLIB,
    R_TCRC,
    R_TISIZE,
    R_HALT
  } fr_state_e;

  localparam logic [7:0] GZ_FHCRC = 8'h02;
  localparam logic [7:0] GZ_FEXTRA = 8'h04;
  localparam logic [7:0] GZ_FNAME = 8'h08;
  localparam logic [7:0] GZ_FCOMMENT = 8'h10;
  localparam logic [7:0] GZ_FRSVD = 8'hE0;

  fr_state_e              state_q;
  fr_state_e              state_d;
  logic      [       7:0] flg_q;
  logic      [      15:0] cnt_q;
  logic      [      15:0] cnt_d;
  logic      [      31:0] hcrc_q;
  logic      [      31:0] crc_exp_q;
  logic      [ POS_W-1:0] crc_off_q;
  logic      [       7:0] byte0;
  logic      [BCNT_W-1:0] need;
  logic                   starve;
  logic                   wait_bits;
  logic                   hcrc_upd;
  logic                   fail;
  logic      [       7:0] fail_st;
  logic      [       7:0] fail_err;
  logic      [ POS_W-1:0] fail_off;
  logic                   fin;
  logic                   susp;
  logic                   crc_here_q;
  fr_state_e              rs_state;
  dec_end_t               fin_rec;
  logic      [       2:0] pad_bits;
  logic      [      15:0] z_word;
  logic      [       6:0] z_sum;
  logic      [       5:0] z_fold;
  logic                   z_bad_cm;
  logic                   z_bad_fchk;
  logic      [      31:0] z_dictid;

  // CRC-32 (reflected) of one byte.
  function automatic logic [31:0] crc32_byte(input logic [31:0] c, input logic [7:0] b);
    logic [31:0] r;
    r = c ^ {24'h0, b};
    for (int unsigned i = 0; i < 8; i++) begin
      r = (r >> 1) ^ (r[0] ? 32'hEDB8_8320 : 32'h0);
    end
    return r;
  endfunction

  assign byte0 = bits_i[7:0];
  // Bits to the next byte boundary, in three bits (the subtraction wraps at 8).
  assign pad_bits = 3'd0 - pos_i[2:0];

  // zlib: CMF * 256 + FLG mod 31 by 5-bit digit sums (2^5 = 1 mod 31), no modulo operator.
  // CMF is the first byte (bits 7:0 of the window), FLG the second.
  assign z_word = {bits_i[7:0], bits_i[15:8]};
  assign z_sum = 7'(z_word[4:0]) + 7'(z_word[9:5]) + 7'(z_word[14:10]) + 7'(z_word[15]);
  assign z_fold = 6'(z_sum[4:0]) + 6'(z_sum[6:5]);
  assign z_bad_cm = (bits_i[3:0] != 4'd8) | (bits_i[7:4] > 4'd7);
  assign z_bad_fchk = (z_fold != 6'd0) & (z_fold != 6'd31);
  // DICTID, most significant byte first.
  assign z_dictid = {bits_i[7:0], bits_i[15:8], bits_i[23:16], bits_i[31:24]};

  // Bits the current state needs.
  always_comb begin
    case (state_q)
      R_ZLIB, R_GHCRC: need = BCNT_W'(16);
      R_ZDICT, R_TZLIB, R_TCRC, R_TISIZE: need = BCNT_W'(32);
      R_IDLE, R_HDONE, R_TALIGN, R_HALT: need = '0;
      R_GEXTRA: need = (cnt_q == '0) ? '0 : BCNT_W'(8);
      default: need = BCNT_W'(8);
    endcase
  end

  assign starve = (bcnt_i < need);
  assign wait_bits = starve & ~end_i;

  // State transitions, consumption and failures.
  always_comb begin
    state_d  = state_q;
    cnt_d    = cnt_q;
    cons_o   = '0;
    hcrc_upd = 1'b0;
    fail     = 1'b0;
    fail_st  = ST_DATA_ERR;
    fail_err = ERR_TRUNCATED;
    fail_off = pos_i + POS_W'(bcnt_i);
    fin      = 1'b0;
    susp     = 1'b0;
    // A source that ended with a read error (err_i) is never a suspend point, last or not: the
    // cut becomes the read error below (ISIZE: through the trailer's record, so that a CRC
    // field read in this job is still compared; zlib header: whatever byte 0 holds).
    if (starve && end_i && !last_i && !err_i) begin
      susp = 1'b1;
    end else if (starve && end_i && ((state_q != R_ZLIB) || err_i) && (state_q != R_TISIZE)) begin
      fail = 1'b1;
    end else if (!wait_bits) begin
      case (state_q)
        R_ZLIB: begin
          if (starve) begin
            fail = 1'b1;
            if ((bcnt_i >= BCNT_W'(8)) && z_bad_cm) begin
              fail_err = ERR_BAD_ZLIB_HDR;
              fail_off = '0;
            end
          end else if (z_bad_cm || z_bad_fchk) begin
            fail     = 1'b1;
            fail_err = ERR_BAD_ZLIB_HDR;
            fail_off = '0;
          end else begin
            // FDICT (FLG bit 5): DICTID follows.
            cons_o  = 6'd16;
            state_d = bits_i[13] ? R_ZDICT : R_HDONE;
          end
        end
        R_ZDICT: begin
          if (rs_i.dict_len == '0) begin
            fail     = 1'b1;
            fail_err = ERR_DICT_MISSING;
            fail_off = pos_i;
          end else if (z_dictid != rs_i.dict_id) begin
            fail     = 1'b1;
            fail_err = ERR_DICT_MISMATCH;
            fail_off = pos_i;
          end else begin
            cons_o  = 6'd32;
            state_d = R_HDONE;
          end
        end
        R_GID1, R_GID2, R_GCM: begin
          if (byte0 != ((state_q == R_GID1) ? 8'h1F : (state_q == R_GID2) ? 8'h8B : 8'h08)) begin
            fail     = 1'b1;
            fail_err = ERR_BAD_GZIP_HDR;
            fail_off = pos_i;
          end else begin
            cons_o   = 6'd8;
            hcrc_upd = 1'b1;
            state_d  = (state_q == R_GID1) ? R_GID2 : (state_q == R_GID2) ? R_GCM : R_GFLG;
          end
        end
        R_GFLG: begin
          if ((byte0 & GZ_FRSVD) != 8'h00) begin
            fail     = 1'b1;
            fail_err = ERR_BAD_GZIP_HDR;
            fail_off = pos_i;
          end else begin
            cons_o   = 6'd8;
            hcrc_upd = 1'b1;
            cnt_d    = 16'd5;
            state_d  = R_GSKIP;
          end
        end
        R_GSKIP: begin
          cons_o   = 6'd8;
          hcrc_upd = 1'b1;
          cnt_d    = cnt_q - 1'b1;
          if (cnt_q == '0) begin
            state_d = ((flg_q & GZ_FEXTRA) != 0) ? R_GXLEN0 : ((flg_q & GZ_FNAME) != 0) ? R_GNAME :
                ((flg_q & GZ_FCOMMENT) != 0) ? R_GCOMM : ((flg_q & GZ_FHCRC) != 0) ? R_GHCRC :
                R_HDONE;
          end
        end
        R_GXLEN0: begin
          cons_o   = 6'd8;
          hcrc_upd = 1'b1;
          cnt_d    = {8'h00, byte0};
          state_d  = R_GXLEN1;
        end
        R_GXLEN1: begin
          cons_o   = 6'd8;
          hcrc_upd = 1'b1;
          cnt_d    = {byte0, cnt_q[7:0]};
          state_d  = R_GEXTRA;
        end
        R_GEXTRA: begin
          if (cnt_q == '0) begin
            state_d = ((flg_q & GZ_FNAME) != 0) ? R_GNAME : ((flg_q & GZ_FCOMMENT) != 0) ? R_GCOMM :
                ((flg_q & GZ_FHCRC) != 0) ? R_GHCRC : R_HDONE;
          end else begin
            cons_o   = 6'd8;
            hcrc_upd = 1'b1;
            cnt_d    = cnt_q - 1'b1;
          end
        end
        R_GNAME, R_GCOMM: begin
          cons_o   = 6'd8;
          hcrc_upd = 1'b1;
          if (byte0 == 8'h00) begin
            if ((state_q == R_GNAME) && ((flg_q & GZ_FCOMMENT) != 0)) begin
              state_d = R_GCOMM;
            end else begin
              state_d = ((flg_q & GZ_FHCRC) != 0) ? R_GHCRC : R_HDONE;
            end
          end
        end
        R_GHCRC: begin
          if (bits_i[15:0] != ~hcrc_q[15:0]) begin
            fail     = 1'b1;
            fail_err = ERR_GZIP_HCRC;
            fail_off = pos_i;
          end else begin
            cons_o  = 6'd16;
            state_d = R_HDONE;
          end
        end
        R_HDONE: state_d = R_HALT;
        R_TALIGN: begin
          cons_o  = 6'(pad_bits);
          state_d = (fmt_i == FMT_ZLIB) ? R_TZLIB : (fmt_i == FMT_GZIP) ? R_TCRC : R_HALT;
          fin     = (fmt_i != FMT_ZLIB) && (fmt_i != FMT_GZIP);
        end
        R_TZLIB: begin
          cons_o  = 6'd32;
          fin     = 1'b1;
          state_d = R_HALT;
        end
        R_TCRC: begin
          cons_o  = 6'd32;
          state_d = R_TISIZE;
        end
        R_TISIZE: begin
          cons_o  = starve ? 6'd0 : 6'd32;
          fin     = 1'b1;
          state_d = R_HALT;
        end
        default: ;
      endcase
    end
    if (fail) begin
      state_d = R_HALT;
      cons_o  = '0;
    end
    if (fail && err_i && (fail_err == ERR_TRUNCATED)) begin
      fail_st  = ST_AXI_RD_ERR;
      fail_err = (resp_i == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
      fail_off = '0;
    end
  end

  // Record of a completed trailer (or of a raw stream's end).
  always_comb begin
    fin_rec = '0;
    fin_rec.status = ST_OK;
    fin_rec.err = ERR_NONE;
    fin_rec.ended = 1'b1;
    // Bytes up to the end of the field that completes the stream (from registers only).
    fin_rec.consumed = SBYTE_W'((pos_i + ((state_q == R_TALIGN) ? POS_W'(pad_bits) :
                                          POS_W'(32))) >> 3);
    case (state_q)
      R_TZLIB: begin
        fin_rec.chk_cks = 1'b1;
        fin_rec.cks_exp = {bits_i[7:0], bits_i[15:8], bits_i[23:16], bits_i[31:24]};
        fin_rec.cks_off = pos_i;
      end
      R_TISIZE: begin
        // The CRC field is compared in the job that read it.
        fin_rec.chk_cks = crc_here_q;
        fin_rec.cks_exp = crc_exp_q;
        fin_rec.cks_off = crc_off_q;
        if (starve) begin
          fin_rec.ended    = 1'b0;
          fin_rec.status   = ST_DATA_ERR;
          fin_rec.err      = ERR_TRUNCATED;
          fin_rec.off      = pos_i + POS_W'(bcnt_i);
          fin_rec.consumed = SBYTE_W'((pos_i + POS_W'(bcnt_i)) >> 3);
          if (err_i) begin
            fin_rec.status = ST_AXI_RD_ERR;
            fin_rec.err    = (resp_i == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
            fin_rec.off    = '0;
          end
        end else begin
          fin_rec.chk_isize = 1'b1;
          fin_rec.isize_exp = bits_i;
          fin_rec.isize_off = pos_i;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    end_o     = fail | fin | susp;
    end_rec_o = fin_rec;
    if (susp) begin
      // Suspended: a trailer CRC read in this job is still compared.
      end_rec_o          = '0;
      end_rec_o.status   = ST_OK;
      end_rec_o.susp     = 1'b1;
      end_rec_o.consumed = SBYTE_W'((pos_i + POS_W'(bcnt_i)) >> 3);
      end_rec_o.chk_cks  = (state_q == R_TISIZE) & crc_here_q;
      end_rec_o.cks_exp  = crc_exp_q;
      end_rec_o.cks_off  = crc_off_q;
    end else if (fail) begin
      end_rec_o          = '0;
      end_rec_o.status   = fail_st;
      end_rec_o.err      = fail_err;
      end_rec_o.off      = fail_off;
      end_rec_o.consumed = SBYTE_W'(fail_off >> 3);
    end
  end

  // Context record encoding of the field that comes next.
  always_comb begin
    case (state_q)
      R_GID2:   state_o = 5'd1;
      R_GCM:    state_o = 5'd2;
      R_GFLG:   state_o = 5'd3;
      R_GSKIP:  state_o = 5'd4;
      R_GXLEN0: state_o = 5'd5;
      R_GXLEN1: state_o = 5'd6;
      R_GEXTRA: state_o = 5'd7;
      R_GNAME:  state_o = 5'd8;
      R_GCOMM:  state_o = 5'd9;
      R_GHCRC:  state_o = 5'd10;
      R_ZDICT:  state_o = HS_ZDICT;
      R_TZLIB:  state_o = 5'd16;
      R_TCRC:   state_o = 5'd17;
      R_TISIZE: state_o = 5'd18;
      default:  state_o = 5'd0;
    endcase
    case (state_q)
      R_GSKIP:  cnt_o = cnt_q + 16'd1;
      R_GXLEN1: cnt_o = {8'h00, cnt_q[7:0]};
      R_GEXTRA: cnt_o = cnt_q;
      default:  cnt_o = '0;
    endcase
  end

  assign flg_o = flg_q;
  assign crc_o = ~hcrc_q;

  always_comb begin
    case (rs_i.hdr_state)
      5'd0:    rs_state = (fmt_i == FMT_ZLIB) ? R_ZLIB : R_GID1;
      5'd1:    rs_state = R_GID2;
      5'd2:    rs_state = R_GCM;
      5'd3:    rs_state = R_GFLG;
      5'd4:    rs_state = R_GSKIP;
      5'd5:    rs_state = R_GXLEN0;
      5'd6:    rs_state = R_GXLEN1;
      5'd7:    rs_state = R_GEXTRA;
      5'd8:    rs_state = R_GNAME;
      5'd9:    rs_state = R_GCOMM;
      5'd10:   rs_state = R_GHCRC;
      HS_ZDICT: rs_state = (fmt_i == FMT_ZLIB) ? R_ZDICT : R_HALT;
      5'd16:   rs_state = R_TZLIB;
      5'd17:   rs_state = R_TCRC;
      5'd18:   rs_state = R_TISIZE;
      default: rs_state = R_HALT;
    endcase
    if ((rs_i.phase != PH_STREAM_HDR) && (rs_i.phase != PH_TRAILER)) begin
      rs_state = R_HALT;
    end
  end

  assign hdr_done_o = (state_q == R_HDONE);

  // Control registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      state_q <= R_IDLE;
    end else if (rs_valid_i) begin
      state_q <= rs_state;
    end else if (hdr_start_i) begin
      state_q <= (fmt_i == FMT_ZLIB) ? R_ZLIB : (fmt_i == FMT_GZIP) ? R_GID1 : R_HDONE;
    end else if (trl_start_i) begin
      state_q <= R_TALIGN;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i || hdr_start_i || rs_valid_i) begin
      crc_here_q <= 1'b0;
    end else if ((state_q == R_TCRC) && (cons_o != '0)) begin
      crc_here_q <= 1'b1;
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (rs_valid_i) begin
      hcrc_q <= ~rs_i.hdr_crc;
      flg_q  <= rs_i.gz_flg;
      cnt_q  <= (rs_i.hdr_state == 5'd4) ? (rs_i.hdr_cnt - 16'd1) : rs_i.hdr_cnt;
    end else begin
      if (hdr_start_i) begin
        hcrc_q <= 32'hFFFF_FFFF;
      end else if (hcrc_upd) begin
        hcrc_q <= crc32_byte(hcrc_q, byte0);
      end
      if (hdr_start_i) begin
        flg_q <= 8'h00;
      end else if (state_q == R_GFLG) begin
        flg_q <= byte0;
      end
      cnt_q <= cnt_d;
    end
    if (state_q == R_TCRC) begin
      crc_exp_q <= bits_i;
      crc_off_q <= pos_i;
    end
  end
endmodule : amp_ilane_frame
