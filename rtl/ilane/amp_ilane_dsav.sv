// amp_ilane_dsav: decoder state for the context record at the point where a job's decoding
// ends: the phase the stream continues with (from the decoder's place, src_i), the fields of
// that phase (framing state, stored remainder, dynamic header counts and code-length code,
// pending length), the residue (the window's first 32 bits and the bit count) and the gzip FLG
// byte. Fields outside their phase are zero; phase END carries only the FLG byte.
// Combinational; the decoder registers it when it enters its end state. No handshake.
module amp_ilane_dsav
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  sav_src_e                     src_i,
  input  logic       [       1:0]      fmt_i,
  // Window
  input  logic       [      31:0]      bits_i,
  input  logic       [       5:0]      cnt_i,        // bits in the window (below 32 here)
  // Block decoder
  input  logic                         bfinal_i,
  input  logic                         dyn_i,
  input  logic                         want_dist_i,
  input  logic       [       8:0]      len_i,
  input  logic       [      15:0]      srem_i,
  // Framing parser
  input  logic       [       4:0]      fr_state_i,
  input  logic       [      15:0]      fr_cnt_i,
  input  logic       [      31:0]      fr_crc_i,
  input  logic       [       7:0]      fr_flg_i,
  input  logic                         fr_ended_i,   // the trailer was read in full
  // Dynamic header decoder
  input  phase_e                       dh_phase_i,
  input  logic       [       8:0]      hlit_i,
  input  logic       [       5:0]      hdist_i,
  input  logic       [       4:0]      hclen_i,
  input  logic       [       8:0]      n_read_i,
  input  logic       [       3:0]      prev_len_i,
  input  logic       [NCLSYM-1:0][2:0] cl_len_i,
  // State for the record
  output ctx_state_t                   sav_o
);
  always_comb begin
    sav_o             = '0;
    sav_o.residue     = bits_i;
    sav_o.residue_cnt = cnt_i;
    case (src_i)
      SV_HDR: begin
        sav_o.phase     = PH_STREAM_HDR;
        sav_o.hdr_state = fr_state_i;
        sav_o.hdr_cnt   = fr_cnt_i;
        sav_o.hdr_crc   = (fmt_i == FMT_GZIP) ? fr_crc_i : 32'h0;
      end
      SV_BHDR: sav_o.phase = PH_BLOCK_HDR;
      SV_SLEN: begin
        sav_o.phase  = PH_STORED_LEN;
        sav_o.bfinal = bfinal_i;
      end
      SV_SCOPY: begin
        sav_o.phase      = PH_STORED_DATA;
        sav_o.bfinal     = bfinal_i;
        sav_o.stored_rem = srem_i;
      end
      SV_DYN: begin
        sav_o.phase  = dh_phase_i;
        sav_o.bfinal = bfinal_i;
        sav_o.dyn    = 1'b1;
        if (dh_phase_i != PH_DYN_COUNTS) begin
          sav_o.hlit   = hlit_i;
          sav_o.hdist  = hdist_i;
          sav_o.hclen  = hclen_i;
          sav_o.cl_len = cl_len_i;
        end
        sav_o.n_read   = n_read_i;
        sav_o.prev_len = ((dh_phase_i == PH_DYN_LENS) && (n_read_i != '0)) ? prev_len_i : 4'd0;
      end
      SV_HUFF: begin
        sav_o.phase    = PH_HUFF;
        sav_o.bfinal   = bfinal_i;
        sav_o.dyn      = dyn_i;
        sav_o.pend     = want_dist_i;
        sav_o.pend_len = want_dist_i ? len_i : 9'd0;
        if (dyn_i) begin
          sav_o.hlit  = hlit_i;
          sav_o.hdist = hdist_i;
          sav_o.hclen = hclen_i;
        end
      end
      SV_TRL: begin
        sav_o.phase     = fr_ended_i ? PH_END : PH_TRAILER;
        sav_o.hdr_state = fr_state_i;
      end
      default: sav_o.phase = PH_END;
    endcase
    if (sav_o.phase == PH_END) begin
      sav_o       = '0;
      sav_o.phase = PH_END;
    end
    // The gzip FLG byte stays from its read to the end of the stream (0 before and for zlib
    // and raw streams: the parser clears it at the start of a stream).
    sav_o.gz_flg = fr_flg_i;
  end
endmodule : amp_ilane_dsav
