// amp_ilane_dec: block decoder of the inflate lane. Runs the framing parser (amp_ilane_frame),
// block headers, dynamic block headers (amp_ilane_dhdr, then the table build of amp_ilane_build),
// stored blocks (up to 16 payload bytes per cycle) and the Huffman symbol loop; pushes literal,
// copy and end commands to the copy engine in stream order.
// Symbol loop: one step per cycle from the loop tables (flops, kind and bits of each
// first-level code, read at any offset of the registered window in the same cycle): two
// literals, one literal, a length with its distance, a lone length or distance, or the end of
// block. The loop needs only the bits each step consumes; the symbol values follow two stages
// behind (V1: first-level RAM reads at the step's offsets from the registered window of the
// step; V2: values with their extra bits, the command pushed). A code longer than the first
// level or a bit pattern with no code goes to the single-step path once the stages are empty:
// one RAM read at the current position, then the step (a long code through its rank among the
// long codes and a second-level read, three more cycles).
// A job that is not the stream's last stops before the first field cut by the end of its
// source (suspend); a restore starts at the phase of a context record. sav_o is the state at
// the end of the job (valid with end_rec_o). Handshake: cmd_valid_o is a push, issued only
// while cmd_room (FIFO not full, registered). end_rec_o holds the verdict from the END
// command on, until clr_i.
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
  // Bit reader
  input  logic       [    BB_W-1:0]               bb_i,
  input  logic       [  BCNT_W-1:0]               bcnt_i,
  input  logic                                    end_i,
  input  logic                                    err_i,
  input  logic       [         1:0]               resp_i,
  input  logic       [   POS_W-1:0]               pos_i,
  output logic       [  CONS_W-1:0]               cons_o,
  output logic       [  CONS_W-1:0]               cons_lb_o,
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
  output logic       [LL1_BITS-1:0]               tll0_addr_o,
  output logic       [LL1_BITS-1:0]               tll1_addr_o,
  output logic       [ D1_BITS-1:0]               td_addr_o,
  input  tll_t                                    tll0_i,
  input  tll_t                                    tll1_i,
  input  td_t                                     td_i,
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

  // Steps of the symbol loop, carried through the value stages.
  typedef enum logic [2:0] {
    SK_NONE,
    SK_LIT1,
    SK_LIT2,
    SK_PAIR,
    SK_LEN,
    SK_DIST,
    SK_EOB,
    SK_SLOW
  } step_e;

  dec_state_e                         state_q;
  dec_state_e                         state_d;
  logic                               bfinal_q;
  logic                               dyn_q;
  logic                               want_dist_q;
  logic                               want_dist_d;
  logic         [          8:0]       len_q;
  logic         [          8:0]       len_d;
  logic                               len_we;
  logic         [         15:0]       srem_q;
  logic         [         15:0]       srem_d;
  logic         [    L2_AW-1:0]       l2_addr_q;
  logic                               l2_bad_q;
  logic                               breq_q;
  dec_end_t                           end_q;
  dec_end_t                           err_rec;
  logic                               err_set;
  logic         [          7:0]       err_st;
  logic         [          7:0]       err_code;
  logic         [    POS_W-1:0]       err_off;
  logic                               susp;
  ctx_state_t                         sav_q;
  ctx_state_t                         sav_d;
  // Framing parser
  logic                               fr_hdr_start;
  logic                               fr_trl_start;
  logic                               fr_hdr_done;
  logic         [          5:0]       fr_cons;
  logic                               fr_end;
  dec_end_t                           fr_rec;
  logic         [          4:0]       fr_state;
  logic         [          7:0]       fr_flg;
  logic         [         15:0]       fr_cnt;
  logic         [         31:0]       fr_crc;
  // Dynamic header
  logic                               dh_start;
  logic                               dh_rs;
  logic         [          4:0]       dh_cons;
  logic                               dh_done;
  logic                               dh_fail;
  logic         [          7:0]       dh_err;
  logic                               dh_susp;
  phase_e                             dh_phase;
  logic         [          4:0]       dh_hclen;
  logic         [          8:0]       dh_n_read;
  logic         [          3:0]       dh_prev;
  logic         [   NCLSYM-1:0][ 2:0] dh_cl_len;
  // Symbol step
  lut_ent_t                           ent;
  logic                               bits_ok;
  logic                               has_xb;
  logic         [          4:0]       need;
  logic         [         12:0]       xval;
  logic                               trunc;
  logic         [   CONS_W-1:0]       cons;
  copy_fields_t                       cf;
  // Long codes
  logic         [         14:0]       lv;
  logic         [ LL_NLONG-1:0][15:0] lc_ll;
  logic         [  D_NLONG-1:0][15:0] lc_d;
  logic         [    L2_AW-1:0]       l2_rank;
  logic                               l2_hit;
  // Loop and value stages
  tll_t                               e0;
  tll_t                               e1;
  td_t                                ed;
  step_e                              lp_kind;
  logic         [   CONS_W-1:0]       lp_cons;
  logic         [          4:0]       lp_l1;
  logic                               lp_go;
  logic                               pipe_empty;
  logic                               room_ok;
  logic                               v1_valid_q;
  step_e                              v1_kind_q;
  logic         [LOOP_BITS-1:0]       v1_w_q;
  logic         [          4:0]       v1_l1_q;
  logic         [    POS_W-1:0]       v1_pos_q;
  logic                               v2_valid_q;
  step_e                              v2_kind_q;
  logic         [LOOP_BITS-1:0]       v2_w_q;
  logic         [          4:0]       v2_l1_q;
  logic         [    POS_W-1:0]       v2_pos_q;
  logic                               v2_push;
  cmd_t                               v2_cmd;
  logic         [          8:0]       v2_len;
  logic                               cmd_room;
  // Stored blocks
  logic         [          4:0]       s_nb;
  logic         [         12:0]       s_avail;
  logic         [          2:0]       pad_bits;

  amp_ilane_frame u_frame (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .fmt_i      (fmt_i),
    .last_i     (last_i),
    .hdr_start_i(fr_hdr_start),
    .trl_start_i(fr_trl_start),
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
  // Symbol loop: bits of the next step from the loop tables at the registered window
  // -------------------------------------------------------------------------------------------
  assign tll0_addr_o = bb_i[LL1_BITS-1:0];
  assign tll1_addr_o = bb_i[8'(tll0_i.t)+:LL1_BITS];
  assign td_addr_o = want_dist_q ? bb_i[D1_BITS-1:0] : bb_i[8'(tll0_i.t)+:D1_BITS];
  assign e0 = tll0_i;
  assign e1 = tll1_i;
  assign ed = td_i;

  always_comb begin
    lp_kind = SK_SLOW;
    lp_cons = '0;
    lp_l1   = '0;
    if (!want_dist_q) begin
      if (BCNT_W'(e0.t) > bcnt_i) begin
        lp_kind = SK_SLOW;
      end else begin
        case (e0.k)
          TK_LIT: begin
            lp_l1 = e0.t;
            if ((e1.k == TK_LIT) && (BCNT_W'(e0.t) + BCNT_W'(e1.t) <= bcnt_i)) begin
              lp_kind = SK_LIT2;
              lp_cons = CONS_W'(e0.t) + CONS_W'(e1.t);
            end else begin
              lp_kind = SK_LIT1;
              lp_cons = CONS_W'(e0.t);
            end
          end
          TK_LEN: begin
            lp_l1 = e0.t;
            if (ed.ok && (BCNT_W'(e0.t) + BCNT_W'(ed.t) <= bcnt_i)) begin
              lp_kind = SK_PAIR;
              lp_cons = CONS_W'(e0.t) + CONS_W'(ed.t);
            end else begin
              lp_kind = SK_LEN;
              lp_cons = CONS_W'(e0.t);
            end
          end
          TK_EOB: begin
            lp_kind = SK_EOB;
            lp_cons = CONS_W'(e0.t);
          end
          default: lp_kind = SK_SLOW;
        endcase
      end
    end else if (ed.ok && (BCNT_W'(ed.t) <= bcnt_i)) begin
      lp_kind = SK_DIST;
      lp_cons = CONS_W'(ed.t);
    end
  end

  // A step is taken with its bits present (or at the end of the source) and room in the
  // command FIFO for every push still in the value stages; the end of block and the
  // single-step path wait until the value stages are empty (commands stay in stream order).
  assign pipe_empty = ~v1_valid_q & ~v2_valid_q;
  assign room_ok = (4'(cmd_level_i) + 4'(v1_valid_q) + 4'(v2_valid_q) + 4'd1) <= 4'(CMD_DEPTH);
  assign lp_go = (state_q == D_SYM) & (end_i | (bcnt_i >= BCNT_W'(LOOP_BITS))) & room_ok &
      (lp_kind != SK_SLOW) & ((lp_kind != SK_EOB) | pipe_empty);

  // -------------------------------------------------------------------------------------------
  // Value stages. V1: first-level RAM reads at the step's offsets (copy 0 at the step, copy 1 at
  // the second literal, the distance copy at the distance code); with the stages empty the
  // reads serve the single-step path at the current position. V2: values and the command.
  // -------------------------------------------------------------------------------------------
  assign re_o = 1'b1;
  always_comb begin
    if (v1_valid_q) begin
      ll1_addr_o[0] = v1_w_q[LL1_BITS-1:0];
      ll1_addr_o[1] = v1_w_q[6'(v1_l1_q)+:LL1_BITS];
      d1_addr_o[0]  = (v1_kind_q == SK_DIST) ? v1_w_q[D1_BITS-1:0] : v1_w_q[6'(v1_l1_q)+:D1_BITS];
    end else begin
      ll1_addr_o[0] = bb_i[LL1_BITS-1:0];
      ll1_addr_o[1] = bb_i[LL1_BITS-1:0];
      d1_addr_o[0]  = bb_i[D1_BITS-1:0];
    end
  end

  always_comb begin
    logic         [ 4:0] lx;
    logic         [12:0] dx;
    logic         [ 5:0] dofs;
    copy_fields_t        vf;
    lx = 5'((v2_w_q >> ll1_ent_i[0].cl) & ((LOOP_BITS'(1) << ll1_ent_i[0].xb) - 1'b1));
    dofs = (v2_kind_q == SK_DIST) ? 6'd0 : 6'(v2_l1_q);
    dx = 13'((v2_w_q >> (dofs + 6'(d1_ent_i[0].cl))) & ((LOOP_BITS'(1) << d1_ent_i[0].xb) - 1'b1));
    v2_len = ll1_ent_i[0].val[8:0] + 9'(lx);
    vf = '0;
    vf.off = v2_pos_q + POS_W'(dofs);
    vf.distance = 16'(d1_ent_i[0].val) + 16'(dx);
    vf.len = (v2_kind_q == SK_DIST) ? len_q : v2_len;
    v2_cmd = '0;
    v2_push = v2_valid_q & (v2_kind_q != SK_LEN);
    case (v2_kind_q)
      SK_LIT1: begin
        v2_cmd.kind = CMD_LIT;
        v2_cmd.n    = 5'd1;
        v2_cmd.data = LANE_W'(ll1_ent_i[0].val[7:0]);
      end
      SK_LIT2: begin
        v2_cmd.kind = CMD_LIT;
        v2_cmd.n    = 5'd2;
        v2_cmd.data = LANE_W'({ll1_ent_i[1].val[7:0], ll1_ent_i[0].val[7:0]});
      end
      default: begin
        v2_cmd.kind = CMD_COPY;
        v2_cmd.data = LANE_W'(vf);
      end
    endcase
  end

  // Long code: the code length is the shortest length above the first level whose limit
  // exceeds the leading bits (most significant first); the rank is its offset from the first
  // code of that length plus the long codes of shorter lengths.
  always_comb begin
    for (int unsigned i = 0; i < 15; i++) begin
      lv[14-i] = bb_i[i];
    end
    for (int unsigned k = 0; k < D_NLONG; k++) begin
      lc_d[k] = 16'(lv >> (MAX_CL - D1_BITS - 1 - k));
    end
    for (int unsigned k = 0; k < LL_NLONG; k++) begin
      lc_ll[k] = 16'(lv >> (MAX_CL - LL1_BITS - 1 - k));
    end
  end

  always_comb begin
    l2_hit  = 1'b0;
    l2_rank = '0;
    if (want_dist_q) begin
      for (int k = D_NLONG - 1; k >= 0; k--) begin
        if (lc_d[k] < d_lim_i[k]) begin
          l2_hit  = 1'b1;
          l2_rank = d_rbase_i[k] + L2_AW'(lc_d[k] - d_first_i[k]);
        end
      end
    end else begin
      for (int k = LL_NLONG - 1; k >= 0; k--) begin
        if (lc_ll[k] < ll_lim_i[k]) begin
          l2_hit  = 1'b1;
          l2_rank = ll_rbase_i[k] + L2_AW'(lc_ll[k] - ll_first_i[k]);
        end
      end
    end
  end

  assign l2_re_o = (state_q == D_L2);
  assign ll2_addr_o = l2_addr_q;
  assign d2_addr_o = D2_AW'(l2_addr_q);

  // -------------------------------------------------------------------------------------------
  // Symbol step (the loop: entry -> consumption -> next entry select)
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

  assign bits_ok = end_i | (bcnt_i >= BCNT_W'(STEP_BITS));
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
    dh_start     = 1'b0;
    err_set      = 1'b0;
    err_st       = ST_DATA_ERR;
    err_code     = ERR_TRUNCATED;
    err_off      = pos_i + POS_W'(bcnt_i);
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
        if (bcnt_i < BCNT_W'(3)) begin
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
          err_off  = pos_i;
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
          err_off  = pos_i;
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
          cons        = CONS_W'({s_nb, 3'b000});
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
          err_off  = (dh_err == ERR_TRUNCATED) ? pos_i + POS_W'(bcnt_i) : pos_i;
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
            err_off  = pos_i;
          end else begin
            state_d = D_SYM;
          end
        end
      end
      D_SYM: begin
        if (lp_go) begin
          cons = lp_cons;
          case (lp_kind)
            SK_LEN:  want_dist_d = 1'b1;
            SK_DIST: want_dist_d = 1'b0;
            SK_EOB: begin
              state_d      = bfinal_q ? D_TRL : D_BHDR;
              fr_trl_start = bfinal_q;
            end
            default: ;
          endcase
        end else if ((lp_kind == SK_SLOW) && pipe_empty &&
                     (end_i || (bcnt_i >= BCNT_W'(LOOP_BITS)))) begin
          state_d = D_SLOW;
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
              err_off  = pos_i;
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
            err_off  = pos_i;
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
    if (err_set) begin
      cons    = '0;
      state_d = D_END;
      if ((err_code == ERR_TRUNCATED) && err_i) begin
        err_st   = ST_AXI_RD_ERR;
        err_code = (resp_i == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
        err_off  = '0;
      end else if ((err_code == ERR_TRUNCATED) && !last_i) begin
        // The source ended inside a field and the stream continues in a later job.
        susp = 1'b1;
      end
    end
  end

  always_comb begin
    err_rec          = '0;
    err_rec.status   = err_st;
    err_rec.err      = err_code;
    err_rec.off      = err_off;
    err_rec.consumed = SBYTE_W'(err_off >> 3);
    if (susp) begin
      err_rec.status = ST_OK;
      err_rec.err    = ERR_NONE;
      err_rec.off    = '0;
      err_rec.susp   = 1'b1;
    end
  end

  assign cons_o = cons;
  assign cmd_room = (cmd_level_i < CMDL_W'(CMD_DEPTH));
  assign end_rec_o = end_q;
  assign pos_o = pos_i;
  assign req_fix_o = (state_q == D_FWAIT) & ~fix_valid_i;
  assign req_dyn_o = (state_q == D_DBUILD) & breq_q;

  // -------------------------------------------------------------------------------------------
  // State at the end of the job (context save): the field the stream continues with
  // -------------------------------------------------------------------------------------------
  always_comb begin
    sav_d             = '0;
    sav_d.residue     = bb_i[31:0];
    sav_d.residue_cnt = 6'(bcnt_i);
    case (state_q)
      D_HDR: begin
        sav_d.phase     = PH_STREAM_HDR;
        sav_d.hdr_state = fr_state;
        sav_d.hdr_cnt   = fr_cnt;
        sav_d.hdr_crc   = (fmt_i == FMT_GZIP) ? fr_crc : 32'h0;
      end
      D_BHDR:  sav_d.phase = PH_BLOCK_HDR;
      D_SLEN: begin
        sav_d.phase  = PH_STORED_LEN;
        sav_d.bfinal = bfinal_q;
      end
      D_SCOPY: begin
        sav_d.phase      = PH_STORED_DATA;
        sav_d.bfinal     = bfinal_q;
        sav_d.stored_rem = srem_q;
      end
      D_DYN: begin
        sav_d.phase  = dh_phase;
        sav_d.bfinal = bfinal_q;
        sav_d.dyn    = 1'b1;
        if (dh_phase != PH_DYN_COUNTS) begin
          sav_d.hlit   = hlit_o;
          sav_d.hdist  = hdist_o;
          sav_d.hclen  = dh_hclen;
          sav_d.cl_len = dh_cl_len;
        end
        sav_d.n_read   = dh_n_read;
        sav_d.prev_len = ((dh_phase == PH_DYN_LENS) && (dh_n_read != '0)) ? dh_prev : 4'd0;
      end
      D_SYM, D_SLOW, D_SLOWU, D_L2A, D_L2, D_L2W: begin
        sav_d.phase    = PH_HUFF;
        sav_d.bfinal   = bfinal_q;
        sav_d.dyn      = dyn_q;
        sav_d.pend     = want_dist_q;
        sav_d.pend_len = want_dist_q ? len_q : 9'd0;
        if (dyn_q) begin
          sav_d.hlit  = hlit_o;
          sav_d.hdist = hdist_o;
          sav_d.hclen = dh_hclen;
        end
      end
      D_TRL: begin
        sav_d.phase     = fr_end && fr_rec.ended ? PH_END : PH_TRAILER;
        sav_d.hdr_state = fr_state;
      end
      default: sav_d.phase = PH_END;
    endcase
    if (sav_d.phase == PH_END) begin
      sav_d       = '0;
      sav_d.phase = PH_END;
    end
    // The gzip FLG byte stays from its read to the end of the stream (0 before and for zlib
    // and raw streams: the parser clears it at the start of a stream).
    sav_d.gz_flg = fr_flg;
  end

  assign sav_o = sav_q;

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      state_q     <= D_IDLE;
      want_dist_q <= 1'b0;
      breq_q      <= 1'b0;
    end else begin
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

  // Value stages: V1 takes the loop's step with the window it was decoded from, V2 follows.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      v1_valid_q <= 1'b0;
      v2_valid_q <= 1'b0;
    end else begin
      v1_valid_q <= lp_go & (lp_kind != SK_EOB);
      v2_valid_q <= v1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lp_go) begin
      v1_kind_q <= lp_kind;
      v1_w_q    <= bb_i[LOOP_BITS-1:0];
      v1_l1_q   <= lp_l1;
      v1_pos_q  <= pos_i;
    end
    if (v1_valid_q) begin
      v2_kind_q <= v1_kind_q;
      v2_w_q    <= v1_w_q;
      v2_l1_q   <= v1_l1_q;
      v2_pos_q  <= v1_pos_q;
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
      end else if (v2_valid_q && (v2_kind_q == SK_LEN)) begin
        len_q <= v2_len;
      end
      srem_q <= srem_d;
      if ((state_q == D_BHDR) && (bcnt_i >= BCNT_W'(3))) begin
        bfinal_q <= bb_i[0];
        dyn_q    <= (bb_i[2:1] == 2'b10);
      end
    end
    if (state_q == D_L2A) begin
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
    end else if ((state_q != D_END) && (state_d == D_END)) begin
      end_q <= (state_q == D_HDR || state_q == D_TRL) && fr_end ? fr_rec : err_rec;
      sav_q <= sav_d;
    end
  end
endmodule : amp_ilane_dec
