// amp_ilane: inflate lane. Runs one stateless decompress job at a time (raw, zlib, gzip; stored
// and fixed-Huffman blocks; a dynamic block ends with UNSUPPORTED / UNSUP_DYN_BLOCK) as the
// decompression semantics page defines it: one read command for the source, one write stream
// for the output, and one result on done after the stream's write status returned.
// Data path: amp_ilane_inbuf -> amp_ilane_bitrd -> amp_ilane_dec (with amp_ilane_frame and the
// tables amp_ilane_lut / amp_ilane_fill) -> command FIFO -> amp_ilane_copy -> amp_ilane_out
// (write port, checksum). Job control: IDLE (job.ready high) -> RUN (read command and write open
// presented until taken) -> ABORT (one-cycle rd.abort when source beats are still to come) ->
// WAIT (write status taken, read port idle, command FIFO empty) -> DONE (done.valid until taken).
// The data path is held cleared outside RUN, so a job that ended on an error leaves nothing
// behind. A job without both flag_first and flag_last completes at once with UNSUP_STATEFUL.
// Rates: stored blocks 16 B/cycle; fixed blocks one literal per cycle, a match (length with
// its distance) in one decode step plus one re-read cycle; history copies 16 B/cycle.
// Handshakes: valid/ready on every port.
module amp_ilane
  import amp_pkg::*;
  import amp_ilane_pkg::*;
#(
  parameter int unsigned DATA_BYTES = SRV_AXI_DATA_W / 8  // AXI bytes per beat
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Decompress job from the queue manager
         amp_job_if.dst        job,
  // Job result to the queue manager
         amp_done_if.src       done,
  // Source reads (read DMA requester port)
         amp_rd_if.req         rd,
  // Output stream (write DMA writer port)
         amp_wr_if.wr          wr,
  // Context record restore (read DMA requester port) and save (write DMA writer port)
         amp_rd_if.req         ctx_rd,
         amp_wr_if.wr          ctx_wr,
  // Events
  output logic           [7:0] evt_out_bytes_o  // output bytes accepted in this cycle
);
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMDL_W = $clog2(CMD_DEPTH + 1);

  if ((DATA_BYTES != 16) && (DATA_BYTES != 32)) begin : g_param_check
    $error("amp_ilane: DATA_BYTES must be 16 or 32");
  end

  typedef enum logic [2:0] {
    J_IDLE,
    J_RUN,
    J_ABORT,
    J_WAIT,
    J_DONE
  } job_state_e;

  job_state_e                                 state_q;
  logic                                       clr;
  logic                                       start_q;
  logic                                       cmd_done_q;
  logic                                       open_done_q;
  logic                                       rd_last_q;
  logic                                       sts_seen_q;
  logic                                       sts_err_q;
  logic        [           1:0]               sts_resp_q;
  logic                                       job_fire;
  logic                                       rd_last_fire;
  logic                                       stateless;
  // Job parameters
  logic        [     TAG_W-1:0]               tag_q;
  logic        [AXI_ADDR_W-1:0]               src_addr_q;
  logic        [     LEN_W-1:0]               src_len_q;
  logic        [AXI_ADDR_W-1:0]               dst_addr_q;
  logic        [     LEN_W-1:0]               dst_cap_q;
  logic        [           1:0]               fmt_q;
  logic                                       gather_q;
  logic        [          15:0]               gather_cnt_q;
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
  logic        [      BB_W-1:0]               bb;
  logic        [    BCNT_W-1:0]               bcnt;
  logic                                       in_end;
  logic                                       in_err;
  logic        [           1:0]               in_resp;
  logic        [     POS_W-1:0]               pos;
  // Tables
  logic                                       fill_we;
  tbl_e                                       fill_tbl;
  logic        [     L2_AW-1:0]               fill_addr;
  lut_ent_t                                   fill_data;
  logic                                       fix_valid;
  logic                                       lut_re;
  logic        [     NCAND-1:0][LL1_BITS-1:0] ll1_addr;
  logic        [    NDCAND-1:0][ D1_BITS-1:0] d1_addr;
  lut_ent_t    [     NCAND-1:0]               ll1_ent;
  lut_ent_t    [    NDCAND-1:0]               d1_ent;
  logic                                       l2_re;
  logic        [     L2_AW-1:0]               ll2_addr;
  logic        [     L2_AW-1:0]               d2_addr;
  lut_ent_t                                   ll2_ent;
  lut_ent_t                                   d2_ent;
  // Commands
  logic                                       cmd_push;
  cmd_t                                       cmd_in;
  logic                                       cmd_push_ready;
  logic                                       cmd_pop_valid;
  logic                                       cmd_pop_ready;
  logic                                       copy_cmd_ready;
  cmd_t                                       cmd_out;
  logic        [    CMDL_W-1:0]               cmd_level;
  dec_end_t                                   dec_end;
  logic        [     POS_W-1:0]               dec_pos;
  // Copy engine and output
  logic                                       beat_valid;
  logic                                       beat_ready;
  beat_t                                      beat;
  logic        [     POS_W-1:0]               dist_off;
  logic                                       out_fin;
  logic                                       out_ovf;
  logic                                       out_derr;
  logic        [     LEN_W-1:0]               out_prod;
  logic        [          31:0]               out_crc;
  logic        [          31:0]               out_adler;
  // Values kept from the end of the data path
  logic                                       fin_ovf_q;
  logic                                       fin_derr_q;
  logic        [     LEN_W-1:0]               fin_prod_q;
  logic        [          31:0]               fin_cks_q;
  logic        [     POS_W-1:0]               fin_doff_q;
  logic        [     POS_W-1:0]               fin_pos_q;
  dec_end_t                                   fin_rec_q;
  job_result_t                                res_d;
  job_result_t                                res_q;
  // Inputs the lane has no use for
  logic        [     QID_W-1:0]               unused_qid;
  desc_t                                      unused_desc;
  logic        [   LEN_W+2-1:0]               unused_sts;

  // -------------------------------------------------------------------------------------------
  // Job control
  // -------------------------------------------------------------------------------------------
  assign job.ready = (state_q == J_IDLE);
  assign job_fire = job.valid & job.ready;
  assign rd_last_fire = rd.rsp_valid & rd.rsp_ready & rd.rsp_last;
  assign stateless = job.desc.ctrl.flag_first & job.desc.ctrl.flag_last;
  assign clr = (state_q != J_RUN);
  assign unused_qid = job.qid;
  assign unused_desc = job.desc;
  assign unused_sts = {wr.sts_bytes, wr.sts_overflow, wr.dat_full};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= J_IDLE;
      start_q     <= 1'b0;
      cmd_done_q  <= 1'b0;
      open_done_q <= 1'b0;
      rd_last_q   <= 1'b0;
      sts_seen_q  <= 1'b0;
    end else begin
      start_q <= 1'b0;
      case (state_q)
        J_IDLE: begin
          cmd_done_q  <= 1'b0;
          open_done_q <= 1'b0;
          rd_last_q   <= 1'b0;
          sts_seen_q  <= 1'b0;
          if (job_fire) begin
            state_q <= stateless ? J_RUN : J_DONE;
            start_q <= stateless;
          end
        end
        J_RUN: begin
          // The read's last beat may be taken in the cycle the output ends: no abort then.
          if (out_fin) begin
            state_q <= (rd_last_q || rd_last_fire) ? J_WAIT : J_ABORT;
          end
        end
        J_ABORT: state_q <= J_WAIT;
        J_WAIT: begin
          if (sts_seen_q && rd.idle && (cmd_level == '0)) begin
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

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      tag_q        <= job.tag;
      src_addr_q   <= job.desc.src_addr[AXI_ADDR_W-1:0];
      src_len_q    <= job.desc.src_len;
      dst_addr_q   <= job.desc.dst_addr[AXI_ADDR_W-1:0];
      dst_cap_q    <= job.desc.dst_cap;
      fmt_q        <= job.desc.ctrl.fmt;
      gather_q     <= job.desc.ctrl.flag_gather;
      gather_cnt_q <= job.desc.gather_cnt;
    end
    if (wr.sts_valid && wr.sts_ready) begin
      sts_err_q  <= wr.sts_err;
      sts_resp_q <= wr.sts_resp;
    end
    if ((state_q == J_RUN) && out_fin) begin
      fin_ovf_q  <= out_ovf;
      fin_derr_q <= out_derr;
      fin_prod_q <= out_prod;
      fin_cks_q  <= (fmt_q == FMT_ZLIB) ? out_adler : out_crc;
      fin_doff_q <= dist_off;
      fin_pos_q  <= dec_pos;
      fin_rec_q  <= dec_end;
    end
    if ((state_q == J_WAIT) || job_fire) begin
      res_q <= res_d;
    end
  end

  // Read command, write open and status
  assign rd.cmd_valid      = (state_q == J_RUN) & ~cmd_done_q;
  assign rd.cmd_addr       = src_addr_q;
  assign rd.cmd_len        = src_len_q;
  assign rd.cmd_tag        = tag_q;
  assign rd.cmd_gather     = gather_q;
  assign rd.cmd_gather_cnt = gather_cnt_q;
  assign rd.cmd_skip       = '0;
  assign rd.abort          = (state_q == J_ABORT);
  assign wr.open_valid     = (state_q == J_RUN) & ~open_done_q;
  assign wr.open_addr      = dst_addr_q;
  assign wr.open_cap       = dst_cap_q;
  assign wr.open_tag       = tag_q;
  // The stream's one status may come after the output stage has been cleared (WAIT): it is
  // taken in any state of the job until it is seen. Statuses return in open order, and every
  // earlier job took its own status before its done.
  assign wr.sts_ready      = (state_q != J_IDLE) & (state_q != J_DONE) & ~sts_seen_q;

  // -------------------------------------------------------------------------------------------
  // Result: write error, overflow, distance too far, trailer compares, decoder verdict
  // -------------------------------------------------------------------------------------------
  always_comb begin
    res_d                = '0;
    res_d.status         = fin_rec_q.status;
    res_d.err            = fin_rec_q.err;
    res_d.err_bit_offset = 64'(fin_rec_q.off);
    res_d.bytes_consumed = fin_rec_q.consumed;
    res_d.bytes_produced = fin_prod_q;
    res_d.checksum       = fin_cks_q;
    if (state_q == J_IDLE) begin
      res_d        = '0;
      res_d.status = ST_UNSUPPORTED;
      res_d.err    = ERR_UNSUP_STATEFUL;
    end else if (sts_err_q) begin
      res_d.status         = ST_AXI_WR_ERR;
      res_d.err            = (sts_resp_q == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
      res_d.err_bit_offset = '0;
      res_d.bytes_consumed = LEN_W'(fin_pos_q >> 3);
    end else if (fin_ovf_q) begin
      res_d.status         = ST_OUTPUT_OVERFLOW;
      res_d.err            = ERR_OUTPUT_FULL;
      res_d.err_bit_offset = '0;
      res_d.bytes_consumed = LEN_W'(fin_pos_q >> 3);
    end else if (fin_derr_q) begin
      res_d.status         = ST_DATA_ERR;
      res_d.err            = ERR_DIST_TOO_FAR;
      res_d.err_bit_offset = 64'(fin_doff_q);
      res_d.bytes_consumed = LEN_W'(fin_doff_q >> 3);
    end else if (fin_rec_q.chk_cks && (fin_rec_q.cks_exp != fin_cks_q)) begin
      res_d.status         = ST_DATA_ERR;
      res_d.err            = ERR_CHECKSUM_MISMATCH;
      res_d.err_bit_offset = 64'(fin_rec_q.cks_off);
      res_d.bytes_consumed = LEN_W'(fin_rec_q.cks_off >> 3);
    end else if (fin_rec_q.chk_isize && (fin_rec_q.isize_exp != fin_prod_q)) begin
      res_d.status         = ST_DATA_ERR;
      res_d.err            = ERR_ISIZE_MISMATCH;
      res_d.err_bit_offset = 64'(fin_rec_q.isize_off);
      res_d.bytes_consumed = LEN_W'(fin_rec_q.isize_off >> 3);
    end else if (fin_rec_q.status == ST_AXI_RD_ERR) begin
      res_d.bytes_consumed = LEN_W'(fin_pos_q >> 3);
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

  amp_ilane_bitrd u_bitrd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr),
    .ck_valid_i (ck_valid),
    .ck_ready_o (ck_ready),
    .ck_data_i  (ck_data),
    .ck_nbytes_i(ck_nbytes),
    .ck_last_i  (ck_last),
    .ck_err_i   (ck_err),
    .ck_resp_i  (ck_resp),
    .cons_i     (cons),
    .cons_lb_i  (cons_lb),
    .bb_o       (bb),
    .bcnt_o     (bcnt),
    .end_o      (in_end),
    .err_o      (in_err),
    .resp_o     (in_resp),
    .pos_o      (pos)
  );

  amp_ilane_fill u_fill (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .we_o       (fill_we),
    .wtbl_o     (fill_tbl),
    .waddr_o    (fill_addr),
    .wdata_o    (fill_data),
    .fix_valid_o(fix_valid)
  );

  amp_ilane_lut u_lut (
    .clk_i     (clk_i),
    .we_i      (fill_we),
    .wtbl_i    (fill_tbl),
    .waddr_i   (fill_addr),
    .wdata_i   (fill_data),
    .re_i      (lut_re),
    .ll1_addr_i(ll1_addr),
    .d1_addr_i (d1_addr),
    .ll1_ent_o (ll1_ent),
    .d1_ent_o  (d1_ent),
    .l2_re_i   (l2_re),
    .ll2_addr_i(ll2_addr),
    .d2_addr_i (d2_addr),
    .ll2_ent_o (ll2_ent),
    .d2_ent_o  (d2_ent)
  );

  amp_ilane_dec u_dec (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr),
    .start_i    (start_q),
    .fmt_i      (fmt_q),
    .bb_i       (bb),
    .bcnt_i     (bcnt),
    .end_i      (in_end),
    .err_i      (in_err),
    .resp_i     (in_resp),
    .pos_i      (pos),
    .cons_o     (cons),
    .cons_lb_o  (cons_lb),
    .fix_valid_i(fix_valid),
    .re_o       (lut_re),
    .ll1_addr_o (ll1_addr),
    .d1_addr_o  (d1_addr),
    .ll1_ent_i  (ll1_ent),
    .d1_ent_i   (d1_ent),
    .l2_re_o    (l2_re),
    .ll2_addr_o (ll2_addr),
    .d2_addr_o  (d2_addr),
    .ll2_ent_i  (ll2_ent),
    .d2_ent_i   (d2_ent),
    .cmd_room_i (cmd_level < CMDL_W'(CMD_DEPTH)),
    .cmd_valid_o(cmd_push),
    .cmd_o      (cmd_in),
    .end_rec_o  (dec_end),
    .pos_o      (dec_pos)
  );

  // The decoder pushes only while the registered level shows room; outside RUN the FIFO drains.
  assign cmd_pop_ready = copy_cmd_ready | clr;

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
    .clr_i       (clr),
    .cmd_valid_i (cmd_pop_valid),
    .cmd_ready_o (copy_cmd_ready),
    .cmd_i       (cmd_out),
    .beat_valid_o(beat_valid),
    .beat_ready_i(beat_ready),
    .beat_o      (beat),
    .dist_off_o  (dist_off)
  );

  amp_ilane_out #(
    .DATA_BYTES(DATA_BYTES)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr),
    .start_i     (start_q),
    .cap_i       (dst_cap_q),
    .open_done_i (open_done_q),
    .beat_valid_i(beat_valid),
    .beat_ready_o(beat_ready),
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
  // Interim: stateful jobs are not built; the context ports are idle.
  assign ctx_rd.cmd_valid      = 1'b0;
  assign ctx_rd.cmd_addr       = '0;
  assign ctx_rd.cmd_len        = '0;
  assign ctx_rd.cmd_tag        = '0;
  assign ctx_rd.cmd_gather     = 1'b0;
  assign ctx_rd.cmd_gather_cnt = '0;
  assign ctx_rd.cmd_skip       = '0;
  assign ctx_rd.rsp_ready      = 1'b1;
  assign ctx_rd.abort          = 1'b0;
  assign ctx_wr.open_valid     = 1'b0;
  assign ctx_wr.open_addr      = '0;
  assign ctx_wr.open_cap       = '0;
  assign ctx_wr.open_tag       = '0;
  assign ctx_wr.dat_valid      = 1'b0;
  assign ctx_wr.dat_data       = '0;
  assign ctx_wr.dat_nbytes     = '0;
  assign ctx_wr.dat_last       = 1'b0;
  assign ctx_wr.sts_ready      = 1'b1;
endmodule : amp_ilane
