// amp_ilane_dec: block decoder of the inflate lane. Runs the framing parser (amp_ilane_frame),
// block headers, dynamic block headers (amp_ilane_dhdr, then the table build of amp_ilane_build),
// stored blocks (up to 16 payload bytes per cycle) and the Huffman symbol loop (amp_ilane_loop:
// one step per cycle from the loop tables, values two stages behind); pushes literal, copy and
// end commands to the copy engine in stream order.
// A code longer than the first level or a bit pattern with no code goes to the single-step path
// once the loop's value stages are empty: one RAM read at the current position, then the step
// (a long code through its rank among the long codes, amp_ilane_l2rank, and a second-level
// read, three more cycles).
// A job that is not the stream's last stops before the first field cut by the end of its
// source (suspend); a restore starts at the phase of a context record. sav_o is the state at
// the end of the job (amp_ilane_dsav, valid with end_rec_o). Handshake: cmd_valid_o is a push,
// issued only while cmd_room (FIFO not full, registered). end_rec_o holds the verdict from the
// cycle after the END command's push at the latest, until clr_i. Halt: while halt_i is high
// the decoder waits before each block header (held_o); a step_i pulse lets one more through.
module amp_ilane_dec
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    clr_i,
  // Job
  input  logic                                    start_i,
  input  logic       [         1:0]               fmt_i,
  input  logic                                    last_i,
  input  logic                                    rs_valid_i,
  input  ctx_state_t                              rs_i,
  input  logic       [ SBYTE_W-1:0]               in_total_i,
  // Block-boundary halt
  input  logic                                    halt_i,
  input  logic                                    step_i,
  output logic                                    held_o,
  // Bit reader
  input  logic       [  LANE_W-1:0]               bb_i,          // first bits of the window
  input  logic       [  BCNT_W-1:0]               bcnt_i,        // a register
  input  logic                                    ge_loop_i,     // bcnt_i >= LOOP_BITS
  input  logic                                    ge_step_i,     // bcnt_i >= STEP_BITS
  input  logic                                    end_i,
  input  logic                                    err_i,
  input  logic       [         1:0]               resp_i,
  input  logic       [   POS_W-1:0]               pos_i,
  output logic       [  CONS_W-1:0]               cons_o,
  output logic       [  CONS_W-1:0]               cons_lb_o,
  output logic       [  LATE_W-1:0]               cons_late_o,
  output logic       [ LATE1_W-1:0]               cons_late1_o,
  output logic       [ LATE2_W-1:0]               cons_late2_o,
  // Table build
  input  logic                                    fix_valid_i,
  output logic                                    req_fix_o,
  output logic                                    req_dyn_o,
  input  logic                                    bld_idle_i,
  input  logic                                    bld_ack_i,
  input  logic                                    bld_done_i,
  input  logic                                    bld_fail_i,
  input  logic       [         7:0]               bld_err_i,
  input  logic       [LL_NLONG-1:0][        15:0] ll_first_i,
  input  logic       [LL_NLONG-1:0][        15:0] ll_lim_i,
  input  logic       [LL_NLONG-1:0][   L2_AW-1:0] ll_rbase_i,
  input  logic       [ D_NLONG-1:0][        15:0] d_first_i,
  input  logic       [ D_NLONG-1:0][        15:0] d_lim_i,
  input  logic       [ D_NLONG-1:0][   L2_AW-1:0] d_rbase_i,
  // Code lengths of a dynamic header (to the code-length store)
  output logic                                    len_clr_o,
  output logic                                    len_we_o,
  output logic       [     K_W-1:0]               len_k_o,
  output logic       [         3:0]               len_o,
  output logic       [         8:0]               hlit_o,
  output logic       [         5:0]               hdist_o,
  // Lookup tables
  output logic                                    re_o,
  output logic       [   NCAND-1:0][LL1_BITS-1:0] ll1_addr_o,
  output logic       [  NDCAND-1:0][ D1_BITS-1:0] d1_addr_o,
  input  lut_ent_t   [   NCAND-1:0]               ll1_ent_i,
  input  lut_ent_t   [  NDCAND-1:0]               d1_ent_i,
  output logic       [   NLOFS-1:0][LL1_BITS-1:0] tll_addr_o,
  output logic       [   NDOFS-1:0][ D1_BITS-1:0] td_addr_o,
  input  tll_t       [   NLOFS-1:0]               tll_i,
  input  td_t        [   NDOFS-1:0]               td_i,
  output logic                                    l2_re_o,
  output logic       [   L2_AW-1:0]               ll2_addr_o,
  output logic       [   D2_AW-1:0]               d2_addr_o,
  input  lut_ent_t                                ll2_ent_i,
  input  lut_ent_t                                d2_ent_i,
  // Commands to the copy engine
  input  logic       [  CMDL_W-1:0]               cmd_level_i,
  output logic                                    cmd_valid_o,
  output cmd_t                                    cmd_o,
  output dec_end_t                                end_rec_o,
  output ctx_state_t                              sav_o,
  // Position of the decoder (for the counts of an early end)
  output logic       [   POS_W-1:0]               pos_o
);
  typedef enum logic [4:0] {
    D_IDLE,
    D_HDR,
    D_BHDR,
    D_SALIGN,
    D_SLEN,
    D_SCOPY,
    D_FWAIT,
    D_DYN,
    D_DBUILD,
    D_SYM,
    D_SLOW,
    D_SLOWU,
    D_L2A,
    D_L2,
    D_L2W,
    D_TRL,
    D_END,
    D_HALT
  } dec_state_e;

  // Bit offset of an error verdict, formed after the end capture's registers: the end of the
  // bits present (a cut field), the current position, or none (an AXI read error).
  typedef enum logic [1:0] {
    OFF_END,
    OFF_POS,
    OFF_ZERO
  } off_sel_e;

  dec_state_e                      state_q;
  dec_state_e                      state_d;
  logic                            bfinal_q;
  logic                            dyn_q;
  logic                            want_dist_q;
  logic                            want_dist_d;
  logic         [        8:0]      len_q;
  logic         [        8:0]      len_d;
  logic                            len_we;
  logic         [       15:0]      srem_q;
  logic         [       15:0]      srem_d;
  logic         [  L2_AW-1:0]      l2_addr_q;
  logic                            l2_bad_q;
  logic                            breq_q;
  logic                            step_q;
  dec_end_t                        end_q;
  dec_end_t                        err_rec;
  logic                            err_set;
  logic         [        7:0]      err_st;
  logic         [        7:0]      err_code;
  off_sel_e                        err_off;
  logic                            susp;
  ctx_state_t                      sav_q;
  ctx_state_t                      sav_d;
  // End capture, one cycle behind the decision to end
  logic                            end_take;
  logic                            end_pend_q;
  dec_end_t                        rec_q;
  logic                            rec_fr_q;
  off_sel_e                        rec_off_q;
  logic                            rec_susp_q;
  logic         [  POS_W-1:0]      rec_pos_q;
  logic         [ BCNT_W-1:0]      rec_bcnt_q;
  logic         [  POS_W-1:0]      rec_off_val;
  dec_end_t                        rec_full;
  ctx_state_t                      sav_c_q;
  // Framing parser
  logic                            fr_hdr_start;
  logic                            fr_trl_start;
  logic                            trl_start_q;
  logic                            fr_hdr_done;
  logic         [        5:0]      fr_cons;
  logic                            fr_end;
  dec_end_t                        fr_rec;
  logic         [        4:0]      fr_state;
  logic         [        7:0]      fr_flg;
  logic         [       15:0]      fr_cnt;
  logic         [       31:0]      fr_crc;
  // Dynamic header
  logic                            dh_start;
  logic                            dh_rs;
  logic         [        4:0]      dh_cons;
  logic                            dh_done;
  logic                            dh_fail;
  logic         [        7:0]      dh_err;
  logic                            dh_susp;
  phase_e                          dh_phase;
  logic         [        4:0]      dh_hclen;
  logic         [        8:0]      dh_n_read;
  logic         [        3:0]      dh_prev;
  logic         [ NCLSYM-1:0][2:0] dh_cl_len;
  // Symbol step
  lut_ent_t                        ent;
  logic                            bits_ok;
  logic                            has_xb;
  logic         [        4:0]      need;
  logic         [       12:0]      xval;
  logic                            trunc;
  logic         [ CONS_W-1:0]      cons;
  copy_fields_t                    cf;
  // Long codes
  logic         [  L2_AW-1:0]      l2_rank;
  logic                            l2_hit;
  // Symbol loop
  step_e                           lp_kind;
  logic         [ CONS_W-1:0]      lp_cons;
  logic         [LATE1_W-1:0]      lp_cons1;
  logic         [LATE2_W-1:0]      lp_cons2;
  logic                            lp_go;
  logic                            lp_link;
  logic                            l2_fast;
  logic                            pipe_empty;
  logic                            v2_push;
  cmd_t                            v2_cmd;
  logic                            v2_len_we;
  logic         [        8:0]      v2_len;
  logic                            cmd_room;
  sav_src_e                        sav_src;
  // Stored blocks
  logic         [        4:0]      s_nb;
  logic         [       12:0]      s_avail;
  logic         [        2:0]      pad_bits;

  amp_ilane_frame u_frame (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .fmt_i      (fmt_i),
    .last_i     (last_i),
    .hdr_start_i(fr_hdr_start),
    .trl_start_i(trl_start_q),
    .rs_valid_i (rs_valid_i && start_i),
    .rs_i       (rs_i),
    .hdr_done_o (fr_hdr_done),
    .bits_i     (bb_i[31:0]),
    .bcnt_i     (bcnt_i),
    .end_i      (end_i),
    .err_i      (err_i),
    .resp_i     (resp_i),
    .pos_i      (pos_i),
    .cons_o     (fr_cons),
    .end_o      (fr_end),
    .end_rec_o  (fr_rec),
    .state_o    (fr_state),
    .flg_o      (fr_flg),
    .cnt_o      (fr_cnt),
    .crc_o      (fr_crc)
  );

  assign fr_hdr_start = start_i & ~rs_valid_i;

  amp_ilane_dhdr u_dhdr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clr_i     (clr_i),
    .start_i   (dh_start),
    .rs_valid_i(dh_rs),
    .ld_i      (start_i & rs_valid_i),
    .rs_i      (rs_i),
    .last_i    (last_i),
    .bits_i    (bb_i[15:0]),
    .bcnt_i    (bcnt_i),
    .end_i     (end_i),
    .cons_o    (dh_cons),
    .len_clr_o (len_clr_o),
    .len_we_o  (len_we_o),
    .len_k_o   (len_k_o),
    .len_o     (len_o),
    .hlit_o    (hlit_o),
    .hdist_o   (hdist_o),
    .done_o    (dh_done),
    .fail_o    (dh_fail),
    .fail_err_o(dh_err),
    .susp_o    (dh_susp),
    .phase_o   (dh_phase),
    .hclen_o   (dh_hclen),
    .n_read_o  (dh_n_read),
    .prev_len_o(dh_prev),
    .cl_len_o  (dh_cl_len)
  );

  assign dh_rs = start_i & rs_valid_i &
      ((rs_i.phase == PH_DYN_COUNTS) | (rs_i.phase == PH_DYN_CLCODE) | (rs_i.phase == PH_DYN_LENS));

  // -------------------------------------------------------------------------------------------
  // Symbol loop and value stages
  // -------------------------------------------------------------------------------------------
  amp_ilane_loop u_loop (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .sym_i      (state_q == D_SYM),
    .want_dist_i(want_dist_q),
    .len_i      (len_q),
    .bb_i       (bb_i[LOOP_BITS-1:0]),
    .bcnt_i     (bcnt_i),
    .ge_loop_i  (ge_loop_i),
    .end_i      (end_i),
    .pos_i      (pos_i),
    .tll_addr_o (tll_addr_o),
    .td_addr_o  (td_addr_o),
    .tll_i      (tll_i),
    .td_i       (td_i),
    .ll1_addr_o (ll1_addr_o),
    .d1_addr_o  (d1_addr_o),
    .ll1_ent_i  (ll1_ent_i),
    .d1_ent_i   (d1_ent_i),
    .cmd_level_i(cmd_level_i),
    .step_o     (lp_kind),
    .cons_o     (lp_cons),
    .cons1_o    (lp_cons1),
    .cons2_o    (lp_cons2),
    .go_o       (lp_go),
    .link_o     (lp_link),
    .empty_o    (pipe_empty),
    .push_o     (v2_push),
    .cmd_o      (v2_cmd),
    .len_we_o   (v2_len_we),
    .len_o      (v2_len)
  );

  assign re_o = 1'b1;

  // Long code: its rank among the table's long codes, registered in D_L2A.
  amp_ilane_l2rank u_l2rank (
    .dist_i    (want_dist_q),
    .bits_i    (bb_i[MAX_CL-1:0]),
    .ll_first_i(ll_first_i),
    .ll_lim_i  (ll_lim_i),
    .ll_rbase_i(ll_rbase_i),
    .d_first_i (d_first_i),
    .d_lim_i   (d_lim_i),
    .d_rbase_i (d_rbase_i),
    .hit_o     (l2_hit),
    .rank_o    (l2_rank)
  );

  assign l2_re_o = (state_q == D_L2);
  assign ll2_addr_o = l2_addr_q;
  assign d2_addr_o = D2_AW'(l2_addr_q);

  // -------------------------------------------------------------------------------------------
  // Single-step path: one symbol from a first-level or second-level entry
  // -------------------------------------------------------------------------------------------
  always_comb begin
    if (state_q == D_L2W) begin
      ent = want_dist_q ? d2_ent_i : ll2_ent_i;
      if (l2_bad_q) begin
        ent      = '0;
        ent.kind = ENT_BAD;
        ent.cl   = 4'(MAX_CL);
      end
    end else begin
      ent = want_dist_q ? d1_ent_i[0] : ll1_ent_i[0];
    end
  end

  assign bits_ok = end_i | ge_step_i;
  assign has_xb = (ent.kind == ENT_LEN) | (ent.kind == ENT_DIST);
  assign need = 5'(ent.cl) + (has_xb ? 5'(ent.xb) : 5'd0);
  assign xval = 13'((bb_i[STEP_BITS-1:0] >> ent.cl) & ((28'd1 << ent.xb) - 28'd1));
  assign trunc = (BCNT_W'(need) > bcnt_i);

  // Copy command of a distance step
  always_comb begin
    cf          = '0;
    cf.off      = pos_i;
    cf.distance = 16'(ent.val) + 16'(xval);
    cf.len      = len_q;
  end

  // Stored payload bytes this cycle: min(16, remaining, bytes in the buffer).
  assign s_avail  = 13'(bcnt_i >> 3);
  // Bits to the next byte boundary, in three bits (the subtraction wraps at 8).
  assign pad_bits = 3'd0 - pos_i[2:0];
  always_comb begin
    s_nb = 5'd16;
    if (srem_q < 16'd16) begin
      s_nb = 5'(srem_q);
    end
    if (s_avail < 13'(s_nb)) begin
      s_nb = 5'(s_avail);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Next state, consumption, commands and errors
  // -------------------------------------------------------------------------------------------
  always_comb begin
    state_d      = state_q;
    want_dist_d  = want_dist_q;
    len_d        = len_q;
    len_we       = 1'b0;
    srem_d       = srem_q;
    cons         = '0;
    cons_lb_o    = '0;
    cmd_valid_o  = 1'b0;
    cmd_o        = '0;
    cmd_o.kind   = CMD_LIT;
    fr_trl_start = 1'b0;
    l2_fast      = 1'b0;
    dh_start     = 1'b0;
    err_set      = 1'b0;
    err_st       = ST_DATA_ERR;
    err_code     = ERR_TRUNCATED;
    err_off      = OFF_END;
    case (state_q)
      D_HDR: begin
        cons = CONS_W'(fr_cons);
        if (fr_end) begin
          state_d = D_END;
        end else if (fr_hdr_done) begin
          state_d = D_BHDR;
        end
      end
      D_BHDR: begin
        if (held_o) begin
          // Halted before the block header: nothing consumed.
        end else if (bcnt_i < BCNT_W'(3)) begin
          err_set = end_i;
        end else if (bb_i[2:1] == 2'b00) begin
          cons    = CONS_W'(3);
          state_d = D_SALIGN;
        end else if (bb_i[2:1] == 2'b01) begin
          cons        = CONS_W'(3);
          want_dist_d = 1'b0;
          state_d     = D_FWAIT;
        end else if (bb_i[2:1] == 2'b10) begin
          cons        = CONS_W'(3);
          want_dist_d = 1'b0;
          dh_start    = 1'b1;
          state_d     = D_DYN;
        end else begin
          err_set  = 1'b1;
          err_code = ERR_BAD_BLOCK_TYPE;
          err_off  = OFF_POS;
        end
      end
      D_SALIGN: begin
        cons    = CONS_W'(pad_bits);
        state_d = D_SLEN;
      end
      D_SLEN: begin
        if (bcnt_i < BCNT_W'(32)) begin
          err_set = end_i;
        end else if (bb_i[31:16] != ~bb_i[15:0]) begin
          err_set  = 1'b1;
          err_code = ERR_BAD_STORED_LEN;
          err_off  = OFF_POS;
        end else begin
          cons    = CONS_W'(32);
          srem_d  = bb_i[15:0];
          state_d = D_SCOPY;
        end
      end
      D_SCOPY: begin
        if (srem_q == '0) begin
          state_d      = bfinal_q ? D_TRL : D_BHDR;
          fr_trl_start = bfinal_q;
        end else if (s_nb == '0) begin
          err_set = end_i;
        end else if (cmd_room) begin
          cons_lb_o   = CONS_W'({s_nb, 3'b000});
          srem_d      = srem_q - 16'(s_nb);
          cmd_valid_o = 1'b1;
          cmd_o.kind  = CMD_LIT;
          cmd_o.n     = s_nb;
          cmd_o.data  = bb_i[LANE_W-1:0];
        end
      end
      D_FWAIT: begin
        if (fix_valid_i && bld_idle_i) begin
          state_d = D_SYM;
        end
      end
      D_DYN: begin
        cons = CONS_W'(dh_cons);
        if (dh_fail) begin
          err_set  = 1'b1;
          err_code = dh_err;
          err_off  = (dh_err == ERR_TRUNCATED) ? OFF_END : OFF_POS;
        end else if (dh_susp) begin
          err_set = 1'b1;
        end else if (dh_done) begin
          state_d = D_DBUILD;
        end
      end
      D_DBUILD: begin
        if (bld_done_i && !breq_q) begin
          if (bld_fail_i) begin
            err_set  = 1'b1;
            err_code = bld_err_i;
            err_off  = OFF_POS;
          end else begin
            state_d = D_SYM;
          end
        end
      end
      D_SYM: begin
        // The loop's consumption (lp_cons, 0 unless its step is taken, formed without go) joins
        // cons below.
        if (lp_go) begin
          case (lp_kind)
            SK_LEN:  want_dist_d = 1'b1;
            SK_DIST: want_dist_d = 1'b0;
            SK_EOB: begin
              state_d      = bfinal_q ? D_TRL : D_BHDR;
              fr_trl_start = bfinal_q;
            end
            default: ;
          endcase
        end else if ((lp_kind == SK_SLOW) && (end_i || ge_loop_i)) begin
          // A long code at the current position: its rank is registered now and the
          // second-level read follows. Its command comes from D_L2W, two cycles on, after the
          // last push of the value stages (a step of the previous cycle pushes in the next).
          // Any other entry waits for the value stages to empty, then reads the first level.
          if (lp_link) begin
            l2_fast = 1'b1;
            state_d = D_L2;
          end else if (pipe_empty) begin
            state_d = D_SLOW;
          end
        end
      end
      // Single-step path: the read of D_SLOW at the current position gives the entry.
      D_SLOW:  state_d = D_SLOWU;
      D_SLOWU, D_L2W: begin
        if (bits_ok) begin
          if (ent.kind == ENT_LINK) begin
            if (state_q == D_SLOWU) begin
              state_d = D_L2A;
            end else begin
              err_set  = 1'b1;
              err_code = want_dist_q ? ERR_BAD_DIST_SYM : ERR_BAD_LITLEN_SYM;
              err_off  = OFF_POS;
            end
          end else if (trunc) begin
            err_set = 1'b1;
          end else if (!want_dist_q && (ent.kind == ENT_LIT)) begin
            if (cmd_room) begin
              cons        = CONS_W'(ent.cl);
              cmd_valid_o = 1'b1;
              cmd_o.kind  = CMD_LIT;
              cmd_o.n     = 5'd1;
              cmd_o.data  = LANE_W'(ent.val[7:0]);
              state_d     = D_SYM;
            end
          end else if (!want_dist_q && (ent.kind == ENT_LEN)) begin
            cons        = CONS_W'(need);
            len_we      = 1'b1;
            len_d       = ent.val[8:0] + 9'(xval);
            want_dist_d = 1'b1;
            state_d     = D_SYM;
          end else if (!want_dist_q && (ent.kind == ENT_EOB)) begin
            cons         = CONS_W'(ent.cl);
            state_d      = bfinal_q ? D_TRL : D_BHDR;
            fr_trl_start = bfinal_q;
          end else if (want_dist_q && (ent.kind == ENT_DIST)) begin
            if (cmd_room) begin
              cons        = CONS_W'(need);
              want_dist_d = 1'b0;
              cmd_valid_o = 1'b1;
              cmd_o.kind  = CMD_COPY;
              cmd_o.n     = '0;
              cmd_o.data  = LANE_W'(cf);
              state_d     = D_SYM;
            end
          end else begin
            err_set  = 1'b1;
            err_code = want_dist_q ? ERR_BAD_DIST_SYM : ERR_BAD_LITLEN_SYM;
            err_off  = OFF_POS;
          end
        end
      end
      D_L2A:   state_d = D_L2;
      D_L2:    state_d = D_L2W;
      D_TRL: begin
        cons = CONS_W'(fr_cons);
        if (fr_end) begin
          state_d = D_END;
        end
      end
      D_END: begin
        if (cmd_room) begin
          cmd_valid_o = 1'b1;
          cmd_o.kind  = CMD_END;
          state_d     = D_HALT;
        end
      end
      default: ;
    endcase
    // The value stages push only while the decoder is in the loop (the direct pushes above
    // happen only with the stages empty).
    if (v2_push) begin
      cmd_valid_o = 1'b1;
      cmd_o       = v2_cmd;
    end
    susp = 1'b0;
    // Every branch that sets err_set leaves cons at 0 (the dynamic header decoder consumes
    // nothing when it fails or suspends), so the error decision does not reach the bit reader.
    if (err_set) begin
      state_d = D_END;
      if ((err_code == ERR_TRUNCATED) && err_i) begin
        err_st   = ST_AXI_RD_ERR;
        err_code = (resp_i == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
        err_off  = OFF_ZERO;
      end else if ((err_code == ERR_TRUNCATED) && !last_i) begin
        // The source ended inside a field and the stream continues in a later job.
        susp = 1'b1;
      end
    end
  end

  always_comb begin
    err_rec        = '0;
    err_rec.status = err_st;
    err_rec.err    = err_code;
    if (susp) begin
      err_rec.status = ST_OK;
      err_rec.err    = ERR_NONE;
      err_rec.susp   = 1'b1;
    end
  end

  // Outside the stored-block copy the consumption is below 64 bits (a loop step at most 34, the
  // stored lengths 32, a framing field at most 63) and the lower bound is 0; in the copy the
  // consumption equals the lower bound, whole bytes known from registers. So cons = cons_lb +
  // cons_late, and the bit reader applies the late part last. cons holds the consumption of
  // every state but the loop (lp_cons, 0 outside D_SYM) and the stored-block copy (cons_lb_o, 0
  // outside D_SCOPY), so the three are joined by an OR. The window's late shift takes the late
  // part in two parts: the code at offset 0 of a loop step (cons_late1_o) and the rest
  // (cons_late2_o: the loop's second code or pending distance, or any other state's
  // consumption), so that the shift by the first part overlaps the selection of the second.
  // cons_late1_o + cons_late2_o = cons_late_o.
  assign cons_o = cons | lp_cons | cons_lb_o;
  assign cons_late_o = LATE_W'(cons) | LATE_W'(lp_cons);
  assign cons_late1_o = lp_cons1;
  assign cons_late2_o = LATE2_W'(cons) | lp_cons2;
  assign held_o = (state_q == D_BHDR) & halt_i & ~step_q;
  assign cmd_room = (cmd_level_i < CMDL_W'(CMD_DEPTH));
  assign end_rec_o = end_q;
  assign pos_o = pos_i;
  assign req_fix_o = (state_q == D_FWAIT) & ~fix_valid_i;
  assign req_dyn_o = (state_q == D_DBUILD) & breq_q;

  // -------------------------------------------------------------------------------------------
  // State at the end of the job (context save): the field the stream continues with
  // -------------------------------------------------------------------------------------------
  always_comb begin
    case (state_q)
      D_HDR:                                      sav_src = SV_HDR;
      D_BHDR:                                     sav_src = SV_BHDR;
      D_SLEN:                                     sav_src = SV_SLEN;
      D_SCOPY:                                    sav_src = SV_SCOPY;
      D_DYN:                                      sav_src = SV_DYN;
      D_SYM, D_SLOW, D_SLOWU, D_L2A, D_L2, D_L2W: sav_src = SV_HUFF;
      D_TRL:                                      sav_src = SV_TRL;
      default:                                    sav_src = SV_END;
    endcase
  end

  amp_ilane_dsav u_dsav (
    .src_i      (sav_src),
    .fmt_i      (fmt_i),
    .bits_i     (bb_i[31:0]),
    .cnt_i      (bcnt_i[5:0]),
    .bfinal_i   (bfinal_q),
    .dyn_i      (dyn_q),
    .want_dist_i(want_dist_q),
    .len_i      (len_q),
    .srem_i     (srem_q),
    .fr_state_i (fr_state),
    .fr_cnt_i   (fr_cnt),
    .fr_crc_i   (fr_crc),
    .fr_flg_i   (fr_flg),
    .fr_ended_i (fr_end && fr_rec.ended),
    .dh_phase_i (dh_phase),
    .hlit_i     (hlit_o),
    .hdist_i    (hdist_o),
    .hclen_i    (dh_hclen),
    .n_read_i   (dh_n_read),
    .prev_len_i (dh_prev),
    .cl_len_i   (dh_cl_len),
    .sav_o      (sav_d)
  );

  assign sav_o = sav_q;

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      state_q     <= D_IDLE;
      want_dist_q <= 1'b0;
      breq_q      <= 1'b0;
      step_q      <= 1'b0;
    end else begin
      // A step permits one block header; it is used when the header is taken.
      if (step_i && held_o) begin
        step_q <= 1'b1;
      end else if ((state_q == D_BHDR) && (state_d != D_BHDR)) begin
        step_q <= 1'b0;
      end
      if (start_i && rs_valid_i) begin
        case (rs_i.phase)
          PH_STREAM_HDR:                             state_q <= D_HDR;
          PH_BLOCK_HDR:                              state_q <= D_BHDR;
          PH_STORED_LEN:                             state_q <= D_SLEN;
          PH_STORED_DATA:                            state_q <= D_SCOPY;
          PH_DYN_COUNTS, PH_DYN_CLCODE, PH_DYN_LENS: state_q <= D_DYN;
          PH_HUFF:                                   state_q <= rs_i.dyn ? D_DBUILD : D_FWAIT;
          PH_TRAILER:                                state_q <= D_TRL;
          default:                                   state_q <= D_END;
        endcase
        want_dist_q <= (rs_i.phase == PH_HUFF) & rs_i.pend;
        breq_q      <= (rs_i.phase == PH_HUFF) & rs_i.dyn;
      end else begin
        state_q     <= start_i ? D_HDR : state_d;
        want_dist_q <= want_dist_d;
        // The request stands until the build takes it; the done pulse after that is its own.
        if ((state_q != D_DBUILD) && (state_d == D_DBUILD)) begin
          breq_q <= 1'b1;
        end else if (bld_ack_i) begin
          breq_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && rs_valid_i) begin
      len_q <= rs_i.pend_len;
      srem_q <= rs_i.stored_rem;
      bfinal_q <= rs_i.bfinal;
      dyn_q    <= rs_i.dyn | (rs_i.phase == PH_DYN_COUNTS) | (rs_i.phase == PH_DYN_CLCODE) |
          (rs_i.phase == PH_DYN_LENS);
    end else begin
      if (len_we) begin
        len_q <= len_d;
      end else if (v2_len_we) begin
        len_q <= v2_len;
      end
      srem_q <= srem_d;
      if ((state_q == D_BHDR) && (bcnt_i >= BCNT_W'(3))) begin
        bfinal_q <= bb_i[0];
        dyn_q    <= (bb_i[2:1] == 2'b10);
      end
    end
    if ((state_q == D_L2A) || l2_fast) begin
      l2_addr_q <= l2_rank;
      l2_bad_q  <= ~l2_hit;
    end
    if (start_i && rs_valid_i && (rs_i.phase == PH_END)) begin
      end_q          <= '0;
      end_q.status   <= ST_OK;
      end_q.consumed <= in_total_i;
      end_q.ended    <= 1'b1;
      sav_q          <= '0;
      sav_q.phase    <= PH_END;
      sav_q.gz_flg   <= rs_i.gz_flg;
    end else if (end_pend_q) begin
      end_q <= rec_full;
      sav_q <= sav_c_q;
    end
  end

  // The end record and the saved state are formed in every cycle before D_END and taken one
  // cycle after the decision to end: the decision (from the symbol loop, the dynamic header or
  // the single-step path) then drives one flop, not the enables of the record's flops. The
  // record is read when the output stage has finished, many cycles after the END command.
  assign end_take = (state_q != D_END) & (state_d == D_END);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      end_pend_q <= 1'b0;
    end else begin
      end_pend_q <= end_take & ~(start_i & rs_valid_i);
    end
  end

  // The trailer start reaches the framing parser one cycle after the decision (the end of the
  // final block, from the symbol loop): the decision then drives one flop, not the parser's
  // state. D_TRL waits for it; the parser's state in that cycle (R_HALT) consumes nothing.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      trl_start_q <= 1'b0;
    end else begin
      trl_start_q <= fr_trl_start & ~start_i;
    end
  end

  // The error verdict is captured without its offset: the offset's select, the position and
  // the count are registered and the offset (a 51-bit add) is formed from them in the cycle of
  // end_pend_q, so the decision reaches only narrow capture registers. The framing parser's
  // record is captured whole. A suspend keeps the offset 0 and the byte count of the end of the
  // bits present.
  always_ff @(posedge clk_i) begin
    if (state_q != D_END) begin
      rec_fr_q   <= (state_q == D_HDR || state_q == D_TRL) && fr_end;
      rec_q      <= (state_q == D_HDR || state_q == D_TRL) && fr_end ? fr_rec : err_rec;
      rec_off_q  <= err_off;
      rec_susp_q <= susp;
      rec_pos_q  <= pos_i;
      rec_bcnt_q <= bcnt_i;
      sav_c_q    <= sav_d;
    end
  end

  always_comb begin
    case (rec_off_q)
      OFF_END: rec_off_val = rec_pos_q + POS_W'(rec_bcnt_q);
      OFF_POS: rec_off_val = rec_pos_q;
      default: rec_off_val = '0;
    endcase
    rec_full = rec_q;
    if (!rec_fr_q) begin
      rec_full.off      = rec_susp_q ? '0 : rec_off_val;
      rec_full.consumed = SBYTE_W'(rec_off_val >> 3);
    end
  end
endmodule : amp_ilane_dec
