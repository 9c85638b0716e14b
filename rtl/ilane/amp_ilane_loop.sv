// amp_ilane_loop: symbol loop and value stages of the inflate lane's block decoder. The loop
// decides each cycle the step the decoder takes: two literals, one literal, a length with its
// distance, a lone length or distance, or the end of block (step_o; the bits a taken step
// consumes in cons_o, else 0), from the loop tables (flops, kind and bits of each code) read at
// every offset a step can need, in parallel (NLOFS and NDOFS fixed offsets of the registered
// window; the entry at offset 0 then selects among them); go_o says the step is taken (sym_i,
// bits present, room in the command FIFO for every push still in the value stages). The symbol
// values follow two stages behind: V1 reads the first-level RAMs at the step's offsets from the
// registered window of the step; V2 forms the literal bytes or the copy fields and pushes the
// command (push_o, cmd_o; a lone length loads len_we_o / len_o instead). With the stages empty
// (empty_o) the V1 addresses serve the decoder's single-step path at the current position.
// Timing: window register, one table read, a 16-to-1 selection, the step's kind and bits; the
// consumption then drives only the late part of the bit buffer's shift.
// Latency: the command of a step two cycles after the step. No handshake: pushes are issued
// only when the registered FIFO level, counted with the stages, leaves room.
module amp_ilane_loop
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   clr_i,
  // Decoder state
  input  logic                                   sym_i,        // the decoder is in the loop
  input  logic                                   want_dist_i,  // a length waits for its distance
  input  logic     [          8:0]               len_i,        // length of the pending distance
  // Bit reader window
  input  logic     [LOOP_BITS-1:0]               bb_i,         // first bits of the window
  input  logic     [   BCNT_W-1:0]               bcnt_i,       // a register
  input  logic                                   ge_loop_i,    // bcnt_i >= LOOP_BITS, a register
  input  logic                                   end_i,
  input  logic     [    POS_W-1:0]               pos_i,
  // Loop tables (combinational reads at fixed window offsets)
  output logic     [    NLOFS-1:0][LL1_BITS-1:0] tll_addr_o,
  output logic     [    NDOFS-1:0][ D1_BITS-1:0] td_addr_o,
  input  tll_t     [    NLOFS-1:0]               tll_i,
  input  td_t      [    NDOFS-1:0]               td_i,
  // First-level RAM reads (data one cycle after the address)
  output logic     [    NCAND-1:0][LL1_BITS-1:0] ll1_addr_o,
  output logic     [   NDCAND-1:0][ D1_BITS-1:0] d1_addr_o,
  input  lut_ent_t [    NCAND-1:0]               ll1_ent_i,
  input  lut_ent_t [   NDCAND-1:0]               d1_ent_i,
  // Step of this cycle
  input  logic     [   CMDL_W-1:0]               cmd_level_i,
  output step_e                                  step_o,
  output logic     [   CONS_W-1:0]               cons_o,
  output logic     [  LATE1_W-1:0]               cons1_o,      // first code of the step
  output logic     [  LATE2_W-1:0]               cons2_o,      // rest: cons_o = cons1_o + cons2_o
  output logic                                   go_o,
  output logic                                   link_o,       // a long code at offset 0
  output logic                                   empty_o,
  // V2: command push, or the length of a lone length step
  output logic                                   push_o,
  output cmd_t                                   cmd_o,
  output logic                                   len_we_o,
  output logic     [          8:0]               len_o
);
  // Parameter check: the code at offset 0 with its extra bits fits the first part of the
  // consumption.
  if ((LL1_BITS + LEN_XB_MAX) >= (2 ** LATE1_W)) begin : g_param_check
    $error("amp_ilane_loop: LL1_BITS + LEN_XB_MAX must be below 2 ** LATE1_W");
  end

  tll_t                       e0;
  logic  [    OFS_W-1:0]      sel;
  logic  [    NDOFS-1:0]      lit_at;
  logic  [    NDOFS-1:0]      lit2_fit_at;
  logic  [    NDOFS-1:0]      room_neg_at;
  logic  [    NDOFS-1:0]      room_big_at;
  logic  [    NDOFS-1:0][4:0] room_at;
  logic                       e0_fit;
  logic                       ed0_fit;
  logic                       e0_code;
  logic                       sec_ok;
  logic  [          4:0]      sec_t;
  logic  [  LATE1_W-1:0]      lp_c1;
  logic  [  LATE2_W-1:0]      lp_c2;
  logic  [    NDOFS-1:0][4:0] lit2_cons_at;
  logic  [    NDOFS-1:0]      pair_ok_at;
  logic  [    NDOFS-1:0][5:0] pair_cons_at;
  logic                       lit2_ok;
  logic  [          4:0]      lit2_cons;
  logic                       pair_ok;
  logic  [          5:0]      pair_cons;
  td_t                        ed0;
  step_e                      lp_kind;
  logic  [   CONS_W-1:0]      lp_cons;
  logic  [          4:0]      lp_l1;
  logic                       room_ok;
  logic                       take;
  logic                       v1_valid_q;
  step_e                      v1_kind_q;
  logic  [LOOP_BITS-1:0]      v1_w_q;
  logic  [          4:0]      v1_l1_q;
  logic  [    POS_W-1:0]      v1_pos_q;
  logic                       v2_valid_q;
  step_e                      v2_kind_q;
  logic  [LOOP_BITS-1:0]      v2_w_q;
  logic  [          4:0]      v2_l1_q;
  logic  [    POS_W-1:0]      v2_pos_q;
  logic  [          8:0]      v2_len;

  // -------------------------------------------------------------------------------------------
  // Step selection. No read address depends on another read: every port reads at a fixed
  // offset of the registered window, and the sums and fit checks of each candidate second code
  // are formed per offset beside the entry at offset 0, which then selects one of them. A
  // literal pair's second code starts at offset e0.t (1 .. LL1_BITS), a pair's distance at
  // e0.t (1 .. LL1_BITS + LEN_XB_MAX), a pending distance at offset 0.
  // -------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NLOFS; p++) begin : g_tll_addr
    assign tll_addr_o[p] = bb_i[p+:LL1_BITS];
  end

  for (genvar p = 0; p < NDOFS; p++) begin : g_td_addr
    assign td_addr_o[p] = bb_i[p+:D1_BITS];
  end

  assign e0  = tll_i[0];
  assign ed0 = td_i[0];
  // A literal's or a length's bits are at most LL1_BITS + LEN_XB_MAX, below NDOFS.
  assign sel = OFS_W'(e0.t);

  // Bits present behind each offset p, from the bit count register alone (in parallel with the
  // table reads): a code of t bits at offset p fits when t <= bcnt - p. room_neg_at: fewer than p
  // bits; room_big_at: 32 or more bits behind p, so any code fits; else the low five bits
  // room_at are compared with t. The fit of a table entry is then a 5-bit compare, with no add
  // in front of it.
  function automatic logic fits(input logic neg, input logic big, input logic [4:0] room,
                                input logic [4:0] t);
    return ~neg & (big | (t <= room));
  endfunction

  always_comb begin
    room_neg_at = '0;
    room_big_at = '0;
    room_at     = '0;
    for (int unsigned p = 0; p < NDOFS; p++) begin
      logic [BCNT_W:0] r;
      r              = {1'b0, bcnt_i} - (BCNT_W + 1)'(p);
      room_neg_at[p] = r[BCNT_W];
      room_big_at[p] = (r[BCNT_W-1:5] != '0);
      room_at[p]     = r[4:0];
    end
  end

  // Candidate second codes, one per offset: offset 0 has none (a code has at least one bit),
  // and no literal code of the first level ends past offset LL1_BITS. The sums p + t are the
  // consumption of the step (cons_o); the shift of the window takes the two parts apart.
  always_comb begin
    lit_at       = '0;
    lit2_fit_at  = '0;
    lit2_cons_at = '0;
    for (int unsigned p = 1; p < NLOFS; p++) begin
      lit_at[p]       = (tll_i[p].k == TK_LIT);
      lit2_cons_at[p] = 5'(p) + tll_i[p].t;
      lit2_fit_at[p]  = fits(room_neg_at[p], room_big_at[p], room_at[p], tll_i[p].t);
    end
  end

  always_comb begin
    pair_ok_at   = '0;
    pair_cons_at = '0;
    for (int unsigned p = 1; p < NDOFS; p++) begin
      pair_cons_at[p] = 6'(p) + 6'(td_i[p].t);
      pair_ok_at[p]   = td_i[p].ok & fits(room_neg_at[p], room_big_at[p], room_at[p], td_i[p].t);
    end
  end

  // Selected by the bits of the code at offset 0.
  assign lit2_ok = lit_at[sel] & lit2_fit_at[sel];
  assign lit2_cons = lit2_cons_at[sel];
  assign pair_ok = pair_ok_at[sel];
  assign pair_cons = pair_cons_at[sel];

  assign e0_fit = fits(1'b0, room_big_at[0], room_at[0], e0.t);
  assign ed0_fit = fits(1'b0, room_big_at[0], room_at[0], ed0.t);

  always_comb begin
    lp_kind = SK_SLOW;
    lp_cons = '0;
    lp_l1   = '0;
    if (!want_dist_i) begin
      if (!e0_fit) begin
        lp_kind = SK_SLOW;
      end else begin
        case (e0.k)
          TK_LIT: begin
            lp_l1 = e0.t;
            if (lit2_ok) begin
              lp_kind = SK_LIT2;
              lp_cons = CONS_W'(lit2_cons);
            end else begin
              lp_kind = SK_LIT1;
              lp_cons = CONS_W'(e0.t);
            end
          end
          TK_LEN: begin
            lp_l1 = e0.t;
            if (pair_ok) begin
              lp_kind = SK_PAIR;
              lp_cons = CONS_W'(pair_cons);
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
    end else if (ed0.ok && ed0_fit) begin
      lp_kind = SK_DIST;
      lp_cons = CONS_W'(ed0.t);
    end
  end

  // The same consumption in two parts for the window's late shift: the code at offset 0
  // (lp_c1, known from the offset-0 read) and the second code of a pair or the pending
  // distance (lp_c2, after the selection by e0.t). lp_c1 + lp_c2 = lp_cons in every case;
  // neither needs the sums p + t.
  assign e0_code = (e0.k != TK_SLOW) & e0_fit;
  assign sec_ok  = (e0.k == TK_LIT) ? (lit_at[sel] & lit2_fit_at[sel]) :
      (e0.k == TK_LEN) ? pair_ok_at[sel] : 1'b0;
  assign sec_t = (e0.k == TK_LIT) ? tll_i[sel].t : td_i[sel].t;

  always_comb begin
    lp_c1 = '0;
    lp_c2 = '0;
    if (!want_dist_i) begin
      if (e0_code) begin
        lp_c1 = LATE1_W'(e0.t);
        if (sec_ok) begin
          lp_c2 = LATE2_W'(sec_t);
        end
      end
    end else if (ed0.ok && ed0_fit) begin
      lp_c2 = LATE2_W'(ed0.t);
    end
  end

  // A step is taken with its bits present (or at the end of the source) and room in the
  // command FIFO for every push still in the value stages; the end of block waits until the
  // value stages are empty (commands stay in stream order), as does the single-step path.
  assign empty_o = ~v1_valid_q & ~v2_valid_q;
  assign room_ok = (4'(cmd_level_i) + 4'(v1_valid_q) + 4'(v2_valid_q) + 4'd1) <= 4'(CMD_DEPTH);
  assign go_o = sym_i & (end_i | ge_loop_i) & room_ok &
      (lp_kind != SK_SLOW) & ((lp_kind != SK_EOB) | empty_o);
  // The loop tables mark a long code (link entry) by a non-zero bit count and a pattern with no
  // code by zero, both of the slow kind.
  assign link_o = want_dist_i ? (~ed0.ok & (ed0.t != '0)) : ((e0.k == TK_SLOW) & (e0.t != '0));
  assign step_o = lp_kind;
  // The consumption of a taken step, 0 otherwise. A step not taken for its kind (the slow kind)
  // has lp_cons 0 already, so the gate needs only the conditions known before the selection
  // by e0.t: the loop state, the bits present, FIFO room, and an end of block at offset 0
  // waiting for the value stages. Equal to go_o ? lp_cons : 0.
  assign take = sym_i & (end_i | ge_loop_i) & room_ok &
      ~(~want_dist_i & (e0.k == TK_EOB) & ~empty_o);
  assign cons_o = take ? lp_cons : '0;
  assign cons1_o = take ? lp_c1 : '0;
  assign cons2_o = take ? lp_c2 : '0;

  // -------------------------------------------------------------------------------------------
  // Value stages. V1: first-level RAM reads at the step's offsets (copy 0 at the step, copy 1 at
  // the second literal, the distance copy at the distance code); with the stages empty the
  // reads serve the single-step path at the current position. V2: values and the command.
  // -------------------------------------------------------------------------------------------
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
    vf.len = (v2_kind_q == SK_DIST) ? len_i : v2_len;
    cmd_o = '0;
    push_o = v2_valid_q & (v2_kind_q != SK_LEN);
    case (v2_kind_q)
      SK_LIT1: begin
        cmd_o.kind = CMD_LIT;
        cmd_o.n    = 5'd1;
        cmd_o.data = LANE_W'(ll1_ent_i[0].val[7:0]);
      end
      SK_LIT2: begin
        cmd_o.kind = CMD_LIT;
        cmd_o.n    = 5'd2;
        cmd_o.data = LANE_W'({ll1_ent_i[1].val[7:0], ll1_ent_i[0].val[7:0]});
      end
      default: begin
        cmd_o.kind = CMD_COPY;
        cmd_o.data = LANE_W'(vf);
      end
    endcase
  end

  assign len_we_o = v2_valid_q & (v2_kind_q == SK_LEN);
  assign len_o    = v2_len;

  // V1 takes the loop's step with the window it was decoded from, V2 follows.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      v1_valid_q <= 1'b0;
      v2_valid_q <= 1'b0;
    end else begin
      v1_valid_q <= go_o & (lp_kind != SK_EOB);
      v2_valid_q <= v1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_o) begin
      v1_kind_q <= lp_kind;
      v1_w_q    <= bb_i;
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
endmodule : amp_ilane_loop
