// amp_enc: encoder and bit packer of one compression lane.
// Codes up to N_TOK tokens per cycle with the fixed Huffman code (RFC 1951, section 3.2.6) or
// the block's dynamic code from the table builder (htb: type, tables, header), writes stored
// blocks from a source re-read (src_rd), concatenates the bits (merge tree: prefix sum of
// lengths, shift and OR, one level per stage), inserts block headers and end-of-block codes, the
// segment end, the zlib or gzip header on the first segment and the trailer on the last, writes
// the bytes to a write DMA port (full DATA_BYTES beats but the last), stops output early once
// the capacity is reached (dat_full), and reports the segment done after the write status.
// Halt (amp_enc_halt): no block starts at a block boundary while halt is high; stopped when idle
// or held there; dbg_code reads the last dynamic block's code table while stopped.
// Handshakes: valid/ready on seg, tok, cks, htb, src_rd, wr and done; registered ready on tok
// and registered valid on wr data, a registered ready between packer and accumulator (skid
// buffers). Throughput: one token beat and one output beat per cycle. Latency: a token beat's
// bits are in the accumulator 6 + log2(N_TOK) cycles after the beat is taken; a full output
// beat is on wr the cycle after the accumulator holds it.
module amp_enc
  import amp_pkg::*;
#(
  parameter int unsigned N_TOK      = SRV_CLANE_BYTES,     // tokens per beat
  parameter int unsigned DATA_BYTES = SRV_AXI_DATA_W / 8,  // write port bytes per beat
  parameter int unsigned CWIN_BYTES = SRV_CWIN_BYTES       // compression window (zlib CINFO)
) (
  input logic             clk_i,
  input logic             rst_ni,
  // Segment command from the segment scheduler
        amp_seg_if.dst    seg,
  // Tokens with block ends from the token buffer
        amp_tok_if.dst    tok,
  // Checksums of the segment's bytes (trailer of the last segment)
        amp_cks_if.dst    cks,
  // Table builder results (block type, code table, header) of this lane
        amp_htb_if.enc    htb,
  // Source re-read of stored blocks (read DMA requester port)
        amp_rd_if.req     src_rd,
  // Write DMA writer port
        amp_wr_if.wr      wr,
  // Segment done to the segment scheduler
        amp_done_if.src   done,
  // Block-boundary halt from the debug unit
        amp_halt_if.unit  halt,
  // Debug reads of the code table (target CODE)
        amp_dbgrd_if.unit dbg_code
);
  localparam int unsigned CNT_W = $clog2(N_TOK + 1);
  localparam int unsigned OCNT_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned OUT_W = DATA_BYTES * 8;
  localparam int unsigned TIN_W = N_TOK * TOKEN_W + CNT_W + 3;
  localparam int unsigned TOUT_W = OUT_W + OCNT_W + 1;
  localparam int unsigned CTL_W = N_TOK * 32;
  localparam int unsigned CBITS_W = $clog2(CTL_W + 1);
  localparam int unsigned V_W = N_TOK * 48;
  localparam int unsigned VLEN_W = $clog2(V_W + 8);
  localparam int unsigned MRG_W = V_W + VLEN_W + 2;  // merged beat: value, length, align, eos
  localparam int unsigned ENT_W = MAX_CODE_LEN + 4;
  localparam int unsigned HWORD_W = 6;
  localparam int unsigned HBITS_W = 7;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if ((N_TOK != 4) && (N_TOK != 8)) begin : g_check_ntok
    $error("amp_enc: N_TOK must be 4 or 8");
  end
  if ((DATA_BYTES != 16) && (DATA_BYTES != 32)) begin : g_check_data_bytes
    $error("amp_enc: DATA_BYTES must be 16 or 32");
  end
  if ((CWIN_BYTES < 256) || (CWIN_BYTES > MAX_DISTANCE) ||
      ((CWIN_BYTES & (CWIN_BYTES - 1)) != 0)) begin : g_check_cwin
    $error("amp_enc: CWIN_BYTES must be a power of two, 256 .. 32768");
  end
  if (N_TOK * 4 < DATA_BYTES) begin : g_check_ctl
    $error("amp_enc: a control beat (N_TOK * 32 bits) must hold one read beat");
  end

  // Token input
  logic                                   t_valid;
  logic                                   t_ready;
  logic     [       TIN_W-1:0]            t_data;
  token_t   [       N_TOK-1:0]            t_tok;
  logic     [       CNT_W-1:0]            t_count;
  logic                                   t_eob;
  logic                                   t_cred;
  logic                                   t_last;
  // Halt
  logic                                   hold;
  logic                                   seq_idle;
  logic                                   seq_bnd;
  logic                                   seq_bnd_stay;
  logic                                   blk_start;
  logic                                   blk_end;
  // Table credit: a beat with eob of a block with a table credit was taken; that block's end
  // has not passed the sequencer
  logic                                   eob_wait_q;
  logic                                   skid_ready;
  logic                                   lk_busy;
  // Sequencer and E1
  seg_cmd_t                               seg_cmd;
  logic                                   sq_room;
  logic                                   pipe_en;
  logic                                   e1_valid;
  logic                                   e1_ctl;
  token_t   [       N_TOK-1:0]            e1_tok;
  logic     [       CNT_W-1:0]            e1_count;
  logic                                   e1_hdr;
  logic                                   e1_eob;
  logic                                   e1_align;
  logic                                   e1_eos;
  logic     [       CTL_W-1:0]            e1_data;
  logic     [     CBITS_W-1:0]            e1_bits;
  logic                                   e1_dyn;
  logic                                   e1_thalf;
  // Builder results, tables and byte count
  logic                                   bt_valid;
  logic     [             1:0]            bt_type;
  logic                                   bt_pop;
  logic                                   tbl_avail;
  logic                                   tbl_take;
  logic                                   tbl_free;
  logic     [     HWORD_W-1:0]            hdr_words;
  logic     [     HBITS_W-1:0]            hdr_lastbits;
  logic     [MAX_CODE_LEN-1:0]            eob_code;
  logic     [             3:0]            eob_len;
  logic                                   hdr_re;
  logic     [     HWORD_W-1:0]            hdr_word;
  logic     [            63:0]            hdr_rdata;
  logic                                   lk_re;
  logic                                   lk_half;
  logic     [       N_TOK-1:0][      8:0] lk_ll;
  logic     [       N_TOK-1:0][      4:0] lk_d;
  logic     [       N_TOK-1:0][ENT_W-1:0] lk_ll_data;
  logic     [       N_TOK-1:0][ENT_W-1:0] lk_d_data;
  logic                                   use_half;
  logic                                   cnt_seg;
  logic     [       LEN_W-1:0]            cnt_first;
  logic                                   cnt_beat;
  logic                                   cnt_end;
  logic                                   cnt_busy;
  logic     [            15:0]            cnt_bytes;
  logic     [       LEN_W-1:0]            cnt_src;
  logic                                   rd_err;
  logic     [             1:0]            rd_resp;
  // Early stop
  logic                                   stream_open_q;
  logic                                   drop_q;
  logic                                   drop_beat;
  logic                                   ovf_q;
  logic                                   acc_ready;
  logic                                   last_fire;
  // Merged beats from the packer
  logic                                   p_valid;
  logic                                   p_ready;
  logic     [         V_W-1:0]            p_val;
  logic     [      VLEN_W-1:0]            p_len;
  logic                                   p_align;
  logic                                   p_eos;
  logic     [       MRG_W-1:0]            p_data;
  // Merged beats into the accumulator
  logic     [       MRG_W-1:0]            v_data;
  logic                                   v_valid;
  logic     [         V_W-1:0]            v_val;
  logic     [      VLEN_W-1:0]            v_len;
  logic                                   v_align;
  logic                                   v_eos;
  logic                                   v_take;
  // Output beats
  logic                                   o_valid;
  logic                                   o_ready;
  logic     [       OUT_W-1:0]            o_data;
  logic     [      OCNT_W-1:0]            o_nbytes;
  logic                                   o_last;
  logic     [      TOUT_W-1:0]            wd_data;
  logic                                   open_fire;
  logic     [       TAG_W-1:0]            cks_tag;

  assign seg_cmd   = seg.cmd;
  // Checksums are taken in segment order; the tag serves the checker.
  assign cks_tag   = cks.tag;

  // ---------------------------------------------------------------------------------------------
  // Token input skid buffer (registered ready towards the token buffer). Table credit (table
  // builder page, "Table credit"): after a beat with eob of a block that requested a table
  // (cred) no beat is taken until that block has given back its type entry and table half
  // (blk_end, which only such blocks raise), so the token buffer counts the block as released
  // at the next handshake; a block without a table (huff = fixed) costs no cycle. At most one
  // block with a credit is between this handshake and its end. Both terms of tok.ready are
  // flops.
  // ---------------------------------------------------------------------------------------------
  assign tok.ready = skid_ready && !eob_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      eob_wait_q <= 1'b0;
    end else if (tok.valid && tok.ready && tok.eob && tok.cred) begin
      eob_wait_q <= 1'b1;
    end else if (blk_end) begin
      eob_wait_q <= 1'b0;
    end
  end

  amp_skid_buffer #(
    .WIDTH(TIN_W)
  ) u_tok_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (tok.valid && !eob_wait_q),
    .in_ready_o (skid_ready),
    .in_data_i  ({tok.last, tok.cred, tok.eob, tok.count, tok.tok}),
    .out_valid_o(t_valid),
    .out_ready_i(t_ready),
    .out_data_o (t_data)
  );

  assign {t_last, t_cred, t_eob, t_count, t_tok} = t_data;

  // ---------------------------------------------------------------------------------------------
  // Sequencer (E1)
  // ---------------------------------------------------------------------------------------------
  // The pipeline moves when its last stage is empty or the merged-beat skid buffer takes it:
  // p_ready is a flop, so the accumulator's take does not reach the stage enables.
  assign pipe_en = !p_valid || p_ready;
  assign open_fire = wr.open_valid && wr.open_ready;

  amp_enc_ctrl #(
    .N_TOK     (N_TOK),
    .CWIN_BYTES(CWIN_BYTES),
    .DATA_BYTES(DATA_BYTES)
  ) u_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .seg_valid_i        (seg.valid),
    .seg_ready_o        (seg.ready),
    .seg_cmd_i          (seg_cmd),
    .t_valid_i          (t_valid),
    .t_ready_o          (t_ready),
    .t_tok_i            (t_tok),
    .t_count_i          (t_count),
    .t_eob_i            (t_eob),
    .t_cred_i           (t_cred),
    .t_last_i           (t_last),
    .cks_valid_i        (cks.valid),
    .cks_ready_o        (cks.ready),
    .cks_crc32_i        (cks.crc32),
    .cks_adler32_i      (cks.adler32),
    .cks_isize_i        (cks.isize),
    .open_valid_o       (wr.open_valid),
    .open_ready_i       (wr.open_ready),
    .open_addr_o        (wr.open_addr),
    .open_cap_o         (wr.open_cap),
    .open_tag_o         (wr.open_tag),
    .sq_room_i          (sq_room),
    .drop_i             (drop_q),
    .hold_i             (hold),
    .idle_o             (seq_idle),
    .bnd_o              (seq_bnd),
    .bnd_stay_o         (seq_bnd_stay),
    .blk_start_o        (blk_start),
    .blk_end_o          (blk_end),
    .bt_valid_i         (bt_valid),
    .bt_type_i          (bt_type),
    .bt_pop_o           (bt_pop),
    .tbl_avail_i        (tbl_avail),
    .tbl_take_o         (tbl_take),
    .tbl_free_o         (tbl_free),
    .use_half_i         (use_half),
    .hdr_words_i        (hdr_words),
    .hdr_lastbits_i     (hdr_lastbits),
    .eob_code_i         (eob_code),
    .eob_len_i          (eob_len),
    .hdr_re_o           (hdr_re),
    .hdr_word_o         (hdr_word),
    .hdr_rdata_i        (hdr_rdata),
    .cnt_seg_o          (cnt_seg),
    .cnt_first_o        (cnt_first),
    .cnt_beat_o         (cnt_beat),
    .cnt_end_o          (cnt_end),
    .cnt_busy_i         (cnt_busy),
    .cnt_bytes_i        (cnt_bytes),
    .cnt_src_i          (cnt_src),
    .rd_cmd_valid_o     (src_rd.cmd_valid),
    .rd_cmd_ready_i     (src_rd.cmd_ready),
    .rd_cmd_addr_o      (src_rd.cmd_addr),
    .rd_cmd_len_o       (src_rd.cmd_len),
    .rd_cmd_tag_o       (src_rd.cmd_tag),
    .rd_cmd_gather_o    (src_rd.cmd_gather),
    .rd_cmd_gather_cnt_o(src_rd.cmd_gather_cnt),
    .rd_cmd_skip_o      (src_rd.cmd_skip),
    .rd_rsp_valid_i     (src_rd.rsp_valid),
    .rd_rsp_ready_o     (src_rd.rsp_ready),
    .rd_rsp_data_i      (src_rd.rsp_data),
    .rd_rsp_nbytes_i    (src_rd.rsp_nbytes),
    .rd_rsp_last_i      (src_rd.rsp_last),
    .rd_rsp_err_i       (src_rd.rsp_err),
    .rd_rsp_resp_i      (src_rd.rsp_resp),
    .rd_err_o           (rd_err),
    .rd_resp_o          (rd_resp),
    .pipe_en_i          (pipe_en),
    .e1_valid_o         (e1_valid),
    .e1_ctl_o           (e1_ctl),
    .e1_tok_o           (e1_tok),
    .e1_count_o         (e1_count),
    .e1_hdr_o           (e1_hdr),
    .e1_eob_o           (e1_eob),
    .e1_align_o         (e1_align),
    .e1_eos_o           (e1_eos),
    .e1_data_o          (e1_data),
    .e1_bits_o          (e1_bits),
    .e1_dyn_o           (e1_dyn),
    .e1_thalf_o         (e1_thalf)
  );

  // Halt at a block boundary: the sequencer starts no block while hold is high.
  amp_enc_halt u_halt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .halt       (halt),
    .idle_i     (seq_idle),
    .seg_fire_i (seg.valid && seg.ready),
    .bnd_i      (seq_bnd),
    .bnd_stay_i (seq_bnd_stay),
    .blk_start_i(blk_start),
    .hold_o     (hold)
  );

  // ---------------------------------------------------------------------------------------------
  // Builder results (types, code tables, headers) and block byte count
  // ---------------------------------------------------------------------------------------------
  amp_enc_tbl #(
    .N_TOK(N_TOK)
  ) u_tbl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .htb           (htb),
    .bt_valid_o    (bt_valid),
    .bt_type_o     (bt_type),
    .bt_pop_i      (bt_pop),
    .tbl_avail_o   (tbl_avail),
    .tbl_take_i    (tbl_take),
    .tbl_free_i    (tbl_free),
    .use_half_o    (use_half),
    .hdr_words_o   (hdr_words),
    .hdr_lastbits_o(hdr_lastbits),
    .eob_code_o    (eob_code),
    .eob_len_o     (eob_len),
    .hdr_re_i      (hdr_re),
    .hdr_word_i    (hdr_word),
    .hdr_rdata_o   (hdr_rdata),
    .lk_re_i       (lk_re),
    .lk_half_i     (lk_half),
    .lk_ll_i       (lk_ll),
    .lk_d_i        (lk_d),
    .lk_ll_o       (lk_ll_data),
    .lk_d_o        (lk_d_data),
    .dbg_ok_i      (halt.stopped && !lk_busy),
    .dbg           (dbg_code)
  );

  amp_enc_cnt #(
    .N_TOK(N_TOK)
  ) u_cnt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .seg_start_i(cnt_seg),
    .seg_first_i(cnt_first),
    .beat_i     (cnt_beat),
    .tok_i      (t_tok),
    .count_i    (t_count),
    .end_i      (cnt_end),
    .busy_o     (cnt_busy),
    .blk_bytes_o(cnt_bytes),
    .blk_src_o  (cnt_src)
  );

  // ---------------------------------------------------------------------------------------------
  // Code lookup and merge tree (E2 .. M)
  // ---------------------------------------------------------------------------------------------
  amp_enc_pack #(
    .N_TOK(N_TOK)
  ) u_pack (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pipe_en_i  (pipe_en),
    .e1_valid_i (e1_valid),
    .e1_ctl_i   (e1_ctl),
    .e1_tok_i   (e1_tok),
    .e1_count_i (e1_count),
    .e1_hdr_i   (e1_hdr),
    .e1_eob_i   (e1_eob),
    .e1_align_i (e1_align),
    .e1_eos_i   (e1_eos),
    .e1_data_i  (e1_data),
    .e1_bits_i  (e1_bits),
    .e1_dyn_i   (e1_dyn),
    .e1_thalf_i (e1_thalf),
    .lk_re_o    (lk_re),
    .lk_half_o  (lk_half),
    .lk_ll_o    (lk_ll),
    .lk_d_o     (lk_d),
    .lk_ll_i    (lk_ll_data),
    .lk_d_i     (lk_d_data),
    .lk_busy_o  (lk_busy),
    .out_valid_o(p_valid),
    .out_val_o  (p_val),
    .out_len_o  (p_len),
    .out_align_o(p_align),
    .out_eos_o  (p_eos)
  );

  // ---------------------------------------------------------------------------------------------
  // Merged-beat skid buffer (registered ready towards the packer): the accumulator's take, which
  // depends on its fill and flush state, ends here instead of stalling every packer stage, the
  // sequencer and the code table reads in the same cycle. Holds up to two merged beats.
  // ---------------------------------------------------------------------------------------------
  assign p_data = {p_eos, p_align, p_len, p_val};

  amp_skid_buffer #(
    .WIDTH(MRG_W)
  ) u_mrg_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (p_valid),
    .in_ready_o (p_ready),
    .in_data_i  (p_data),
    .out_valid_o(v_valid),
    .out_ready_i(v_take),
    .out_data_o (v_data)
  );

  assign {v_eos, v_align, v_len, v_val} = v_data;

  // ---------------------------------------------------------------------------------------------
  // Bit accumulator and output skid buffer
  // ---------------------------------------------------------------------------------------------
  amp_enc_acc #(
    .DATA_BYTES(DATA_BYTES),
    .V_W       (V_W),
    .VLEN_W    (VLEN_W)
  ) u_acc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_valid_i(v_valid),
    .in_take_o (v_take),
    .in_val_i  (v_val),
    .in_len_i  (v_len),
    .in_align_i(v_align),
    .in_eos_i  (v_eos),
    .o_valid_o (o_valid),
    .o_ready_i (acc_ready),
    .o_data_o  (o_data),
    .o_nbytes_o(o_nbytes),
    .o_last_o  (o_last)
  );

  // ---------------------------------------------------------------------------------------------
  // Early stop: once the stream has reached its capacity, its beats are dropped here, all but
  // the final one, which closes the stream (its bytes pass the capacity, so the DMA drops them
  // and flags the overflow).
  // ---------------------------------------------------------------------------------------------
  assign drop_beat = drop_q && o_valid && !o_last;
  assign acc_ready = o_ready || drop_beat;
  assign last_fire = wr.dat_valid && wr.dat_ready && wr.dat_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
      drop_q        <= 1'b0;
      ovf_q         <= 1'b0;
    end else begin
      if (open_fire) begin
        stream_open_q <= 1'b1;
      end else if (last_fire) begin
        stream_open_q <= 1'b0;
      end
      if (open_fire) begin
        drop_q <= 1'b0;
      end else if (stream_open_q && wr.dat_full) begin
        drop_q <= 1'b1;
      end
      if (open_fire) begin
        ovf_q <= 1'b0;
      end else if (drop_beat) begin
        ovf_q <= 1'b1;
      end
    end
  end

  amp_skid_buffer #(
    .WIDTH(TOUT_W)
  ) u_out_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (o_valid && !drop_beat),
    .in_ready_o (o_ready),
    .in_data_i  ({o_last, o_nbytes, o_data}),
    .out_valid_o(wr.dat_valid),
    .out_ready_i(wr.dat_ready),
    .out_data_o (wd_data)
  );

  assign {wr.dat_last, wr.dat_nbytes, wr.dat_data} = wd_data;

  // ---------------------------------------------------------------------------------------------
  // Write status and segment done
  // ---------------------------------------------------------------------------------------------
  amp_enc_sts u_sts (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (open_fire),
    .push_tag_i    (wr.open_tag),
    .room_o        (sq_room),
    .flag_push_i   (last_fire),
    .flag_rd_err_i (rd_err),
    .flag_rd_resp_i(rd_resp),
    .flag_drop_i   (ovf_q || drop_beat),
    .sts_valid_i   (wr.sts_valid),
    .sts_ready_o   (wr.sts_ready),
    .sts_bytes_i   (wr.sts_bytes),
    .sts_overflow_i(wr.sts_overflow),
    .sts_err_i     (wr.sts_err),
    .sts_resp_i    (wr.sts_resp),
    .done_valid_o  (done.valid),
    .done_ready_i  (done.ready),
    .done_tag_o    (done.tag),
    .done_result_o (done.result)
  );
  // Stored-block re-reads are never abandoned: every command's response is taken to its end.
  assign src_rd.abort = 1'b0;
endmodule : amp_enc
