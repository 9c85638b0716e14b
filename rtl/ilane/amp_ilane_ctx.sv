// amp_ilane_ctx: context record restore and save of the inflate lane (record format: the
// context record section of the formats page). Restore (rs_start_i): one read of the 512-byte
// fixed part at ctx_addr, parsed 16 bytes per cycle (the code lengths written to the code-length
// store one per cycle when the phase uses them), the record checks, then one read of the h
// history bytes at ctx_addr + 512, pushed as history commands to the copy engine (16 bytes
// each); rs_done_o pulses with rs_bad_o (a check failed) or rs_err_o (read error). Save
// (sv_start_i): one write stream of 512 + h bytes at ctx_addr: the fixed part formed from the
// decoder state, totals and checksums (code lengths read from the store, one per cycle, when
// the phase uses them), then the history by save commands to the copy engine, whose beats
// (ctx set) are written as they come; sv_done_o pulses when the stream's status has returned
// (durable), with sv_err_o. History load (ld_start_i): one read of ld_len_i bytes at
// ld_addr_i (any alignment), pushed as history commands like the restore's history, with the
// Adler-32 of the bytes (amp_ilane_adler); ld_done_o pulses when the last chunk is pushed and
// the Adler-32 is formed (or after a read error, ld_err_o). The history length of a record is
// min(out_total + dict_len, 32768). Handshakes: valid/ready on every port; command pushes
// only with cmd_room_i.
module amp_ilane_ctx
  import amp_pkg::*;
  import amp_ilane_pkg::*;
#(
  parameter int unsigned DATA_BYTES = 32
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Job
  input  logic         [AXI_ADDR_W-1:0] ctx_addr_i,
  input  logic         [     TAG_W-1:0] tag_i,
  input  logic         [           1:0] fmt_i,
  // Restore
  input  logic                          rs_start_i,
  output logic                          rs_busy_o,
  output logic                          rs_done_o,
  output logic                          rs_bad_o,
  output logic                          rs_err_o,
  output logic         [           1:0] rs_resp_o,
  output ctx_state_t                    rs_state_o,
  output logic         [   SBYTE_W-1:0] rs_in_total_o,
  output logic         [   SBYTE_W-1:0] rs_out_total_o,
  output logic         [          31:0] rs_crc_o,
  output logic         [          31:0] rs_adler_o,
  // Code-length store: restore writes, save reads
  output logic                          len_clr_o,
  output logic                          len_we_o,
  output logic         [       K_W-1:0] len_k_o,
  output logic         [           3:0] len_o,
  output logic                          len_re_o,
  output logic         [       K_W-1:0] len_rk_o,
  input  logic         [           3:0] len_rd_i,
  // History load (preset dictionary)
  input  logic                          ld_start_i,
  input  logic         [AXI_ADDR_W-1:0] ld_addr_i,
  input  logic         [          15:0] ld_len_i,
  output logic                          ld_done_o,
  output logic                          ld_err_o,
  output logic         [           1:0] ld_resp_o,
  output logic         [          31:0] ld_adler_o,
  output logic                          idle_o,
  // Commands to the copy engine (history restore and save reads)
  input  logic                          cmd_room_i,
  output logic                          cmd_valid_o,
  output cmd_t                          cmd_o,
  // Save
  input  logic                          sv_start_i,
  input  ctx_state_t                    sv_state_i,
  input  logic         [   SBYTE_W-1:0] sv_in_total_i,
  input  logic         [   SBYTE_W-1:0] sv_out_total_i,
  input  logic         [          31:0] sv_crc_i,
  input  logic         [          31:0] sv_adler_i,
  output logic                          sv_done_o,
  output logic                          sv_err_o,
  output logic         [           1:0] sv_resp_o,
  // History beats of the save (copy engine beats with ctx set)
  input  logic                          hb_valid_i,
  output logic                          hb_ready_o,
  input  logic         [    LANE_W-1:0] hb_data_i,
  input  logic         [      NB_W-1:0] hb_n_i,
  // Record read and write ports
         amp_rd_if.req                  ctx_rd,
         amp_wr_if.wr                   ctx_wr
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned NCHUNK = CTX_FIXED_BYTES / LANE_BYTES;  // 32
  localparam int unsigned LCH0 = CTX_LEN_OFS / LANE_BYTES;  // first code-length chunk, 8
  localparam int unsigned LCHN = (NLENS + LANE_BYTES - 1) / LANE_BYTES;  // 20
  localparam int unsigned H_W = 16;  // history bytes, 0 .. 32768

  typedef enum logic [3:0] {
    X_IDLE,
    X_RCMD1,
    X_RFIX,
    X_RCMD2,
    X_RHIST,
    X_RDONE,
    X_SOPEN,
    X_SFIX,
    X_SHIST,
    X_SWAIT,
    X_SDONE,
    X_LSUM
  } ctx_state_e;

  ctx_state_e                       state_q;
  logic       [           4:0]      ch_q;  // chunk of the fixed part
  logic       [           4:0]      i_q;  // length within a code-length chunk
  logic                             bad_q;
  logic                             err_q;
  logic       [           1:0]      resp_q;
  ctx_state_t                       st_q;
  logic       [   SBYTE_W-1:0]      in_total_q;
  logic       [   SBYTE_W-1:0]      out_total_q;
  logic       [          31:0]      crc_q;
  logic       [          31:0]      adler_q;
  logic       [          31:0]      magic_q;
  logic       [           7:0]      version_q;
  logic       [           7:0]      fmt_q;
  logic       [           7:0]      phase_q;
  logic       [       H_W-1:0]      h_q;  // history bytes of the record
  logic       [       H_W-1:0]      hsent_q;  // save: history bytes requested
  logic       [       H_W-1:0]      hrecv_q;  // save: history bytes written
  logic                             uses_lens;
  // Chunks of the read
  logic                             ck_valid;
  logic                             ck_ready;
  logic       [    LANE_W-1:0]      ck_data;
  logic       [      NB_W-1:0]      ck_nbytes;
  logic                             ck_last;
  logic                             ck_err;
  logic       [           1:0]      ck_resp;
  logic       [LANE_BYTES-1:0][7:0] cb;
  logic                             ck_errv;
  logic                             lch;
  logic                             rs_lch;
  logic       [       K_W-1:0]      lk;
  // Save chunks
  logic       [LANE_BYTES-1:0][7:0] sb;
  logic       [LANE_BYTES-1:0][7:0] lbuf_q;
  logic                             sfix_ready;
  logic                             sv_err_q;
  logic       [           1:0]      sv_resp_q;
  logic       [      NB_W-1:0]      hn;
  // History load
  logic                             ld_q;  // the history read is a load, not a restore
  logic                             ad_done;
  logic       [   SBYTE_W-1:0]      rs_hist;
  logic       [   SBYTE_W-1:0]      sv_hist;

  // -------------------------------------------------------------------------------------------
  // Restore
  // -------------------------------------------------------------------------------------------
  amp_ilane_inbuf #(
    .DATA_BYTES(DATA_BYTES)
  ) u_inbuf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       ((state_q != X_RFIX) && (state_q != X_RHIST)),
    .rsp_valid_i (ctx_rd.rsp_valid),
    .rsp_ready_o (ctx_rd.rsp_ready),
    .rsp_data_i  (ctx_rd.rsp_data),
    .rsp_nbytes_i(ctx_rd.rsp_nbytes),
    .rsp_last_i  (ctx_rd.rsp_last),
    .rsp_err_i   (ctx_rd.rsp_err),
    .rsp_resp_i  (ctx_rd.rsp_resp),
    .ck_valid_o  (ck_valid),
    .ck_ready_i  (ck_ready),
    .ck_data_o   (ck_data),
    .ck_nbytes_o (ck_nbytes),
    .ck_last_o   (ck_last),
    .ck_err_o    (ck_err),
    .ck_resp_o   (ck_resp)
  );

  assign cb = ck_data;
  // The input buffer's flags belong to the chunk it holds: they are read only with ck_valid,
  // which is low outside X_RFIX and X_RHIST (the buffer is held cleared there). Its registers
  // keep the last beat's values (an earlier record's or load's error beat; unknown after reset).
  assign ck_errv = ck_valid & ck_err;
  // Code-length chunks of the fixed part, by position and phase alone (restore and save).
  assign uses_lens = (phase_q == 8'(PH_DYN_LENS)) | ((phase_q == 8'(PH_HUFF)) & st_q.dyn);
  assign lch = (ch_q >= 5'(LCH0)) & (ch_q < 5'(LCH0 + LCHN)) & uses_lens;
  // Restore: a code-length chunk is written one length per cycle; an error chunk is taken at once.
  assign rs_lch = lch & ~ck_errv;
  assign lk = K_W'({ch_q - 5'(LCH0), 4'b0000}) + K_W'(i_q);

  always_comb begin
    ck_ready = 1'b0;
    if (state_q == X_RFIX) begin
      ck_ready = ~rs_lch | (i_q == 5'd15);
    end else if (state_q == X_RHIST) begin
      ck_ready = cmd_room_i | ck_errv;
    end
  end

  assign len_clr_o = rs_start_i & (state_q == X_IDLE);
  assign len_we_o  = (state_q == X_RFIX) & ck_valid & rs_lch & (lk < K_W'(NLENS));
  assign len_k_o   = lk;
  assign len_o     = cb[i_q[3:0]][3:0];

  // History commands of the restore; save commands of the save.
  assign hn        = (h_q - hsent_q > H_W'(LANE_BYTES)) ? NB_W'(LANE_BYTES) : NB_W'(h_q - hsent_q);

  always_comb begin
    copy_fields_t sf;
    sf          = '0;
    sf.distance = h_q - hsent_q;
    sf.len      = 9'(hn);
    cmd_valid_o = 1'b0;
    cmd_o       = '0;
    if ((state_q == X_RHIST) && ck_valid && !ck_errv && (ck_nbytes != '0)) begin
      cmd_valid_o = cmd_room_i;
      cmd_o.kind  = CMD_HIST;
      cmd_o.n     = ck_nbytes;
      cmd_o.data  = ck_data;
    end else if ((state_q == X_SHIST) && (hsent_q != h_q)) begin
      cmd_valid_o = cmd_room_i;
      cmd_o.kind  = CMD_SAVE;
      cmd_o.n     = hn;
      cmd_o.data  = LANE_W'(sf);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Save: fixed part
  // -------------------------------------------------------------------------------------------
  always_comb begin
    sb = '0;
    case (ch_q)
      5'd0: begin
        {sb[3], sb[2], sb[1], sb[0]} = CTX_MAGIC;
        sb[4] = CTX_VERSION;
        sb[5] = 8'(fmt_i);
        sb[6] = 8'(st_q.phase);
        sb[7] = {5'b0, st_q.pend, st_q.dyn, st_q.bfinal};
        {sb[13], sb[12], sb[11], sb[10], sb[9], sb[8]} = in_total_q;
      end
      5'd1: begin
        {sb[5], sb[4], sb[3], sb[2], sb[1], sb[0]} = out_total_q;
        {sb[11], sb[10], sb[9], sb[8]} = crc_q;
        {sb[15], sb[14], sb[13], sb[12]} = adler_q;
      end
      5'd2: begin
        {sb[3], sb[2], sb[1], sb[0]} = st_q.residue;
        sb[8] = 8'(st_q.residue_cnt);
        sb[9] = 8'(st_q.hdr_state);
        {sb[11], sb[10]} = st_q.stored_rem;
        {sb[13], sb[12]} = 16'(st_q.pend_len);
        {sb[15], sb[14]} = 16'(st_q.hlit);
      end
      5'd3: begin
        sb[0] = 8'(st_q.hdist);
        sb[1] = 8'(st_q.hclen);
        {sb[3], sb[2]} = 16'(st_q.n_read);
        sb[4] = 8'(st_q.prev_len);
        sb[5] = st_q.gz_flg;
        {sb[7], sb[6]} = st_q.hdr_cnt;
        {sb[11], sb[10], sb[9], sb[8]} = st_q.hdr_crc;
        {sb[13], sb[12]} = st_q.dict_len;
      end
      5'd4: begin
        {sb[3], sb[2], sb[1], sb[0]} = st_q.dict_id;
      end
      5'(CTX_CL_OFS / LANE_BYTES): begin
        for (int unsigned s = 0; s < 16; s++) begin
          sb[s] = 8'(st_q.cl_len[s]);
        end
      end
      5'(CTX_CL_OFS / LANE_BYTES + 1): begin
        for (int unsigned s = 16; s < NCLSYM; s++) begin
          sb[s-16] = 8'(st_q.cl_len[s]);
        end
      end
      default: begin
        if (lch) begin
          sb = lbuf_q;
        end
      end
    endcase
  end

  // A code-length chunk takes 18 cycles: read k at i (0 .. 15), its length stored at i + 1,
  // the chunk written at 17.
  assign len_re_o   = (state_q == X_SFIX) & lch & (i_q < 5'd16);
  assign len_rk_o   = lk;
  assign sfix_ready = ~lch | (i_q == 5'd17);

  always_ff @(posedge clk_i) begin
    if ((state_q == X_SFIX) && lch && (i_q != '0) && (i_q <= 5'd16)) begin
      lbuf_q[i_q-5'd1] <= (lk - K_W'(1) < K_W'(NLENS)) ? 8'(len_rd_i) : 8'h00;
    end
  end

  assign ctx_wr.open_valid = (state_q == X_SOPEN);
  assign ctx_wr.open_addr  = ctx_addr_i;
  assign ctx_wr.open_cap   = LEN_W'(CTX_BYTES);
  assign ctx_wr.open_tag   = tag_i;
  always_comb begin
    ctx_wr.dat_valid  = 1'b0;
    ctx_wr.dat_data   = '0;
    ctx_wr.dat_nbytes = '0;
    ctx_wr.dat_last   = 1'b0;
    hb_ready_o        = 1'b0;
    if (state_q == X_SFIX) begin
      ctx_wr.dat_valid  = sfix_ready;
      ctx_wr.dat_data   = (DATA_BYTES * 8)'(sb);
      ctx_wr.dat_nbytes = CNT_W'(LANE_BYTES);
      ctx_wr.dat_last   = (ch_q == 5'(NCHUNK - 1)) & (h_q == '0);
    end else if (state_q == X_SHIST) begin
      ctx_wr.dat_valid  = hb_valid_i;
      ctx_wr.dat_data   = (DATA_BYTES * 8)'(hb_data_i);
      ctx_wr.dat_nbytes = CNT_W'(hb_n_i);
      ctx_wr.dat_last   = (hrecv_q + H_W'(hb_n_i) == h_q);
      hb_ready_o        = ctx_wr.dat_ready;
    end
  end
  assign ctx_wr.sts_ready = (state_q == X_SWAIT);

  always_ff @(posedge clk_i) begin
    if (ctx_wr.sts_valid && ctx_wr.sts_ready) begin
      sv_err_q  <= ctx_wr.sts_err;
      sv_resp_q <= ctx_wr.sts_resp;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= X_IDLE;
      ch_q    <= '0;
      i_q     <= '0;
    end else begin
      case (state_q)
        X_IDLE: begin
          ch_q <= '0;
          i_q  <= '0;
          if (rs_start_i) begin
            state_q <= X_RCMD1;
          end else if (ld_start_i) begin
            state_q <= X_RCMD2;
          end else if (sv_start_i) begin
            state_q <= X_SOPEN;
          end
        end
        X_RCMD1: if (ctx_rd.cmd_ready) state_q <= X_RFIX;
        X_RFIX: begin
          if (ck_valid && rs_lch && (i_q != 5'd15)) begin
            i_q <= i_q + 5'd1;
          end else if (ck_valid) begin
            i_q  <= '0;
            ch_q <= ch_q + 5'd1;
            if (ck_last) begin
              // The fixed part ends early only with a read error; bad_q is checked at the end.
              state_q <= (ck_errv || bad_q || (ch_q != 5'(NCHUNK - 1))) ? X_RDONE : X_RCMD2;
            end
          end
        end
        X_RCMD2: if (ctx_rd.cmd_ready) state_q <= X_RHIST;
        X_RHIST: begin
          if (ck_valid && ck_ready && ck_last) begin
            state_q <= X_RDONE;
          end
        end
        X_RDONE: state_q <= ld_q ? X_LSUM : X_IDLE;
        // A load ends when its Adler-32 is formed (at once after a read error).
        X_LSUM:  if (ad_done || err_q) state_q <= X_IDLE;
        X_SOPEN: if (ctx_wr.open_ready) state_q <= X_SFIX;
        X_SFIX: begin
          if (lch && (i_q != 5'd17)) begin
            i_q <= i_q + 5'd1;
          end else if (ctx_wr.dat_ready) begin
            i_q  <= '0;
            ch_q <= ch_q + 5'd1;
            if (ch_q == 5'(NCHUNK - 1)) begin
              state_q <= (h_q == '0) ? X_SWAIT : X_SHIST;
            end
          end
        end
        X_SHIST: begin
          if (hb_valid_i && ctx_wr.dat_ready && ctx_wr.dat_last) begin
            state_q <= X_SWAIT;
          end
        end
        X_SWAIT: if (ctx_wr.sts_valid) state_q <= X_SDONE;
        X_SDONE: state_q <= X_IDLE;
        default: state_q <= X_IDLE;
      endcase
    end
  end

  // Restored fields, record checks
  always_ff @(posedge clk_i) begin
    if (rs_start_i && (state_q == X_IDLE)) begin
      st_q    <= '0;
      bad_q   <= 1'b0;
      err_q   <= 1'b0;
      phase_q <= '0;
    end else if (ld_start_i && (state_q == X_IDLE)) begin
      err_q   <= 1'b0;
      phase_q <= '0;
      h_q     <= ld_len_i;
    end else if (sv_start_i && (state_q == X_IDLE)) begin
      st_q <= sv_state_i;
      in_total_q <= sv_in_total_i;
      out_total_q <= sv_out_total_i;
      crc_q <= sv_crc_i;
      adler_q <= sv_adler_i;
      h_q <= (sv_hist >= SBYTE_W'(IHIST_BYTES)) ? H_W'(IHIST_BYTES) : H_W'(sv_hist);
      phase_q <= 8'(sv_state_i.phase);
    end else if (((state_q == X_RFIX) || (state_q == X_RHIST)) && ck_valid && ck_ready) begin
      if (ck_errv) begin
        err_q  <= 1'b1;
        resp_q <= ck_resp;
      end else if (state_q == X_RFIX) begin
        case (ch_q)
          5'd0: begin
            magic_q     <= {cb[3], cb[2], cb[1], cb[0]};
            version_q   <= cb[4];
            fmt_q       <= cb[5];
            phase_q     <= cb[6];
            st_q.phase  <= phase_e'(cb[6][3:0]);
            st_q.bfinal <= cb[7][0];
            st_q.dyn    <= cb[7][1];
            st_q.pend   <= cb[7][2];
            in_total_q  <= {cb[13], cb[12], cb[11], cb[10], cb[9], cb[8]};
          end
          5'd1: begin
            out_total_q <= {cb[5], cb[4], cb[3], cb[2], cb[1], cb[0]};
            crc_q <= {cb[11], cb[10], cb[9], cb[8]};
            adler_q <= {cb[15], cb[14], cb[13], cb[12]};
            bad_q       <= (magic_q != CTX_MAGIC) | (version_q != CTX_VERSION) |
                (fmt_q != 8'(fmt_i)) | (phase_q > 8'(PH_END));
          end
          5'd2: begin
            st_q.residue     <= {cb[3], cb[2], cb[1], cb[0]};
            st_q.residue_cnt <= (cb[8] > 8'd31) ? 6'd31 : 6'(cb[8]);
            st_q.hdr_state   <= 5'(cb[9]);
            st_q.stored_rem  <= {cb[11], cb[10]};
            st_q.pend_len    <= 9'({cb[13], cb[12]});
            st_q.hlit        <= 9'({cb[15], cb[14]});
          end
          5'd3: begin
            st_q.hdist    <= 6'(cb[0]);
            st_q.hclen    <= 5'(cb[1]);
            st_q.n_read   <= 9'({cb[3], cb[2]});
            st_q.prev_len <= 4'(cb[4]);
            st_q.gz_flg   <= cb[5];
            st_q.hdr_cnt  <= {cb[7], cb[6]};
            st_q.hdr_crc  <= {cb[11], cb[10], cb[9], cb[8]};
            st_q.dict_len <= {cb[13], cb[12]};
            // History bytes of the record: the dictionary's and the output's, up to 32 KiB.
            h_q           <= (rs_hist >= SBYTE_W'(IHIST_BYTES)) ? H_W'(IHIST_BYTES) : H_W'(rs_hist);
          end
          5'd4: begin
            st_q.dict_id <= {cb[3], cb[2], cb[1], cb[0]};
          end
          5'd6: begin
            for (int unsigned s = 0; s < 16; s++) begin
              st_q.cl_len[s] <= cb[s][2:0];
            end
          end
          5'd7: begin
            for (int unsigned s = 16; s < NCLSYM; s++) begin
              st_q.cl_len[s] <= cb[s-16][2:0];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Save: history bytes requested and written
  always_ff @(posedge clk_i) begin
    if (state_q == X_IDLE) begin
      hsent_q <= '0;
      hrecv_q <= '0;
    end else if (state_q == X_SHIST) begin
      if (cmd_valid_o) begin
        hsent_q <= hsent_q + H_W'(hn);
      end
      if (hb_valid_i && hb_ready_o) begin
        hrecv_q <= hrecv_q + H_W'(hb_n_i);
      end
    end
  end

  // History bytes of a record being restored (out_total from its chunk 1, dict_len from the
  // chunk being taken, chunk 3) and of the record being saved.
  assign rs_hist = out_total_q + SBYTE_W'({cb[13], cb[12]});
  assign sv_hist = sv_out_total_i + SBYTE_W'(sv_state_i.dict_len);

  // -------------------------------------------------------------------------------------------
  // History load: the same history read, at ld_addr_i, with the Adler-32 of its bytes
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ld_q <= 1'b0;
    end else if (state_q == X_IDLE) begin
      ld_q <= ld_start_i & ~rs_start_i;
    end
  end

  amp_ilane_adler u_adler (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clr_i  ((state_q == X_IDLE) && ld_start_i),
    .fin_i  ((state_q == X_RDONE) && ld_q),
    .valid_i(ld_q && (state_q == X_RHIST) && (cmd_o.kind == CMD_HIST) && cmd_valid_o),
    .data_i (cmd_o.data),
    .n_i    (cmd_o.n),
    .done_o (ad_done),
    .adler_o(ld_adler_o)
  );

  assign ld_done_o = (state_q == X_LSUM) & (ad_done | err_q);
  assign ld_err_o = err_q;
  assign ld_resp_o = resp_q;
  assign idle_o = (state_q == X_IDLE);

  assign ctx_rd.cmd_valid = (state_q == X_RCMD1) | (state_q == X_RCMD2);
  assign ctx_rd.cmd_addr = ld_q ? ld_addr_i :
      (ctx_addr_i + ((state_q == X_RCMD2) ? AXI_ADDR_W'(CTX_FIXED_BYTES) : '0));
  assign ctx_rd.cmd_len = (state_q == X_RCMD2) ? LEN_W'(h_q) : LEN_W'(CTX_FIXED_BYTES);
  assign ctx_rd.cmd_tag = tag_i;
  assign ctx_rd.cmd_gather = 1'b0;
  assign ctx_rd.cmd_gather_cnt = '0;
  assign ctx_rd.cmd_skip = '0;
  assign ctx_rd.abort = 1'b0;

  assign rs_busy_o = (state_q != X_IDLE) & (state_q < X_SOPEN);
  assign rs_done_o = (state_q == X_RDONE) & ~ld_q;
  assign rs_bad_o = bad_q;
  assign rs_err_o = err_q;
  assign rs_resp_o = resp_q;
  assign rs_state_o = st_q;
  assign rs_in_total_o = in_total_q;
  assign rs_out_total_o = out_total_q;
  assign rs_crc_o = crc_q;
  assign rs_adler_o = adler_q;
  assign sv_done_o = (state_q == X_SDONE);
  assign sv_err_o = sv_err_q;
  assign sv_resp_o = sv_resp_q;
endmodule : amp_ilane_ctx
