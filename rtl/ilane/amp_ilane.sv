// amp_ilane: inflate lane. Runs one decompress job at a time (raw, zlib, gzip; stored, fixed
// and dynamic Huffman blocks; stateless or stateful; preset dictionaries; LZ4 blocks through
// amp_ilane_lz4 in place of amp_ilane_dec) as the decompression semantics page defines it: a
// context restore (not flag_first) or a history load of the preset dictionary, one source read,
// one output stream, a context save (not flag_last, OK), and one result on done after every
// write status returned. Data path: amp_ilane_inbuf -> amp_ilane_bitrd -> amp_ilane_dec (frame,
// dhdr, build, lut) or amp_ilane_lz4 -> command FIFO -> amp_ilane_copy -> amp_ilane_out (write
// port, checksum); amp_ilane_ctx (record, history load); amp_ilane_ckcomb (running checksums).
// Job control: IDLE (job.ready) -> RESTORE, or PEEK (zlib with a dictionary: a two-byte source
// read for FDICT) and LOAD (the dictionary load, no source read) -> RUN (source read from byte
// 0, write open) -> COMB (not first) -> CHECK -> SAVE -> ABORT (one-cycle rd.abort while source
// beats are to come) -> WAIT (ports idle) -> DONE. Read order: the source and context read ports
// never hold read credits together (a context read starts only with the source port idle, the
// source read only with the context port idle): the source's bursts drain only as the decoder
// runs, which waits for the restore or load. The input side is held cleared outside PEEK and
// RUN, the copy engine outside RESTORE .. SAVE.
// Abort (job_abort_i[tag]): the decoder stops, the read is aborted, the output ends with the
// bytes packed, the status is awaited; no save; done with ABORTED. Halt (amp_halt_if): the
// decoder waits before a block header; stopped while so held with the copy engine empty, or
// idle; history debug reads (amp_ilane_dbgrd) only while stopped. Handshakes: valid/ready.
module amp_ilane
  import amp_pkg::*;
  import amp_ilane_pkg::*;
#(
  parameter int unsigned DATA_BYTES = SRV_AXI_DATA_W / 8  // AXI bytes per beat
) (
  input logic clk_i,
  input logic rst_ni,
  // Decompress job from the queue manager
  amp_job_if.dst job,
  // Job result to the queue manager
  amp_done_if.src done,
  // Source reads (read DMA requester port)
  amp_rd_if.req rd,
  // Output stream (write DMA writer port)
  amp_wr_if.wr wr,
  // Context record restore (read DMA requester port) and save (write DMA writer port)
  amp_rd_if.req ctx_rd,
  amp_wr_if.wr ctx_wr,
  // Abort of job tag t (queue manager): high from the abort until done for t is taken
  input logic [DCACHE_ENTRIES-1:0] job_abort_i,
  // Block-boundary halt and history debug reads (debug and performance unit)
  amp_halt_if.unit halt,
  amp_dbgrd_if.unit dbg,
  // Events
  output logic [7:0] evt_out_bytes_o  // output bytes accepted in this cycle
);
  if ((DATA_BYTES != 16) && (DATA_BYTES != 32)) begin : g_param_check
    $error("amp_ilane: DATA_BYTES must be 16 or 32");
  end

  typedef enum logic [3:0] {
    J_IDLE,
    J_RESTORE,
    J_PEEK,
    J_LOAD,
    J_RUN,
    J_COMB,
    J_CHECK,
    J_SAVE,
    J_ABORT,
    J_WAIT,
    J_DONE
  } job_state_e;

  job_state_e                                 state_q;
  logic                                       clr;
  logic                                       clr_copy;
  logic                                       start_q;
  logic                                       cmd_done_q;
  logic                                       open_done_q;
  logic                                       rd_last_q;
  logic                                       sts_seen_q;
  logic                                       sts_err_q;
  logic        [           1:0]               sts_resp_q;
  logic                                       job_fire;
  logic                                       rd_last_fire;
  logic                                       post_abort;
  logic                                       abort_q;
  logic                                       abort_hit;
  logic                                       rd_aborted_q;
  logic                                       dec_held;
  logic                                       copy_idle;
  logic                                       stopped_q;
  logic                                       hist_req;
  logic        [    HROW_W-1:0]               hist_row;
  logic        [    LANE_W-1:0]               hist_data;
  // Job parameters
  logic        [     TAG_W-1:0]               tag_q;
  logic        [AXI_ADDR_W-1:0]               src_addr_q;
  logic        [     LEN_W-1:0]               src_len_q;
  logic        [AXI_ADDR_W-1:0]               dst_addr_q;
  logic        [     LEN_W-1:0]               dst_cap_q;
  logic        [AXI_ADDR_W-1:0]               ctx_addr_q;
  logic        [           1:0]               fmt_q;
  logic                                       lz4_q;
  logic                                       gather_q;
  logic        [          15:0]               gather_cnt_q;
  logic                                       first_q;
  logic                                       last_q;
  logic        [AXI_ADDR_W-1:0]               dict_addr_q;
  logic        [          15:0]               dict_len_q;
  // Preset dictionary of the stream (loaded, or restored from the record; 0 without)
  logic        [          15:0]               dlen_q;
  logic        [          31:0]               did_q;
  ctx_state_t                                 rs_dec;
  ctx_state_t                                 sv_state;
  // History load
  logic                                       ld_start;
  logic                                       ld_skip;
  logic                                       ld_started_q;
  logic                                       ld_ok_q;
  logic                                       peek_q;
  logic                                       fdict_q;
  logic        [     LEN_W-1:0]               peek_len;
  logic                                       ld_done;
  logic                                       ld_err;
  logic        [           1:0]               ld_resp;
  logic        [          31:0]               ld_adler;
  logic                                       ctx_idle;
  logic                                       load_end;
  // Stream state before this job (restored, or empty for a first job)
  logic        [   SBYTE_W-1:0]               in0_q;
  logic        [   SBYTE_W-1:0]               out0_q;
  logic        [          31:0]               crc0_q;
  logic        [          31:0]               adler0_q;
  // Chunks and bit reader
  logic                                       ck_valid;
  logic                                       ck_ready;
  logic        [    LANE_W-1:0]               ck_data;
  logic        [      NB_W-1:0]               ck_nbytes;
  logic                                       ck_last;
  logic                                       ck_err;
  logic        [           1:0]               ck_resp;
  logic        [    CONS_W-1:0]               cons;
  logic        [    CONS_W-1:0]               cons_lb;
  logic        [    LATE_W-1:0]               cons_late;
  logic        [   LATE1_W-1:0]               cons_late1;
  logic        [   LATE2_W-1:0]               cons_late2;
  // Deflate decoder and LZ4 parser: one runs per job, the other is held cleared
  logic        [    CONS_W-1:0]               dfl_cons;
  logic        [    CONS_W-1:0]               dfl_cons_lb;
  logic        [    LATE_W-1:0]               dfl_cons_late;
  logic        [   LATE1_W-1:0]               dfl_cons_late1;
  logic        [   LATE2_W-1:0]               dfl_cons_late2;
  logic        [    CONS_W-1:0]               lz4_cons;
  logic        [    CONS_W-1:0]               lz4_cons_lb;
  logic        [    LATE_W-1:0]               lz4_cons_late;
  logic        [   LATE1_W-1:0]               lz4_cons_late1;
  logic        [   LATE2_W-1:0]               lz4_cons_late2;
  logic                                       dfl_push;
  cmd_t                                       dfl_cmd;
  dec_end_t                                   dfl_end;
  logic                                       lz4_push;
  cmd_t                                       lz4_cmd;
  dec_end_t                                   lz4_end;
  logic        [    LANE_W-1:0]               bb;
  logic        [    BCNT_W-1:0]               bcnt;
  logic                                       bcnt_ge_loop;
  logic                                       bcnt_ge_step;
  logic                                       in_end;
  logic                                       in_err;
  logic        [           1:0]               in_resp;
  logic        [     POS_W-1:0]               pos;
  logic        [          31:0]               ld_bits;
  // Build and tables
  logic                                       bld_idle;
  logic                                       bld_ack;
  logic                                       bld_done;
  logic                                       bld_fail;
  logic        [           7:0]               bld_err;
  logic                                       fix_valid;
  logic                                       req_fix;
  logic                                       req_dyn;
  logic        [  LL_NLONG-1:0][        15:0] ll_first;
  logic        [  LL_NLONG-1:0][        15:0] ll_lim;
  logic        [  LL_NLONG-1:0][   L2_AW-1:0] ll_rbase;
  logic        [   D_NLONG-1:0][        15:0] d_first;
  logic        [   D_NLONG-1:0][        15:0] d_lim;
  logic        [   D_NLONG-1:0][   L2_AW-1:0] d_rbase;
  logic                                       w1_we;
  logic                                       w1_dist;
  logic        [  LL1_BITS-1:0]               w1_addr;
  logic                                       w1_pair;
  lut_ent_t                                   w1_data;
  logic                                       w2_we;
  logic                                       w2_dist;
  logic        [     L2_AW-1:0]               w2_addr;
  lut_ent_t                                   w2_data;
  logic                                       dl_clr;
  logic                                       dl_we;
  logic        [       K_W-1:0]               dl_k;
  logic        [           3:0]               dl_len;
  logic        [           8:0]               dl_hlit;
  logic        [           5:0]               dl_hdist;
  logic                                       xl_clr;
  logic                                       xl_we;
  logic        [       K_W-1:0]               xl_k;
  logic        [           3:0]               xl_len;
  logic                                       xl_re;
  logic        [       K_W-1:0]               xl_rk;
  logic        [           3:0]               xl_rd;
  logic                                       lut_re;
  logic        [     NCAND-1:0][LL1_BITS-1:0] ll1_addr;
  logic        [    NDCAND-1:0][ D1_BITS-1:0] d1_addr;
  lut_ent_t    [     NCAND-1:0]               ll1_ent;
  lut_ent_t    [    NDCAND-1:0]               d1_ent;
  logic                                       l2_re;
  logic        [     L2_AW-1:0]               ll2_addr;
  logic        [     D2_AW-1:0]               d2_addr;
  lut_ent_t                                   ll2_ent;
  lut_ent_t                                   d2_ent;
  logic        [     NLOFS-1:0][LL1_BITS-1:0] tll_addr;
  logic        [     NDOFS-1:0][ D1_BITS-1:0] td_addr;
  tll_t        [     NLOFS-1:0]               tll;
  td_t         [     NDOFS-1:0]               td;
  // Commands
  logic                                       dec_push;
  cmd_t                                       dec_cmd;
  logic                                       ctx_push;
  cmd_t                                       ctx_cmd;
  logic                                       cmd_push;
  cmd_t                                       cmd_in;
  logic                                       cmd_push_ready;
  logic                                       cmd_pop_valid;
  logic                                       cmd_pop_ready;
  logic                                       copy_cmd_ready;
  cmd_t                                       cmd_out;
  logic        [    CMDL_W-1:0]               cmd_level;
  logic                                       cmd_room;
  dec_end_t                                   dec_end;
  ctx_state_t                                 dec_sav;
  logic        [     POS_W-1:0]               dec_pos;
  // Copy engine and output
  logic                                       beat_valid;
  logic                                       beat_ready;
  beat_t                                      beat;
  logic                                       out_beat_ready;
  logic                                       hb_ready;
  logic        [     POS_W-1:0]               dist_off;
  logic                                       out_fin;
  logic                                       out_ovf;
  logic                                       out_derr;
  logic        [     LEN_W-1:0]               out_prod;
  logic        [          31:0]               out_crc;
  logic        [          31:0]               out_adler;
  // Context record
  logic                                       rs_start;
  logic                                       rs_busy;
  logic                                       rs_done;
  logic                                       rs_bad;
  logic                                       rs_err;
  logic        [           1:0]               rs_resp;
  ctx_state_t                                 rs_state;
  logic        [   SBYTE_W-1:0]               rs_in_total;
  logic        [   SBYTE_W-1:0]               rs_out_total;
  logic        [          31:0]               rs_crc;
  logic        [          31:0]               rs_adler;
  logic                                       sv_due;
  logic                                       sv_start;
  logic                                       sv_done;
  logic                                       sv_err;
  logic        [           1:0]               sv_resp;
  // Running checksums
  logic                                       cb_start;
  logic                                       cb_done;
  logic        [          31:0]               cb_crc;
  logic        [          31:0]               cb_adler;
  logic        [          31:0]               crc_q;
  logic        [          31:0]               adler_q;
  // Values kept from the end of the data path
  logic                                       fin_ovf_q;
  logic                                       fin_derr_q;
  logic        [     LEN_W-1:0]               fin_prod_q;
  logic        [     POS_W-1:0]               fin_doff_q;
  logic        [     POS_W-1:0]               fin_pos_q;
  dec_end_t                                   fin_rec_q;
  ctx_state_t                                 fin_sav_q;
  logic        [          31:0]               cks;
  logic        [          31:0]               isize;
  job_result_t                                res_d;
  job_result_t                                res_q;
  // Inputs the lane has no use for
  logic        [     QID_W-1:0]               unused_qid;
  desc_t                                      unused_desc;
  logic        [   LEN_W+2-1:0]               unused_sts;
  logic                                       unused_rs;
  logic        [           1:0]               unused_rec;

  // Bytes of this job from a stream byte count (0 when the count is before the job's source).
  function automatic logic [LEN_W-1:0] job_bytes(input logic [SBYTE_W-1:0] b,
                                                 input logic [SBYTE_W-1:0] base);
    return (b > base) ? LEN_W'(b - base) : '0;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Job control
  // -------------------------------------------------------------------------------------------
  // A job is taken only with both read ports idle (a context read that ended in an error may
  // still drain its bursts), so that a restore or load never starts beside a source read.
  assign job.ready = (state_q == J_IDLE) & rd.idle & ctx_rd.idle;
  assign job_fire = job.valid & job.ready;
  assign rd_last_fire = rd.rsp_valid & rd.rsp_ready & rd.rsp_last;
  // The input side runs in PEEK too (the two header bytes; the decoder is not started) and is
  // cleared in LOAD, so that RUN reads the source again from its first byte.
  assign clr = ((state_q != J_RUN) & (state_q != J_PEEK)) | abort_q;
  assign clr_copy = (state_q == J_IDLE) | (state_q == J_ABORT) | (state_q == J_WAIT) |
      (state_q == J_DONE);
  assign unused_qid = job.qid;
  assign unused_desc = job.desc;
  assign unused_sts = {wr.sts_bytes, wr.sts_overflow, wr.dat_full};
  assign unused_rs = rs_busy;
  assign unused_rec = {fin_rec_q.susp, fin_rec_q.ended};
  // After CHECK or SAVE: a one-cycle abort when source beats are still to come (and the read
  // was not aborted already by a job abort).
  assign post_abort = ~(rd_last_q | rd_last_fire | rd_aborted_q);
  assign rs_start = job_fire & ~job.desc.ctrl.flag_first;
  assign cb_start = (state_q == J_RUN) & out_fin & ~first_q & ~abort_q;
  // The save reads the code lengths through the store's one read port, which a build in
  // progress (the fixed build after reset, or a build left by an aborted job) owns: CHECK holds
  // a due save until the builder is idle. No build starts during the save (the decoder, the
  // only requester, is held cleared outside PEEK and RUN).
  assign sv_due = (state_q == J_CHECK) & sts_seen_q & ~last_q & (res_d.status == ST_OK) & ~abort_q;
  assign sv_start = sv_due & bld_idle;
  // History load of a preset dictionary, in LOAD: raw, or zlib whose FLG (read in PEEK) has
  // FDICT set; zlib without FDICT, or a source that ended before FLG, skips it. The load starts
  // only while the source port is idle: a source burst held while the context port waits for a
  // shared read credit is never taken (the decoder waits for the load), so the credit may never
  // come (read DMA page, read credits and waits).
  assign ld_start = (state_q == J_LOAD) & ~ld_started_q & ~abort_q & rd.idle &
      ((fmt_q == FMT_RAW) | fdict_q);
  assign ld_skip = (fmt_q != FMT_RAW) & ~fdict_q;
  // LOAD ends without the decoder after a read error on the dictionary or a job abort (an abort
  // during the load takes effect when the load has ended).
  assign load_end = (ld_done & ld_err) | (abort_q & (~ld_started_q | ld_done | ld_ok_q));
  // The peek reads FLG only: two bytes, or the whole source when it is shorter.
  assign peek_len = (src_len_q < LEN_W'(2)) ? src_len_q : LEN_W'(2);
  // A job abort is taken while the job is in the lane and its done not yet presented.
  assign abort_hit = job_abort_i[tag_q] & (state_q != J_IDLE) & (state_q != J_DONE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= J_IDLE;
      start_q      <= 1'b0;
      cmd_done_q   <= 1'b0;
      open_done_q  <= 1'b0;
      rd_last_q    <= 1'b0;
      sts_seen_q   <= 1'b0;
      abort_q      <= 1'b0;
      rd_aborted_q <= 1'b0;
      ld_started_q <= 1'b0;
      ld_ok_q      <= 1'b0;
      peek_q       <= 1'b0;
      fdict_q      <= 1'b0;
    end else begin
      start_q <= 1'b0;
      if (abort_hit) begin
        abort_q <= 1'b1;
      end
      if (rd.abort) begin
        rd_aborted_q <= 1'b1;
      end
      case (state_q)
        J_IDLE: begin
          cmd_done_q   <= 1'b0;
          open_done_q  <= 1'b0;
          rd_last_q    <= 1'b0;
          sts_seen_q   <= 1'b0;
          abort_q      <= 1'b0;
          rd_aborted_q <= 1'b0;
          if (job_fire) begin
            if (!job.desc.ctrl.flag_first) begin
              state_q <= J_RESTORE;
            end else if (job.desc.ctrl.flag_dict && (job.desc.ctrl.fmt == FMT_RAW)) begin
              state_q <= J_LOAD;
            end else if (job.desc.ctrl.flag_dict && (job.desc.ctrl.fmt != FMT_GZIP)) begin
              state_q <= J_PEEK;
            end else begin
              state_q <= J_RUN;
              start_q <= 1'b1;
            end
          end
        end
        // The peek's read has ended (its last chunk is in the bit reader) and the port is idle:
        // FLG decides the load; RUN presents the source command again.
        J_PEEK: begin
          if (abort_q) begin
            state_q <= post_abort ? J_ABORT : J_WAIT;
          end else if (in_end && rd.idle && cmd_done_q) begin
            state_q    <= J_LOAD;
            cmd_done_q <= 1'b0;
            rd_last_q  <= 1'b0;
          end
        end
        // No source command is presented in LOAD; RUN starts once the context port is idle.
        J_LOAD: begin
          if (load_end) begin
            state_q <= J_WAIT;
          end else if ((ld_ok_q && ctx_rd.idle) || (!ld_started_q && ld_skip)) begin
            state_q <= J_RUN;
            start_q <= 1'b1;
          end
        end
        J_RESTORE: begin
          if (rs_done) begin
            state_q <= (rs_err || rs_bad || abort_q) ? J_DONE : J_RUN;
            start_q <= ~(rs_err | rs_bad | abort_q);
          end
        end
        J_RUN: begin
          if (out_fin) begin
            state_q <= (first_q || abort_q) ? J_CHECK : J_COMB;
          end
        end
        J_COMB: begin
          if (cb_done) begin
            state_q <= J_CHECK;
          end
        end
        J_CHECK: begin
          // The output stream's status decides the result before a save is made.
          if (sv_start) begin
            state_q <= J_SAVE;
          end else if (sts_seen_q && !sv_due) begin
            state_q <= post_abort ? J_ABORT : J_WAIT;
          end
        end
        J_SAVE: begin
          if (sv_done) begin
            state_q <= post_abort ? J_ABORT : J_WAIT;
          end
        end
        // The abort is issued once the read command was taken.
        J_ABORT: begin
          if (cmd_done_q) begin
            state_q <= J_WAIT;
          end
        end
        J_WAIT: begin
          // A job ended in LOAD opened no stream; the history load has ended by then.
          if ((sts_seen_q || !open_done_q) && rd.idle && (cmd_level == '0) && ctx_idle) begin
            state_q <= J_DONE;
          end
        end
        J_DONE: begin
          if (done.ready) begin
            state_q <= J_IDLE;
          end
        end
        default: state_q <= J_IDLE;
      endcase
      if (rd.cmd_valid && rd.cmd_ready) begin
        cmd_done_q <= 1'b1;
      end
      if (state_q == J_IDLE) begin
        ld_started_q <= 1'b0;
      end else if (ld_start) begin
        ld_started_q <= 1'b1;
      end
      if (state_q == J_IDLE) begin
        ld_ok_q <= 1'b0;
      end else if ((state_q == J_LOAD) && ld_started_q && ld_done && !ld_err) begin
        ld_ok_q <= 1'b1;
      end
      // FDICT from the peek's window (16 bits present), taken when PEEK ends.
      if (job_fire) begin
        peek_q  <= job.desc.ctrl.flag_dict & (job.desc.ctrl.fmt == FMT_ZLIB) &
            job.desc.ctrl.flag_first;
        fdict_q <= 1'b0;
      end else if ((state_q == J_PEEK) && !abort_q && in_end && rd.idle && cmd_done_q) begin
        peek_q  <= 1'b0;
        fdict_q <= (bcnt >= BCNT_W'(16)) & bb[13];
      end
      if (wr.open_valid && wr.open_ready) begin
        open_done_q <= 1'b1;
      end
      if (rd_last_fire) begin
        rd_last_q <= 1'b1;
      end
      if (wr.sts_valid && wr.sts_ready) begin
        sts_seen_q <= 1'b1;
      end
    end
  end

  // The job's decoder: the LZ4 parser for format code LZ4, else the Deflate decoder. Control
  // (it holds one of them cleared), so reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lz4_q <= 1'b0;
    end else if (job_fire) begin
      lz4_q <= ({job.desc.ctrl.fmt_hi, job.desc.ctrl.fmt} == FMTC_LZ4);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      tag_q        <= job.tag;
      src_addr_q   <= job.desc.src_addr[AXI_ADDR_W-1:0];
      src_len_q    <= job.desc.src_len;
      dst_addr_q   <= job.desc.dst_addr[AXI_ADDR_W-1:0];
      dst_cap_q    <= job.desc.dst_cap;
      ctx_addr_q   <= job.desc.ctx_addr[AXI_ADDR_W-1:0];
      fmt_q        <= job.desc.ctrl.fmt;
      gather_q     <= job.desc.ctrl.flag_gather;
      gather_cnt_q <= job.desc.gather_cnt;
      first_q      <= job.desc.ctrl.flag_first;
      last_q       <= job.desc.ctrl.flag_last;
      dict_addr_q  <= job.desc.dict_addr[AXI_ADDR_W-1:0];
      dict_len_q   <= job.desc.dict_len;
      dlen_q       <= '0;
      did_q        <= '0;
      in0_q        <= '0;
      out0_q       <= '0;
      crc0_q       <= '0;
      adler0_q     <= 32'd1;
    end else if ((state_q == J_LOAD) && ld_started_q && ld_done && !ld_err) begin
      dlen_q <= dict_len_q;
      did_q  <= ld_adler;
    end else if ((state_q == J_RESTORE) && rs_done) begin
      dlen_q   <= rs_state.dict_len;
      did_q    <= rs_state.dict_id;
      in0_q    <= rs_in_total;
      out0_q   <= rs_out_total;
      crc0_q   <= rs_crc;
      adler0_q <= rs_adler;
    end
    if (wr.sts_valid && wr.sts_ready) begin
      sts_err_q  <= wr.sts_err;
      sts_resp_q <= wr.sts_resp;
    end
    if ((state_q == J_RUN) && out_fin) begin
      fin_ovf_q  <= out_ovf;
      fin_derr_q <= out_derr;
      fin_prod_q <= out_prod;
      fin_doff_q <= dist_off;
      fin_pos_q  <= dec_pos;
      fin_rec_q  <= dec_end;
      fin_sav_q  <= dec_sav;
      crc_q      <= out_crc;
      adler_q    <= out_adler;
    end else if ((state_q == J_COMB) && cb_done) begin
      crc_q   <= cb_crc;
      adler_q <= cb_adler;
    end
  end

  // Read command, write open and status
  // Presented in PEEK (two bytes) and from RUN until taken (an aborted job can leave PEEK or
  // RUN first); never in RESTORE or LOAD, while the context port reads (read order above).
  // The context port is idle from then on (no context read starts in these states), so the
  // command, once valid, stays valid until taken.
  assign rd.cmd_valid = ~cmd_done_q & ctx_rd.idle & ((state_q == J_PEEK) | (state_q == J_RUN) |
      (state_q == J_COMB) | (state_q == J_CHECK) | (state_q == J_SAVE) | (state_q == J_ABORT));
  assign rd.cmd_addr = src_addr_q;
  assign rd.cmd_len = peek_q ? peek_len : src_len_q;
  assign rd.cmd_tag = tag_q;
  assign rd.cmd_gather = gather_q;
  assign rd.cmd_gather_cnt = gather_cnt_q;
  assign rd.cmd_skip = '0;
  // One abort pulse per job: in ABORT, or in RUN as soon as a job abort is seen.
  assign rd.abort = cmd_done_q & ~rd_last_q & ~rd_aborted_q &
      ((state_q == J_ABORT) | ((state_q == J_RUN) & abort_q));
  assign wr.open_valid = (state_q == J_RUN) & ~open_done_q;
  assign wr.open_addr = dst_addr_q;
  assign wr.open_cap = dst_cap_q;
  assign wr.open_tag = tag_q;
  // The stream's one status may come after the output stage has been cleared: it is taken in
  // any state of the job after the open until it is seen. Statuses return in open order, and
  // every earlier job took its own status before its done.
  assign wr.sts_ready      = (state_q != J_IDLE) & (state_q != J_DONE) & (state_q != J_RESTORE) &
      ~sts_seen_q;

  // -------------------------------------------------------------------------------------------
  // Result: write error, overflow, distance too far, trailer compares, decoder verdict
  // -------------------------------------------------------------------------------------------
  assign cks = (fmt_q == FMT_ZLIB) ? adler_q : crc_q;
  assign isize = 32'(out0_q) + fin_prod_q;

  always_comb begin
    res_d                = '0;
    res_d.status         = fin_rec_q.status;
    res_d.err            = fin_rec_q.err;
    res_d.err_bit_offset = 64'(fin_rec_q.off);
    res_d.bytes_consumed = job_bytes(fin_rec_q.consumed, in0_q);
    res_d.bytes_produced = fin_prod_q;
    res_d.checksum       = cks;
    if (sts_err_q) begin
      res_d.status         = ST_AXI_WR_ERR;
      res_d.err            = (sts_resp_q == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
      res_d.err_bit_offset = '0;
      res_d.bytes_consumed = job_bytes(SBYTE_W'(fin_pos_q >> 3), in0_q);
    end else if (fin_ovf_q) begin
      res_d.status         = ST_OUTPUT_OVERFLOW;
      res_d.err            = ERR_OUTPUT_FULL;
      res_d.err_bit_offset = '0;
      res_d.bytes_consumed = job_bytes(SBYTE_W'(fin_pos_q >> 3), in0_q);
    end else if (fin_derr_q) begin
      res_d.status         = ST_DATA_ERR;
      res_d.err            = ERR_DIST_TOO_FAR;
      res_d.err_bit_offset = 64'(fin_doff_q);
      res_d.bytes_consumed = job_bytes(SBYTE_W'(fin_doff_q >> 3), in0_q);
    end else if (fin_rec_q.chk_cks && (fin_rec_q.cks_exp != cks)) begin
      res_d.status         = ST_DATA_ERR;
      res_d.err            = ERR_CHECKSUM_MISMATCH;
      res_d.err_bit_offset = 64'(fin_rec_q.cks_off);
      res_d.bytes_consumed = job_bytes(SBYTE_W'(fin_rec_q.cks_off >> 3), in0_q);
    end else if (fin_rec_q.chk_isize && (fin_rec_q.isize_exp != isize)) begin
      res_d.status         = ST_DATA_ERR;
      res_d.err            = ERR_ISIZE_MISMATCH;
      res_d.err_bit_offset = 64'(fin_rec_q.isize_off);
      res_d.bytes_consumed = job_bytes(SBYTE_W'(fin_rec_q.isize_off >> 3), in0_q);
    end else if (fin_rec_q.status == ST_AXI_RD_ERR) begin
      res_d.bytes_consumed = job_bytes(SBYTE_W'(fin_pos_q >> 3), in0_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == J_LOAD) && ld_started_q && ld_done && ld_err) begin
      res_q        <= '0;
      res_q.status <= ST_AXI_RD_ERR;
      res_q.err    <= (ld_resp == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
    end else if ((state_q == J_RESTORE) && rs_done) begin
      res_q <= '0;
      res_q.status <= rs_err ? ST_AXI_RD_ERR : ST_UNSUPPORTED;
      res_q.err    <= rs_err ? ((rs_resp == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR) :
          ERR_UNSUP_STATEFUL;
    end else if (state_q == J_CHECK) begin
      res_q <= res_d;
    end else if ((state_q == J_SAVE) && sv_done && sv_err) begin
      res_q.status         <= ST_AXI_WR_ERR;
      res_q.err            <= (sv_resp == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
      res_q.err_bit_offset <= '0;
    end
    // An aborted job reports ABORTED (its counts and checksum are undefined); the result is
    // fixed once done is presented.
    if (abort_q && (state_q != J_IDLE) && (state_q != J_DONE)) begin
      res_q        <= '0;
      res_q.status <= ST_ABORTED;
      res_q.err    <= ERR_ABORTED;
    end
  end

  assign done.valid  = (state_q == J_DONE);
  assign done.tag    = tag_q;
  assign done.result = res_q;

  // -------------------------------------------------------------------------------------------
  // Data path
  // -------------------------------------------------------------------------------------------
  amp_ilane_inbuf #(
    .DATA_BYTES(DATA_BYTES)
  ) u_inbuf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr),
    .rsp_valid_i (rd.rsp_valid),
    .rsp_ready_o (rd.rsp_ready),
    .rsp_data_i  (rd.rsp_data),
    .rsp_nbytes_i(rd.rsp_nbytes),
    .rsp_last_i  (rd.rsp_last),
    .rsp_err_i   (rd.rsp_err),
    .rsp_resp_i  (rd.rsp_resp),
    .ck_valid_o  (ck_valid),
    .ck_ready_i  (ck_ready),
    .ck_data_o   (ck_data),
    .ck_nbytes_o (ck_nbytes),
    .ck_last_o   (ck_last),
    .ck_err_o    (ck_err),
    .ck_resp_o   (ck_resp)
  );

  // Stream state for the decoder and the save: the stream's preset dictionary from the lane's
  // registers (the framing parser reads it in every job); dict_id is saved only while DICTID
  // is still to be read.
  always_comb begin
    rs_dec = rs_state;
    rs_dec.dict_len = dlen_q;
    rs_dec.dict_id = did_q;
    sv_state = fin_sav_q;
    sv_state.dict_len = dlen_q;
    sv_state.dict_id  = ((fin_sav_q.phase == PH_STREAM_HDR) &&
                         (fin_sav_q.hdr_state == HS_ZDICT) && (dlen_q != '0)) ? did_q : '0;
  end

  // Residue of a restored context: bits at and above its count are zero.
  assign ld_bits = rs_state.residue & ((32'd1 << rs_state.residue_cnt) - 32'd1);

  amp_ilane_bitrd u_bitrd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr),
    .ld_i        (start_q & ~first_q),
    .ld_bits_i   (ld_bits),
    .ld_cnt_i    (rs_state.residue_cnt),
    .ld_pos_i    ({in0_q, 3'b000} - POS_W'(rs_state.residue_cnt)),
    .ck_valid_i  (ck_valid),
    .ck_ready_o  (ck_ready),
    .ck_data_i   (ck_data),
    .ck_nbytes_i (ck_nbytes),
    .ck_last_i   (ck_last),
    .ck_err_i    (ck_err),
    .ck_resp_i   (ck_resp),
    .cons_i      (cons),
    .cons_lb_i   (cons_lb),
    .cons_late_i (cons_late),
    .cons_late1_i(cons_late1),
    .cons_late2_i(cons_late2),
    .bb_o        (bb),
    .bcnt_o      (bcnt),
    .ge_loop_o   (bcnt_ge_loop),
    .ge_step_o   (bcnt_ge_step),
    .end_o       (in_end),
    .err_o       (in_err),
    .resp_o      (in_resp),
    .pos_o       (pos)
  );

  // Code lengths: the context restore writes them in RESTORE, the dynamic header decoder in RUN.
  amp_ilane_build u_build (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .len_clr_i  (xl_clr | dl_clr),
    .len_we_i   ((state_q == J_RESTORE) ? xl_we : dl_we),
    .len_k_i    ((state_q == J_RESTORE) ? xl_k : dl_k),
    .len_i      ((state_q == J_RESTORE) ? xl_len : dl_len),
    .hlit_i     ((state_q == J_RESTORE) ? rs_state.hlit : dl_hlit),
    .hdist_i    ((state_q == J_RESTORE) ? rs_state.hdist : dl_hdist),
    .len_re_i   (xl_re),
    .len_rk_i   (xl_rk),
    .len_rd_o   (xl_rd),
    .req_fix_i  (req_fix),
    .req_dyn_i  (req_dyn),
    .idle_o     (bld_idle),
    .ack_o      (bld_ack),
    .done_o     (bld_done),
    .fail_o     (bld_fail),
    .fail_err_o (bld_err),
    .fix_valid_o(fix_valid),
    .w1_we_o    (w1_we),
    .w1_dist_o  (w1_dist),
    .w1_addr_o  (w1_addr),
    .w1_pair_o  (w1_pair),
    .w1_data_o  (w1_data),
    .w2_we_o    (w2_we),
    .w2_dist_o  (w2_dist),
    .w2_addr_o  (w2_addr),
    .w2_data_o  (w2_data),
    .ll_first_o (ll_first),
    .ll_lim_o   (ll_lim),
    .ll_rbase_o (ll_rbase),
    .d_first_o  (d_first),
    .d_lim_o    (d_lim),
    .d_rbase_o  (d_rbase)
  );

  amp_ilane_lut u_lut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .w1_we_i   (w1_we),
    .w1_dist_i (w1_dist),
    .w1_addr_i (w1_addr),
    .w1_pair_i (w1_pair),
    .w1_data_i (w1_data),
    .w2_we_i   (w2_we),
    .w2_dist_i (w2_dist),
    .w2_addr_i (w2_addr),
    .w2_data_i (w2_data),
    .re_i      (lut_re),
    .ll1_addr_i(ll1_addr),
    .d1_addr_i (d1_addr),
    .ll1_ent_o (ll1_ent),
    .d1_ent_o  (d1_ent),
    .tll_addr_i(tll_addr),
    .td_addr_i (td_addr),
    .tll_o     (tll),
    .td_o      (td),
    .l2_re_i   (l2_re),
    .ll2_addr_i(ll2_addr),
    .d2_addr_i (d2_addr),
    .ll2_ent_o (ll2_ent),
    .d2_ent_o  (d2_ent)
  );

  // The Deflate decoder is held cleared through an LZ4 job (and the LZ4 parser through any
  // other job), so the outputs of the idle one are zero: the consumptions and pushes are joined
  // by an OR (no select on the bit reader's late path), the end record by the job's format.
  amp_ilane_dec u_dec (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr | lz4_q),
    .start_i     (start_q & ~lz4_q),
    .fmt_i       (fmt_q),
    .last_i      (last_q),
    .rs_valid_i  (~first_q),
    .rs_i        (rs_dec),
    .in_total_i  (in0_q),
    .halt_i      (halt.halt),
    .step_i      (halt.step),
    .held_o      (dec_held),
    .bb_i        (bb),
    .bcnt_i      (bcnt),
    .ge_loop_i   (bcnt_ge_loop),
    .ge_step_i   (bcnt_ge_step),
    .end_i       (in_end),
    .err_i       (in_err),
    .resp_i      (in_resp),
    .pos_i       (pos),
    .cons_o      (dfl_cons),
    .cons_lb_o   (dfl_cons_lb),
    .cons_late_o (dfl_cons_late),
    .cons_late1_o(dfl_cons_late1),
    .cons_late2_o(dfl_cons_late2),
    .fix_valid_i (fix_valid),
    .req_fix_o   (req_fix),
    .req_dyn_o   (req_dyn),
    .bld_idle_i  (bld_idle),
    .bld_ack_i   (bld_ack),
    .bld_done_i  (bld_done),
    .bld_fail_i  (bld_fail),
    .bld_err_i   (bld_err),
    .ll_first_i  (ll_first),
    .ll_lim_i    (ll_lim),
    .ll_rbase_i  (ll_rbase),
    .d_first_i   (d_first),
    .d_lim_i     (d_lim),
    .d_rbase_i   (d_rbase),
    .len_clr_o   (dl_clr),
    .len_we_o    (dl_we),
    .len_k_o     (dl_k),
    .len_o       (dl_len),
    .hlit_o      (dl_hlit),
    .hdist_o     (dl_hdist),
    .re_o        (lut_re),
    .ll1_addr_o  (ll1_addr),
    .d1_addr_o   (d1_addr),
    .ll1_ent_i   (ll1_ent),
    .d1_ent_i    (d1_ent),
    .tll_addr_o  (tll_addr),
    .td_addr_o   (td_addr),
    .tll_i       (tll),
    .td_i        (td),
    .l2_re_o     (l2_re),
    .ll2_addr_o  (ll2_addr),
    .d2_addr_o   (d2_addr),
    .ll2_ent_i   (ll2_ent),
    .d2_ent_i    (d2_ent),
    .cmd_level_i (cmd_level),
    .cmd_valid_o (dfl_push),
    .cmd_o       (dfl_cmd),
    .end_rec_o   (dfl_end),
    .sav_o       (dec_sav),
    .pos_o       (dec_pos)
  );

  amp_ilane_lz4 u_lz4 (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr | ~lz4_q),
    .start_i     (start_q & lz4_q),
    .bb_i        (bb),
    .bcnt_i      (bcnt),
    .end_i       (in_end),
    .err_i       (in_err),
    .resp_i      (in_resp),
    .pos_i       (pos),
    .cons_o      (lz4_cons),
    .cons_lb_o   (lz4_cons_lb),
    .cons_late_o (lz4_cons_late),
    .cons_late1_o(lz4_cons_late1),
    .cons_late2_o(lz4_cons_late2),
    .cmd_level_i (cmd_level),
    .cmd_valid_o (lz4_push),
    .cmd_o       (lz4_cmd),
    .end_rec_o   (lz4_end)
  );

  assign cons = dfl_cons | lz4_cons;
  assign cons_lb = dfl_cons_lb | lz4_cons_lb;
  assign cons_late = dfl_cons_late | lz4_cons_late;
  assign cons_late1 = dfl_cons_late1 | lz4_cons_late1;
  assign cons_late2 = dfl_cons_late2 | lz4_cons_late2;
  assign dec_push = dfl_push | lz4_push;
  assign dec_cmd = lz4_q ? lz4_cmd : dfl_cmd;
  assign dec_end = lz4_q ? lz4_end : dfl_end;

  // The decoder pushes in RUN, the context unit in RESTORE and SAVE, each only while the
  // registered level shows room; outside those states the FIFO drains.
  assign cmd_room = (cmd_level < CMDL_W'(CMD_DEPTH));
  assign cmd_push = dec_push | ctx_push;
  assign cmd_in = ctx_push ? ctx_cmd : dec_cmd;
  assign cmd_pop_ready = copy_cmd_ready | clr_copy;

  amp_fifo_sync #(
    .WIDTH(CMD_W),
    .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(cmd_push),
    .push_ready_o(cmd_push_ready),
    .push_data_i (cmd_in),
    .pop_valid_o (cmd_pop_valid),
    .pop_ready_i (cmd_pop_ready),
    .pop_data_o  (cmd_out),
    .level_o     (cmd_level)
  );

  amp_ilane_copy u_copy (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr_copy),
    .cmd_valid_i (cmd_pop_valid),
    .cmd_ready_o (copy_cmd_ready),
    .cmd_i       (cmd_out),
    .beat_valid_o(beat_valid),
    .beat_ready_i(beat_ready),
    .beat_o      (beat),
    .dist_off_o  (dist_off),
    .idle_o      (copy_idle),
    .dbg_req_i   (hist_req),
    .dbg_row_i   (hist_row),
    .dbg_data_o  (hist_data)
  );

  // Save beats (ctx) go to the context record, the others to the output.
  assign beat_ready = beat.ctx ? hb_ready : out_beat_ready;

  amp_ilane_out #(
    .DATA_BYTES(DATA_BYTES)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr_copy),
    .start_i     (start_q),
    .cap_i       (dst_cap_q),
    .open_done_i (open_done_q),
    .abort_i     (abort_q),
    .beat_valid_i(beat_valid & ~beat.ctx),
    .beat_ready_o(out_beat_ready),
    .beat_i      (beat),
    .dat_valid_o (wr.dat_valid),
    .dat_ready_i (wr.dat_ready),
    .dat_data_o  (wr.dat_data),
    .dat_nbytes_o(wr.dat_nbytes),
    .dat_last_o  (wr.dat_last),
    .evt_bytes_o (evt_out_bytes_o),
    .fin_o       (out_fin),
    .ovf_o       (out_ovf),
    .derr_o      (out_derr),
    .produced_o  (out_prod),
    .crc_o       (out_crc),
    .adler_o     (out_adler)
  );

  amp_ilane_ckcomb u_ckcomb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (cb_start),
    .a_crc_i  (crc0_q),
    .a_adler_i(adler0_q),
    .b_crc_i  (out_crc),
    .b_adler_i(out_adler),
    .len_i    (out_prod),
    .done_o   (cb_done),
    .crc_o    (cb_crc),
    .adler_o  (cb_adler)
  );

  amp_ilane_ctx #(
    .DATA_BYTES(DATA_BYTES)
  ) u_ctx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_addr_i    (ctx_addr_q),
    .tag_i         (tag_q),
    .fmt_i         (fmt_q),
    .rs_start_i    (rs_start),
    .rs_busy_o     (rs_busy),
    .rs_done_o     (rs_done),
    .rs_bad_o      (rs_bad),
    .rs_err_o      (rs_err),
    .rs_resp_o     (rs_resp),
    .rs_state_o    (rs_state),
    .rs_in_total_o (rs_in_total),
    .rs_out_total_o(rs_out_total),
    .rs_crc_o      (rs_crc),
    .rs_adler_o    (rs_adler),
    .len_clr_o     (xl_clr),
    .len_we_o      (xl_we),
    .len_k_o       (xl_k),
    .len_o         (xl_len),
    .len_re_o      (xl_re),
    .len_rk_o      (xl_rk),
    .len_rd_i      (xl_rd),
    .ld_start_i    (ld_start),
    .ld_addr_i     (dict_addr_q),
    .ld_len_i      (dict_len_q),
    .ld_done_o     (ld_done),
    .ld_err_o      (ld_err),
    .ld_resp_o     (ld_resp),
    .ld_adler_o    (ld_adler),
    .idle_o        (ctx_idle),
    .cmd_room_i    (cmd_room),
    .cmd_valid_o   (ctx_push),
    .cmd_o         (ctx_cmd),
    .sv_start_i    (sv_start),
    .sv_state_i    (sv_state),
    .sv_in_total_i (in0_q + SBYTE_W'(src_len_q)),
    .sv_out_total_i(out0_q + SBYTE_W'(fin_prod_q)),
    .sv_crc_i      (crc_q),
    .sv_adler_i    (adler_q),
    .sv_done_o     (sv_done),
    .sv_err_o      (sv_err),
    .sv_resp_o     (sv_resp),
    .hb_valid_i    (beat_valid & beat.ctx),
    .hb_ready_o    (hb_ready),
    .hb_data_i     (beat.data),
    .hb_n_i        (beat.n),
    .ctx_rd        (ctx_rd),
    .ctx_wr        (ctx_wr)
  );

  // -------------------------------------------------------------------------------------------
  // Halt and debug reads: stopped when idle, or held before a block header with the command
  // FIFO and the copy engine empty (nothing then uses the history banks' read port).
  // -------------------------------------------------------------------------------------------
  logic stop_now;

  assign stop_now = (state_q == J_IDLE) | (dec_held & (cmd_level == '0) & copy_idle);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= stop_now;
    end
  end

  assign halt.stopped = stopped_q;

  amp_ilane_dbgrd u_dbgrd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .dbg        (dbg),
    .allow_i    (stop_now),
    .hist_req_o (hist_req),
    .hist_row_o (hist_row),
    .hist_data_i(hist_data)
  );
endmodule : amp_ilane
