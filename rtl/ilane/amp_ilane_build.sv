// amp_ilane_build: code-length store and table build of the inflate lane. Code lengths arrive
// one per cycle (dynamic header decoder or context restore) into a 320 x 4 RAM with a valid bit
// per index and per-table counts of each length. A build (fixed code, or the stored lengths of a
// dynamic block) runs: K, 15 cycles, the unused-code count (oversubscribed, incomplete), the
// first canonical code of each length, the long-code limits and ranks;
// then W, one symbol per cycle in index order, each code written at every first-level index whose
// low bits are its bit-reversed code (2^(root - length) cycles; a literal/length code shorter
// than its root writes both halves of its table at once, w1_pair_o, 2^(root - 1 - length)
// cycles), or, for a code longer than the first level, a link entry at its first-level prefix
// and its entry at its rank in the second-level table; then the no-code entries of a single
// one-bit code or an empty distance code. Build time: 15 + 2 + sum over symbols of max(1, fill)
// cycles (fixed code 593).
// Handshakes: req_* pulse while idle; done_o pulses at the end with fail_o and fail_err_o on a
// code error (the tables are then not written). Length reads (len_re_i) return one cycle later;
// the store's one read port serves them only while idle_o (a build's walk reads it otherwise).
module amp_ilane_build
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // Code lengths (dynamic header decoder or context restore)
  input  logic                               len_clr_i,
  input  logic                               len_we_i,
  input  logic     [     K_W-1:0]            len_k_i,
  input  logic     [         3:0]            len_i,
  input  logic     [         8:0]            hlit_i,
  input  logic     [         5:0]            hdist_i,
  // Code-length reads (context save)
  input  logic                               len_re_i,
  input  logic     [     K_W-1:0]            len_rk_i,
  output logic     [         3:0]            len_rd_o,
  // Build requests and result
  input  logic                               req_fix_i,
  input  logic                               req_dyn_i,
  output logic                               idle_o,
  output logic                               ack_o,
  output logic                               done_o,
  output logic                               fail_o,
  output logic     [         7:0]            fail_err_o,
  output logic                               fix_valid_o,
  // Table writes: first level (all copies) and second level
  output logic                               w1_we_o,
  output logic                               w1_dist_o,
  output logic     [LL1_BITS-1:0]            w1_addr_o,
  output logic                               w1_pair_o,    // also at w1_addr_o + LL1_HALF
  output lut_ent_t                           w1_data_o,
  output logic                               w2_we_o,
  output logic                               w2_dist_o,
  output logic     [   L2_AW-1:0]            w2_addr_o,
  output lut_ent_t                           w2_data_o,
  // Long-code decode: first code, limit and rank base per length above the first level
  output logic     [LL_NLONG-1:0][     15:0] ll_first_o,
  output logic     [LL_NLONG-1:0][     15:0] ll_lim_o,
  output logic     [LL_NLONG-1:0][L2_AW-1:0] ll_rbase_o,
  output logic     [ D_NLONG-1:0][     15:0] d_first_o,
  output logic     [ D_NLONG-1:0][     15:0] d_lim_o,
  output logic     [ D_NLONG-1:0][L2_AW-1:0] d_rbase_o
);
  localparam int unsigned LDEPTH = 320;
  localparam int unsigned CNT_W = 9;
  localparam int unsigned J_W = LL1_BITS;

  typedef enum logic [2:0] {
    B_IDLE,
    B_KRAFT,
    B_CHECK,
    B_WALK,
    B_PAD_LL,
    B_PAD_D
  } build_state_e;

  build_state_e                           state_q;
  logic                                   fixed_q;
  logic                                   fix_valid_q;
  logic                                   pend_fix_q;
  logic         [  LDEPTH-1:0]            valid_q;
  logic         [    MAX_CL:1][CNT_W-1:0] ll_cnt_q;
  logic         [    MAX_CL:1][CNT_W-1:0] d_cnt_q;
  logic         [         8:0]            nlit_q;
  logic         [         8:0]            nall_q;
  // Code counts
  logic         [         3:0]            n_q;
  logic signed  [        16:0]            ll_left_q;
  logic signed  [        16:0]            d_left_q;
  logic                                   ll_over_q;
  logic                                   d_over_q;
  logic         [        15:0]            ll_acc_q;
  logic         [        15:0]            d_acc_q;
  logic         [   L2_AW-1:0]            ll_racc_q;
  logic         [   L2_AW-1:0]            d_racc_q;
  logic         [    MAX_CL:1][     15:0] ll_next_q;
  logic         [    MAX_CL:1][     15:0] d_next_q;
  logic         [LL_NLONG-1:0][     15:0] ll_first_q;
  logic         [LL_NLONG-1:0][     15:0] ll_lim_q;
  logic         [LL_NLONG-1:0][L2_AW-1:0] ll_rbase_q;
  logic         [ D_NLONG-1:0][     15:0] d_first_q;
  logic         [ D_NLONG-1:0][     15:0] d_lim_q;
  logic         [ D_NLONG-1:0][L2_AW-1:0] d_rbase_q;
  logic         [   CNT_W-1:0]            ll_cnt_n;
  logic         [   CNT_W-1:0]            d_cnt_n;
  logic         [   CNT_W-1:0]            fix_ll_cnt;
  logic         [   CNT_W-1:0]            fix_d_cnt;
  logic signed  [        16:0]            ll_left_d;
  logic signed  [        16:0]            d_left_d;
  logic         [         9:0]            ll_total_q;
  logic         [         5:0]            d_total_q;
  // Walk
  logic         [     K_W-1:0]            k_q;
  logic                                   cur_v_q;
  logic         [     K_W-1:0]            cur_k_q;
  logic                                   cur_valid_q;
  logic                                   first_q;
  logic         [     J_W-1:0]            j_q;
  logic         [        15:0]            code_q;
  logic         [         3:0]            ram_len;
  logic         [         3:0]            cur_len;
  logic                                   cur_dist;
  logic         [         8:0]            cur_sym;
  logic         [        15:0]            code;
  logic         [LL1_BITS-1:0]            rev;
  logic         [         3:0]            root;
  logic                                   is_long;
  logic                                   pair;
  logic         [     J_W-1:0]            j_last;
  logic                                   cur_fin;
  logic                                   adv;
  lut_ent_t                               ent;
  logic         [   L2_AW-1:0]            rank_ofs;
  logic         [         3:0]            pad_len;
  logic         [     J_W-1:0]            pad_last;
  logic         [     K_W-1:0]            raddr;
  logic         [         7:0]            err;
  logic                                   start_fix;
  logic                                   start_dyn;
  logic                                   walk_end;
  logic                                   pad_ll;
  logic                                   pad_d;
  logic                                   to_idle;
  logic                                   done_q;
  logic                                   fail_q;
  logic         [         7:0]            err_q;
  // Fixed code lengths
  logic         [         3:0]            fix_len;

  // -------------------------------------------------------------------------------------------
  // Code-length store
  // -------------------------------------------------------------------------------------------
  amp_ram_1r1w #(
    .DEPTH(LDEPTH),
    .WIDTH(4)
  ) u_lens (
    .clk_i     (clk_i),
    .we_i      (len_we_i && (len_i != '0)),
    .waddr_i   (len_k_i),
    .wdata_i   (len_i),
    .re_i      (adv || len_re_i),
    .raddr_i   (raddr),
    .rdata_o   (ram_len),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  assign raddr = (state_q == B_IDLE) ? len_rk_i : k_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || len_clr_i) begin
      valid_q <= '0;
    end else if (len_we_i && (len_i != '0)) begin
      valid_q[len_k_i] <= 1'b1;
    end
  end

  // Counts of the dynamic lengths as written. A fixed build takes the fixed code's counts as
  // constants (fix_ll_cnt, fix_d_cnt) and no stored length: a build may still run when the next
  // lengths arrive (the fixed build after reset, or a build of an aborted job while the next
  // job's restore or dynamic header writes), and neither disturbs the other.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || len_clr_i) begin
      ll_cnt_q <= '0;
      d_cnt_q  <= '0;
    end else if (len_we_i && (len_i != '0)) begin
      if (9'(len_k_i) < hlit_i) begin
        ll_cnt_q[len_i] <= ll_cnt_q[len_i] + 1'b1;
      end else begin
        d_cnt_q[len_i] <= d_cnt_q[len_i] + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // K: unused codes, first codes, long-code limits and ranks, prefetch offsets
  // -------------------------------------------------------------------------------------------
  // Fixed code (RFC 1951, section 3.2.6): 24 codes of 7 bits, 152 of 8, 112 of 9; 32 of 5.
  always_comb begin
    case (n_q)
      4'd7:    fix_ll_cnt = CNT_W'(24);
      4'd8:    fix_ll_cnt = CNT_W'(152);
      4'd9:    fix_ll_cnt = CNT_W'(112);
      default: fix_ll_cnt = '0;
    endcase
    fix_d_cnt = (n_q == 4'd5) ? CNT_W'(32) : '0;
  end

  assign ll_cnt_n  = fixed_q ? fix_ll_cnt : ll_cnt_q[n_q];
  assign d_cnt_n   = fixed_q ? fix_d_cnt : d_cnt_q[n_q];
  assign ll_left_d = (ll_left_q <<< 1) - 17'(ll_cnt_n);
  assign d_left_d  = (d_left_q <<< 1) - 17'(d_cnt_n);

  always_ff @(posedge clk_i) begin
    if (state_q == B_IDLE) begin
      n_q        <= 4'd1;
      ll_left_q  <= 17'sd1;
      d_left_q   <= 17'sd1;
      ll_over_q  <= 1'b0;
      d_over_q   <= 1'b0;
      ll_acc_q   <= '0;
      d_acc_q    <= '0;
      ll_racc_q  <= '0;
      d_racc_q   <= '0;
      ll_total_q <= '0;
      d_total_q  <= '0;
    end else if (state_q == B_KRAFT) begin
      n_q <= n_q + 1'b1;
      if (!ll_over_q) begin
        ll_left_q <= ll_left_d;
        ll_over_q <= (ll_left_d < 0);
      end
      if (!d_over_q) begin
        d_left_q <= d_left_d;
        d_over_q <= (d_left_d < 0);
      end
      ll_next_q[n_q] <= ll_acc_q;
      d_next_q[n_q]  <= d_acc_q;
      ll_acc_q       <= (ll_acc_q + 16'(ll_cnt_n)) << 1;
      d_acc_q        <= (d_acc_q + 16'(d_cnt_n)) << 1;
      ll_total_q     <= ll_total_q + 10'(ll_cnt_n);
      d_total_q      <= d_total_q + 6'(d_cnt_n);
      if (n_q > 4'(LL1_BITS)) begin
        ll_first_q[n_q-4'(LL1_BITS)-4'd1] <= ll_acc_q;
        ll_lim_q[n_q-4'(LL1_BITS)-4'd1]   <= ll_acc_q + 16'(ll_cnt_n);
        ll_rbase_q[n_q-4'(LL1_BITS)-4'd1] <= ll_racc_q;
        ll_racc_q                         <= ll_racc_q + L2_AW'(ll_cnt_n);
      end
      if (n_q > 4'(D1_BITS)) begin
        d_first_q[n_q-4'(D1_BITS)-4'd1] <= d_acc_q;
        d_lim_q[n_q-4'(D1_BITS)-4'd1]   <= d_acc_q + 16'(d_cnt_n);
        d_rbase_q[n_q-4'(D1_BITS)-4'd1] <= d_racc_q;
        d_racc_q                        <= d_racc_q + L2_AW'(d_cnt_n);
      end
    end else if ((state_q == B_WALK) && cur_v_q && (cur_len != '0) && first_q) begin
      if (cur_dist) begin
        d_next_q[cur_len] <= code + 16'd1;
      end else begin
        ll_next_q[cur_len] <= code + 16'd1;
      end
    end
  end

  // Errors in the order of the decompression semantics: end of block without a code, then the
  // literal/length code, then the distance code.
  always_comb begin
    err = ERR_NONE;
    if (!fixed_q && !valid_q[256]) begin
      err = ERR_BAD_CODE_LENGTHS;
    end else if (ll_over_q) begin
      err = ERR_OVERSUBSCRIBED;
    end else if ((ll_left_q > 0) && !((ll_total_q == 10'd1) && (ll_cnt_q[1] == CNT_W'(1)))) begin
      err = ERR_INCOMPLETE_CODE;
    end else if (d_over_q) begin
      err = ERR_OVERSUBSCRIBED;
    end else if ((d_left_q > 0) && (d_total_q != '0) &&
                 !((d_total_q == 6'd1) && (d_cnt_q[1] == CNT_W'(1)))) begin
      err = ERR_INCOMPLETE_CODE;
    end
  end

  // -------------------------------------------------------------------------------------------
  // W: symbols in index order (literal/length, then distance)
  // -------------------------------------------------------------------------------------------
  always_comb begin
    fix_len = 4'd5;
    if (cur_k_q < 9'd144) begin
      fix_len = 4'd8;
    end else if (cur_k_q < 9'd256) begin
      fix_len = 4'd9;
    end else if (cur_k_q < 9'd280) begin
      fix_len = 4'd7;
    end else if (cur_k_q < 9'(FIX_NLIT)) begin
      fix_len = 4'd8;
    end
  end

  assign cur_len = ~cur_v_q ? 4'd0 : fixed_q ? fix_len : (cur_valid_q ? ram_len : 4'd0);
  assign cur_dist = (cur_k_q >= nlit_q);
  assign cur_sym = cur_dist ? (cur_k_q - nlit_q) : cur_k_q;
  assign root = cur_dist ? 4'(D1_BITS) : 4'(LL1_BITS);
  assign is_long = (cur_len > root);
  assign code = first_q ? (cur_dist ? d_next_q[cur_len] : ll_next_q[cur_len]) : code_q;
  // A literal/length code shorter than the root fills both halves of the table together.
  assign pair = ~cur_dist & (cur_len < root);
  assign j_last = is_long ? '0 : J_W'((1 << (root - cur_len - 4'(pair))) - 1);
  assign cur_fin = (cur_len == '0) | (j_q == j_last);
  assign adv = (state_q == B_WALK) & (~cur_v_q | cur_fin) & (k_q < nall_q);

  // Bit-reversed code in the low cur_len bits (the first LL1_BITS bits of a longer code)
  always_comb begin
    rev = '0;
    for (int unsigned i = 0; i < LL1_BITS; i++) begin
      if (4'(i) < cur_len) begin
        rev[i] = code[cur_len-4'(i)-4'd1];
      end
    end
  end

  // Entry of the current symbol
  always_comb begin
    ent      = '0;
    ent.cl   = cur_len;
    ent.kind = ENT_BAD;
    if (!cur_dist) begin
      if (cur_sym < 9'd256) begin
        ent.kind = ENT_LIT;
        ent.val  = 15'(cur_sym);
      end else if (cur_sym == 9'd256) begin
        ent.kind = ENT_EOB;
      end else if (cur_sym < 9'(LITLEN_SYMS)) begin
        ent.kind = ENT_LEN;
        ent.val  = 15'(LEN_BASE[cur_sym-9'd257]);
        ent.xb   = LEN_XB[cur_sym-9'd257];
      end
    end else if (cur_sym < 9'(DIST_SYMS)) begin
      ent.kind = ENT_DIST;
      ent.val  = DIST_BASE[cur_sym[4:0]];
      ent.xb   = DIST_XB[cur_sym[4:0]];
    end
  end

  assign rank_ofs = L2_AW'(cur_dist ? (code - d_first_q[cur_len-4'(D1_BITS)-4'd1]) :
                                   (code - ll_first_q[cur_len-4'(LL1_BITS)-4'd1]));

  // No-code entries: code 1 of length 1 (single one-bit code), or all indices (no code).
  assign pad_len = ((state_q == B_PAD_D) && (d_total_q == '0)) ? 4'd0 : 4'd1;
  assign pad_last = (state_q == B_PAD_D) ? J_W'((1 << (4'(D1_BITS) - pad_len)) - 1) :
      J_W'((1 << (LL1_BITS - 2)) - 1);

  always_comb begin
    w1_we_o = 1'b0;
    w1_dist_o = cur_dist;
    w1_addr_o = LL1_BITS'(rev) | LL1_BITS'(LL1_BITS'(j_q) << cur_len);
    w1_pair_o = pair;
    w1_data_o = ent;
    w2_we_o = 1'b0;
    w2_dist_o = cur_dist;
    w2_addr_o = (cur_dist ? d_rbase_q[cur_len-4'(D1_BITS)-4'd1] :
                 ll_rbase_q[cur_len-4'(LL1_BITS)-4'd1]) + L2_AW'(rank_ofs);
    w2_data_o = ent;
    if ((state_q == B_WALK) && cur_v_q && (cur_len != '0)) begin
      w1_we_o = 1'b1;
      if (is_long) begin
        w2_we_o        = 1'b1;
        w1_addr_o      = rev;
        w1_data_o      = '0;
        w1_data_o.kind = ENT_LINK;
        w1_data_o.cl   = root;
        if (cur_dist) begin
          w1_addr_o = LL1_BITS'(rev[D1_BITS-1:0]);
        end
      end
    end else if ((state_q == B_PAD_LL) || (state_q == B_PAD_D)) begin
      w1_we_o        = 1'b1;
      w1_dist_o      = (state_q == B_PAD_D);
      w1_pair_o      = (state_q == B_PAD_LL);
      w1_addr_o      = LL1_BITS'((LL1_BITS'(j_q) << pad_len) | LL1_BITS'(pad_len != '0));
      w1_data_o      = '0;
      w1_data_o.kind = ENT_BAD;
      w1_data_o.cl   = 4'd1;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------------------------
  assign start_fix = (state_q == B_IDLE) & ~req_dyn_i & (req_fix_i | pend_fix_q) & ~fix_valid_q;
  assign start_dyn = (state_q == B_IDLE) & req_dyn_i;
  assign walk_end = (state_q == B_WALK) & (~cur_v_q | cur_fin) & (k_q == nall_q);
  assign pad_ll = (ll_left_q > 0) & ~fixed_q;
  assign pad_d = (d_left_q > 0) & ~fixed_q;
  assign to_idle = ((state_q == B_CHECK) && (err != ERR_NONE)) || (walk_end && !pad_ll && !pad_d) ||
      ((state_q == B_PAD_LL) && (j_q == pad_last) && !pad_d) ||
      ((state_q == B_PAD_D) && (j_q == pad_last));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= B_IDLE;
      fix_valid_q <= 1'b0;
      pend_fix_q  <= 1'b1;
      fixed_q     <= 1'b0;
      cur_v_q     <= 1'b0;
      j_q         <= '0;
      k_q         <= '0;
      first_q     <= 1'b0;
      done_q      <= 1'b0;
      fail_q      <= 1'b0;
    end else begin
      done_q <= to_idle;
      fail_q <= (state_q == B_CHECK) && (err != ERR_NONE);
      case (state_q)
        B_IDLE: begin
          cur_v_q <= 1'b0;
          j_q     <= '0;
          k_q     <= '0;
          first_q <= 1'b1;
          if (start_dyn) begin
            state_q     <= B_KRAFT;
            fixed_q     <= 1'b0;
            fix_valid_q <= 1'b0;
          end else if (start_fix) begin
            state_q <= B_KRAFT;
            fixed_q <= 1'b1;
          end
          if (!req_dyn_i) begin
            pend_fix_q <= 1'b0;
          end
        end
        B_KRAFT: begin
          if (n_q == 4'(MAX_CL)) begin
            state_q <= B_CHECK;
          end
        end
        B_CHECK: begin
          state_q <= (err != ERR_NONE) ? B_IDLE : B_WALK;
        end
        B_WALK: begin
          // A symbol finishes when its last entry is written (or it has no code); the read of
          // the next length is issued in that cycle.
          if (cur_v_q && !cur_fin) begin
            j_q     <= j_q + 1'b1;
            first_q <= 1'b0;
          end else begin
            j_q     <= '0;
            first_q <= 1'b1;
            cur_v_q <= adv;
            if (adv) begin
              k_q <= k_q + 1'b1;
            end
          end
          if (walk_end) begin
            state_q     <= pad_ll ? B_PAD_LL : pad_d ? B_PAD_D : B_IDLE;
            fix_valid_q <= fixed_q;
          end
        end
        B_PAD_LL: begin
          j_q <= j_q + 1'b1;
          if (j_q == pad_last) begin
            j_q     <= '0;
            state_q <= pad_d ? B_PAD_D : B_IDLE;
          end
        end
        B_PAD_D: begin
          j_q <= j_q + 1'b1;
          if (j_q == pad_last) begin
            j_q     <= '0;
            state_q <= B_IDLE;
          end
        end
        default: state_q <= B_IDLE;
      endcase
    end
  end

  // Symbol registers; the code of a symbol that expands over several cycles.
  always_ff @(posedge clk_i) begin
    if (adv) begin
      cur_k_q     <= k_q;
      cur_valid_q <= valid_q[k_q];
    end else if (len_re_i && (state_q == B_IDLE)) begin
      cur_valid_q <= valid_q[len_rk_i];
    end
    if ((state_q == B_WALK) && cur_v_q && (cur_len != '0) && first_q) begin
      code_q <= code;
    end
    if (start_dyn) begin
      nlit_q <= hlit_i;
      nall_q <= hlit_i + 9'(hdist_i);
    end else if (start_fix) begin
      nlit_q <= 9'(FIX_NLIT);
      nall_q <= 9'(FIX_NLIT + FIX_NDIST);
    end
  end

  assign len_rd_o    = cur_valid_q ? ram_len : 4'd0;
  assign idle_o      = (state_q == B_IDLE) & ~pend_fix_q;
  assign ack_o       = start_dyn;
  assign done_o      = done_q;
  assign fail_o      = fail_q;
  assign fail_err_o  = err_q;
  assign fix_valid_o = fix_valid_q;
  assign ll_first_o  = ll_first_q;
  assign ll_lim_o    = ll_lim_q;
  assign ll_rbase_o  = ll_rbase_q;
  assign d_first_o   = d_first_q;
  assign d_lim_o     = d_lim_q;
  assign d_rbase_o   = d_rbase_q;

  always_ff @(posedge clk_i) begin
    if (state_q == B_CHECK) begin
      err_q <= err;
    end
  end
endmodule : amp_ilane_build
