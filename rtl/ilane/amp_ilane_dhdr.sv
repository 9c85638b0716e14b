// amp_ilane_dhdr: dynamic block header decoder of the inflate lane, run by the block decoder on
// the bit window after a block header with BTYPE 10. Fields: HLIT, HDIST, HCLEN (14 bits, one
// cycle); one code-length code length of 3 bits per cycle; the code-length code (count of
// unused codes and first codes over 7 cycles, then one code per symbol over 19 cycles, each
// symbol's bit-reversed code in flops); then each code-length symbol with its extra bits in two
// cycles: matched against the 19 codes in parallel and its decision registered (H_LENS), then
// taken from those registers (H_LTAKE: consumption, store write, done or error). Symbol 16
// writes its repeats over 3 to 6 cycles, symbols 17 and 18 write nothing (unwritten lengths
// are 0). done_o pulses when all HLIT + HDIST lengths are decoded; the writes to the store
// (len_*_o) are registered, one cycle behind the take (the build reads its counts two cycles
// after done_o at the earliest, so it sees every write).
// Errors of the decompression semantics pulse fail_o with code and bit offset.
// susp_o: the field in progress is cut by the end of a source that is not the stream's last.
// A restore loads the counts of a context record (ld_i) and, in a header phase (rs_valid_i),
// resumes the header there. Each step needs its bits present (16, or fewer at the end of the
// source); cons_o is the consumption.
module amp_ilane_dhdr
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         clr_i,
  // Control from the block decoder
  input  logic                         start_i,
  input  logic                         rs_valid_i,
  input  logic                         ld_i,
  input  ctx_state_t                   rs_i,
  input  logic                         last_i,
  // Bit reader window
  input  logic       [      15:0]      bits_i,
  input  logic       [BCNT_W-1:0]      bcnt_i,
  input  logic                         end_i,
  output logic       [       4:0]      cons_o,
  // Code lengths to the store
  output logic                         len_clr_o,
  output logic                         len_we_o,
  output logic       [   K_W-1:0]      len_k_o,
  output logic       [       3:0]      len_o,
  output logic       [       8:0]      hlit_o,
  output logic       [       5:0]      hdist_o,
  // Result
  output logic                         done_o,
  output logic                         fail_o,
  output logic       [       7:0]      fail_err_o,
  output logic                         susp_o,
  // State for the context save
  output phase_e                       phase_o,
  output logic       [       4:0]      hclen_o,
  output logic       [       8:0]      n_read_o,
  output logic       [       3:0]      prev_len_o,
  output logic       [NCLSYM-1:0][2:0] cl_len_o
);
  typedef enum logic [2:0] {
    H_IDLE,
    H_COUNTS,
    H_CLL,
    H_CLK,
    H_CLA,
    H_LENS,
    H_LTAKE,
    H_REP
  } hdr_state_e;

  hdr_state_e                    state_q;
  logic        [       8:0]      hlit_q;
  logic        [       5:0]      hdist_q;
  logic        [       4:0]      hclen_q;
  logic        [       4:0]      n_q;
  logic        [   K_W-1:0]      k_q;
  logic        [       3:0]      prev_q;
  logic        [       2:0]      rep_q;
  logic        [NCLSYM-1:0][2:0] cl_len_q;
  logic        [NCLSYM-1:0][6:0] cl_rev_q;
  logic        [       7:1][4:0] cl_cnt;
  logic        [       7:0][7:0] cl_next_q;
  logic        [       7:0]      cl_acc_q;
  logic signed [       8:0]      cl_left_q;
  logic                          cl_over_q;
  logic        [       2:0]      m_q;
  // Symbol decode
  logic        [NCLSYM-1:0]      hit;
  logic        [       4:0]      sym;
  logic        [       2:0]      slen;
  logic        [       2:0]      sxb;
  logic        [       6:0]      xval;
  logic        [       4:0]      need;
  logic        [       8:0]      rep_n;
  logic        [       9:0]      k_end;
  logic        [       9:0]      total;
  logic        [       6:0]      code;
  logic        [       6:0]      rev;
  logic                          have;
  logic                          cut;
  logic signed [       8:0]      cl_left_d;
  // Decision of a code-length symbol, formed in H_LENS from the window and taken in H_LTAKE
  logic                          tk_go_d;
  logic                          tk_fail_d;
  logic        [       7:0]      tk_err_d;
  logic                          tk_susp_d;
  logic                          tk_done_d;
  logic        [   K_W-1:0]      tk_k_d;
  logic        [       3:0]      tk_prev_d;
  logic                          tk_go_q;
  logic        [       4:0]      tk_cons_q;
  logic                          tk_we_q;
  logic        [       3:0]      tk_len_q;
  logic                          tk_rep_q;
  logic        [       2:0]      tk_repn_q;
  logic                          tk_fail_q;
  logic        [       7:0]      tk_err_q;
  logic                          tk_susp_q;
  logic                          tk_done_q;
  logic        [   K_W-1:0]      tk_k_q;
  logic        [       3:0]      tk_prev_q;
  // Store write of this cycle, registered to the outputs
  logic                          len_clr_d;
  logic                          len_we_d;
  logic        [   K_W-1:0]      len_k_d;
  logic        [       3:0]      len_d;

  // Code-length counts from the lengths in flops.
  always_comb begin
    for (int unsigned n = 1; n <= 7; n++) begin
      cl_cnt[n] = '0;
      for (int unsigned s = 0; s < NCLSYM; s++) begin
        cl_cnt[n] = cl_cnt[n] + 5'(cl_len_q[s] == 3'(n));
      end
    end
  end

  // Symbol of the window: the one code that matches its leading bits. The code-length code is
  // a complete prefix code when the lengths are read (checked in H_CLK), so at most one code
  // matches and the symbol and its length are ORs of the matching entries (no priority chain).
  always_comb begin
    sym  = '0;
    slen = '0;
    for (int unsigned s = 0; s < NCLSYM; s++) begin
      logic [6:0] mask;
      mask   = 7'((8'd1 << cl_len_q[s]) - 8'd1);
      hit[s] = (cl_len_q[s] != '0) & ((bits_i[6:0] & mask) == cl_rev_q[s]);
      sym    = sym | (hit[s] ? 5'(s) : 5'd0);
      slen   = slen | (hit[s] ? cl_len_q[s] : 3'd0);
    end
  end

  assign sxb = (sym == 5'd16) ? 3'd2 : (sym == 5'd17) ? 3'd3 : (sym == 5'd18) ? 3'd7 : 3'd0;
  assign xval = 7'((bits_i >> slen) & ((16'd1 << sxb) - 16'd1));
  assign need = 5'(slen) + 5'(sxb);
  assign rep_n = (sym == 5'd16) ? (9'd3 + 9'(xval)) : (sym == 5'd17) ? (9'd3 + 9'(xval)) :
      (9'd11 + 9'(xval));
  assign total = 10'(hlit_q) + 10'(hdist_q);
  assign k_end = 10'(k_q) + 10'(rep_n);
  // A step waits for 16 bits unless the source has ended; cut: the field is not complete.
  assign have = end_i | (bcnt_i >= BCNT_W'(16));

  always_comb begin
    cut = 1'b0;
    case (state_q)
      H_COUNTS: cut = (bcnt_i < BCNT_W'(14));
      H_CLL:    cut = (bcnt_i < BCNT_W'(3));
      default:  cut = 1'b0;
    endcase
  end

  // Code-length code: count of unused codes and first codes, one length per cycle.
  assign cl_left_d = (cl_left_q <<< 1) - 9'(cl_cnt[m_q]);

  // Bit-reversed code of symbol n_q (H_CLA).
  assign code = cl_next_q[cl_len_q[n_q]][6:0];
  always_comb begin
    rev = '0;
    for (int unsigned i = 0; i < 7; i++) begin
      if (3'(i) < cl_len_q[n_q]) begin
        rev[i] = code[cl_len_q[n_q]-3'(i)-3'd1];
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Code-length symbol, match cycle (H_LENS): the decision of the symbol at the window, from the
  // window, the count and the header registers. It is registered and taken in H_LTAKE, so the
  // match reaches no consumption, store write or error output in its own cycle. The window does
  // not change between the two cycles: nothing is consumed in H_LENS, and H_LTAKE follows only
  // with 16 bits present (an append adds bits behind them) or at the end of the source.
  // -------------------------------------------------------------------------------------------
  always_comb begin
    tk_go_d   = 1'b0;
    tk_fail_d = 1'b0;
    tk_err_d  = ERR_BAD_CODE_LENGTHS;
    tk_susp_d = 1'b0;
    tk_done_d = 1'b0;
    tk_k_d    = k_q;
    tk_prev_d = prev_q;
    if ((hit == '0) || (bcnt_i < BCNT_W'(need))) begin
      // The symbol is cut by the end of the source: truncated (last job) or suspended.
      tk_fail_d = end_i & last_i;
      tk_err_d  = ERR_TRUNCATED;
      tk_susp_d = end_i & ~last_i;
    end else if ((sym == 5'd16) && (k_q == '0)) begin
      tk_fail_d = 1'b1;
    end else if ((sym >= 5'd16) && (k_end > total)) begin
      tk_fail_d = 1'b1;
    end else begin
      tk_go_d = 1'b1;
      if (sym < 5'd16) begin
        tk_k_d    = k_q + 1'b1;
        tk_prev_d = 4'(sym);
        tk_done_d = (10'(k_q) + 10'd1 == total);
      end else if (sym == 5'd16) begin
        tk_k_d = k_q + 1'b1;
      end else begin
        tk_k_d    = K_W'(k_end);
        tk_prev_d = '0;
        tk_done_d = (k_end == total);
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Steps
  // -------------------------------------------------------------------------------------------
  always_comb begin
    cons_o     = '0;
    len_clr_d  = 1'b0;
    len_we_d   = 1'b0;
    len_k_d    = k_q;
    len_d      = '0;
    done_o     = 1'b0;
    fail_o     = 1'b0;
    fail_err_o = ERR_BAD_CODE_LENGTHS;
    susp_o     = 1'b0;
    if (have && cut) begin
      // End of the source inside a field: truncated (last job) or suspended.
      fail_o     = end_i & last_i;
      fail_err_o = ERR_TRUNCATED;
      susp_o     = end_i & ~last_i;
    end else if (have) begin
      case (state_q)
        H_COUNTS: begin
          if ((bits_i[4:0] > 5'd29) || (bits_i[9:5] > 5'd29)) begin
            fail_o = 1'b1;
          end else begin
            cons_o    = 5'd14;
            len_clr_d = 1'b1;
          end
        end
        H_CLL:   cons_o = 5'd3;
        default: ;
      endcase
    end
    // The take of a code-length symbol: every output from the decision registers.
    if (state_q == H_LTAKE) begin
      cons_o     = tk_cons_q;
      len_we_d   = tk_we_q;
      len_d      = tk_len_q;
      done_o     = tk_done_q;
      fail_o     = tk_fail_q;
      fail_err_o = tk_err_q;
      susp_o     = tk_susp_q;
    end
    if (state_q == H_REP) begin
      len_we_d = 1'b1;
      len_d    = prev_q;
      done_o   = (rep_q == 3'd1) && (10'(k_q) + 10'd1 == total);
    end
    if (state_q == H_CLK) begin
      fail_o     = (m_q == 3'd7) & (cl_over_q | (cl_left_d < 0) | (cl_left_d > 0));
      fail_err_o = (cl_over_q | (cl_left_d < 0)) ? ERR_OVERSUBSCRIBED : ERR_INCOMPLETE_CODE;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      state_q <= H_IDLE;
    end else if (start_i) begin
      state_q <= H_COUNTS;
    end else if (rs_valid_i) begin
      state_q <= (rs_i.phase == PH_DYN_COUNTS) ? H_COUNTS :
          (rs_i.phase == PH_DYN_CLCODE) ? H_CLL : H_CLK;
    end else if (fail_o) begin
      state_q <= H_IDLE;
    end else begin
      case (state_q)
        H_COUNTS: if (cons_o != '0) state_q <= H_CLL;
        H_CLL: if ((cons_o != '0) && (n_q + 5'd1 == hclen_q)) state_q <= H_CLK;
        H_CLK: if (m_q == 3'd7) state_q <= H_CLA;
        H_CLA: if (n_q == 5'(NCLSYM - 1)) state_q <= H_LENS;
        H_LENS: if (have) state_q <= H_LTAKE;
        H_LTAKE: begin
          if (done_o) begin
            state_q <= H_IDLE;
          end else if (tk_rep_q) begin
            state_q <= H_REP;
          end else begin
            state_q <= H_LENS;
          end
        end
        H_REP: begin
          if (done_o) begin
            state_q <= H_IDLE;
          end else if (rep_q == 3'd1) begin
            state_q <= H_LENS;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    // Every restore loads the counts (a Huffman block restored on another lane builds its
    // tables with them); rs_valid_i (dynamic header phases) also resumes the header.
    if (rs_valid_i || ld_i) begin
      hlit_q   <= rs_i.hlit;
      hdist_q  <= rs_i.hdist;
      hclen_q  <= rs_i.hclen;
      cl_len_q <= rs_i.cl_len;
      n_q      <= (rs_i.phase == PH_DYN_CLCODE) ? 5'(rs_i.n_read) : '0;
      k_q      <= (rs_i.phase == PH_DYN_LENS) ? K_W'(rs_i.n_read) : '0;
      prev_q   <= rs_i.prev_len;
      m_q      <= 3'd1;
    end else begin
      case (state_q)
        H_COUNTS: begin
          if (cons_o != '0) begin
            hlit_q   <= 9'd257 + 9'(bits_i[4:0]);
            hdist_q  <= 6'd1 + 6'(bits_i[9:5]);
            hclen_q  <= 5'd4 + 5'(bits_i[13:10]);
            n_q      <= '0;
            k_q      <= '0;
            prev_q   <= '0;
            cl_len_q <= '0;
            m_q      <= 3'd1;
          end
        end
        H_CLL: begin
          if (cons_o != '0) begin
            cl_len_q[CL_ORDER[n_q]] <= bits_i[2:0];
            n_q                     <= (n_q + 5'd1 == hclen_q) ? 5'd0 : n_q + 5'd1;
          end
        end
        H_CLK:   m_q <= m_q + 3'd1;
        H_CLA: begin
          n_q <= (n_q == 5'(NCLSYM - 1)) ? 5'd0 : n_q + 5'd1;
          if (cl_len_q[n_q] != '0) begin
            cl_rev_q[n_q] <= rev;
          end
        end
        H_LTAKE: begin
          if (tk_go_q) begin
            k_q    <= tk_k_q;
            prev_q <= tk_prev_q;
          end
          if (tk_rep_q) begin
            rep_q <= tk_repn_q;
          end
        end
        H_REP: begin
          k_q   <= k_q + 1'b1;
          rep_q <= rep_q - 3'd1;
        end
        default: ;
      endcase
    end
  end

  // Count of unused codes and first codes of the code-length code (H_CLK, m = 1 .. 7).
  always_ff @(posedge clk_i) begin
    if (state_q != H_CLK) begin
      cl_left_q <= 9'sd1;
      cl_over_q <= 1'b0;
      cl_acc_q  <= '0;
    end else begin
      cl_left_q <= cl_left_d;
      cl_over_q <= cl_over_q | (cl_left_d < 0);
      cl_acc_q  <= (cl_acc_q + 8'(cl_cnt[m_q])) << 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == H_CLK) begin
      cl_next_q[m_q] <= cl_acc_q;
    end else if ((state_q == H_CLA) && (cl_len_q[n_q] != '0)) begin
      cl_next_q[cl_len_q[n_q]] <= cl_next_q[cl_len_q[n_q]] + 8'd1;
    end
  end

  // Decision registers of the code-length symbol, loaded in every match cycle and read only in
  // the take cycle that follows one.
  always_ff @(posedge clk_i) begin
    if (state_q == H_LENS) begin
      tk_go_q   <= tk_go_d;
      tk_cons_q <= tk_go_d ? need : 5'd0;
      tk_we_q   <= tk_go_d & (sym < 5'd17);
      tk_len_q  <= (sym == 5'd16) ? prev_q : 4'(sym);
      tk_rep_q  <= tk_go_d & (sym == 5'd16);
      tk_repn_q <= 3'(rep_n - 9'd1);
      tk_fail_q <= tk_fail_d;
      tk_err_q  <= tk_err_d;
      tk_susp_q <= tk_susp_d;
      tk_done_q <= tk_done_d;
      tk_k_q    <= tk_k_d;
      tk_prev_q <= tk_prev_d;
    end
  end

  // The store write, one cycle behind the take: the path from the window through the symbol
  // match ends here, not in the build's counters.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      len_clr_o <= 1'b0;
      len_we_o  <= 1'b0;
    end else begin
      len_clr_o <= len_clr_d;
      len_we_o  <= len_we_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (len_we_d) begin
      len_k_o <= len_k_d;
      len_o   <= len_d;
    end
  end

  assign hlit_o = hlit_q;
  assign hdist_o = hdist_q;
  assign phase_o    = (state_q == H_COUNTS) ? PH_DYN_COUNTS :
      (state_q == H_CLL) ? PH_DYN_CLCODE : PH_DYN_LENS;
  assign hclen_o = hclen_q;
  assign n_read_o = (state_q == H_CLL) ? 9'(n_q) :
      ((state_q == H_LENS) || (state_q == H_LTAKE)) ? 9'(k_q) : '0;
  assign prev_len_o = prev_q;
  assign cl_len_o = cl_len_q;
endmodule : amp_ilane_dhdr
