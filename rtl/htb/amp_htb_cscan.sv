// amp_htb_cscan: cost scan of a huff = auto request, four symbols per cycle (79 groups).
// G0 reads group g (symbols 4g .. 4g+3): every bank of the banked rank RAM (bank = symbol mod 4)
// and the frequency RAM word of the group; G1 computes the four code lengths as amp_htb_scan
// does (1 + #{L : rank < cnt_gt[L]}, the two one-bit codes of an alphabet with fewer than two
// used symbols) and marks the entries of the code-length sequence; G2 run-length codes the
// group's entries with the state of the open run carried from group to group (the greedy
// coding of the compression algorithm page, as counts: the value first, a 16 at every 6
// repeats of a non-zero value, an 18 at every 138 zeros, the rest of a run at its end) and
// forms f * (len + extra) and f * (fixed len + extra); G3 counts the group's code-length
// symbols and adds the products in pairs; G4 adds f_cl and the pair sums; the accumulators
// follow. One group per cycle, no stall. start_i with the context (held until done_o); done_o
// pulses when the last group's counts and sums are in (79 + 5 cycles after start_i).
module amp_htb_cscan
  import amp_pkg::*;
#(
  localparam int unsigned NBUF = 3,  // request buffers of the table builder (amp_htb)
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned FQ_AW = $clog2(NBUF * NRD),
  localparam int unsigned NSG = 4,  // symbols per group (rank RAM banks)
  localparam int unsigned NGRP = HTB_SYMS / NSG,
  localparam int unsigned RB_AW = $clog2(NBUF * NGRP),
  localparam int unsigned ACC_W = 32
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Start and the request's context
  input  logic                                start_i,
  input  logic [             1:0]             buf_i,
  input  logic [       CNT_W-1:0]             m_ll_i,
  input  logic [       CNT_W-1:0]             m_d_i,
  input  logic [MAX_CODE_LEN-1:1][ CNT_W-1:0] gt_ll_i,
  input  logic [MAX_CODE_LEN-1:1][ CNT_W-1:0] gt_d_i,
  input  logic [   HTB_IDX_W-1:0]             hlit_i,
  input  logic [             5:0]             hdist_i,
  output logic                                done_o,
  // Frequency RAM read port and banked rank RAM read ports (one address for all banks)
  output logic                                fq_re_o,
  output logic [       FQ_AW-1:0]             fq_raddr_o,
  input  logic [   HIST_RD_N-1:0][HIST_W-1:0] fq_rdata_i,
  output logic                                rk_re_o,
  output logic [       RB_AW-1:0]             rk_raddr_o,
  input  logic [         NSG-1:0][ CNT_W-1:0] rk_rdata_i,
  // Results, valid at done_o and held until the next start_i
  output logic [       ACC_W-1:0]             data_bits_o,   // sum f * (len + extra)
  output logic [       ACC_W-1:0]             fixed_bits_o,  // sum f * (fixed + extra)
  output logic [     CL_SYMS-1:0][ CNT_W-1:0] f_cl_o
);
  localparam int unsigned XB_W = 5;  // len + extra bits, at most 15 + 13
  localparam int unsigned G_W = $clog2(NGRP + 1);
  localparam int unsigned RC_W = 8;  // repeats held of the open run, 0 .. 137
  localparam int unsigned NEV = 3 * NSG;  // code-length symbol events per group
  localparam int unsigned PR_W = HIST_W + XB_W;  // one product
  localparam logic [4:0] SYM_REP = 5'd16;  // repeat the previous length 3 .. 6 times
  localparam logic [4:0] SYM_Z3 = 5'd17;  // 3 .. 10 zeros
  localparam logic [4:0] SYM_Z11 = 5'd18;  // 11 .. 138 zeros
  localparam logic [RC_W-1:0] REP_MAX = RC_W'(6);
  localparam logic [RC_W-1:0] Z_MAX = RC_W'(138);

  if (HTB_SYMS % NSG != 0) begin : g_check_groups
    $error("amp_htb_cscan: the symbols must fill whole groups");
  end
  if (((LITLEN_SYMS % NSG) != 2) || (HIST_RD_N != 2 * NSG)) begin : g_check_layout
    $error("amp_htb_cscan: distance symbols 0 and 1 must share a group, two groups per word");
  end

  logic             active_q;
  logic [  G_W-1:0] g_q;  // next group to read
  logic             issue;
  logic [RB_AW-1:0] rb_base;
  logic [FQ_AW-1:0] fq_base;

  // ---------------------------------------------------------------------------------------------
  // G0: reads
  // ---------------------------------------------------------------------------------------------
  assign issue = active_q && (g_q < G_W'(NGRP));
  assign rb_base = (buf_i == 2'd2) ? RB_AW'(2 * NGRP) : ((buf_i == 2'd1) ? RB_AW'(NGRP) : '0);
  assign fq_base = (buf_i == 2'd2) ? FQ_AW'(2 * NRD) : ((buf_i == 2'd1) ? FQ_AW'(NRD) : '0);
  assign rk_re_o = issue;
  assign rk_raddr_o = rb_base + RB_AW'(g_q);
  assign fq_re_o = issue;
  assign fq_raddr_o = fq_base + FQ_AW'(g_q >> 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (done_o) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      g_q <= '0;
    end else if (issue) begin
      g_q <= g_q + G_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // G1: code lengths
  // ---------------------------------------------------------------------------------------------
  logic                          v1_q;
  logic [G_W-1:0]                g1_q;
  logic [NSG-1:0]                alph1;
  logic [NSG-1:0][HTB_IDX_W-1:0] x1;  // symbol within its alphabet
  logic [NSG-1:0][   HIST_W-1:0] f1;
  logic [NSG-1:0]                used1;
  logic [NSG-1:0][          3:0] len1;
  logic [NSG-1:0]                inc1;
  logic [NSG-1:0]                last1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      g1_q <= g_q;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NSG; j++) begin
      logic [HTB_IDX_W-1:0] s;
      logic [    CNT_W-1:0] m;
      logic [          3:0] len_rank;
      s = HTB_IDX_W'(NSG * 32'(g1_q) + j);
      alph1[j] = (s >= HTB_IDX_W'(LITLEN_SYMS));
      x1[j] = alph1[j] ? (s - HTB_IDX_W'(LITLEN_SYMS)) : s;
      f1[j] = fq_rdata_i[NSG*32'(g1_q[0])+j];
      used1[j] = (f1[j] != '0);
      m = alph1[j] ? m_d_i : m_ll_i;
      len_rank = 4'd1;
      for (int unsigned l = 1; l < MAX_CODE_LEN; l++) begin
        if (rk_rdata_i[j] < (alph1[j] ? gt_d_i[l] : gt_ll_i[l])) begin
          len_rank = len_rank + 4'd1;
        end
      end
      if (m >= CNT_W'(2)) begin
        len1[j] = used1[j] ? len_rank : 4'd0;
      end else if (m == CNT_W'(1)) begin
        // The used symbol and symbol 0, or symbol 1 when symbol 0 is the used one; symbol 0 of
        // an alphabet is the position before symbol 1 in the same group.
        len1[j] = (used1[j] || (x1[j] == '0) ||
                   ((x1[j] == HTB_IDX_W'(1)) && (j > 0) && used1[(j+NSG-1)%NSG])) ? 4'd1 : 4'd0;
      end else begin
        len1[j] = (x1[j] < HTB_IDX_W'(2)) ? 4'd1 : 4'd0;
      end
      inc1[j]  = alph1[j] ? (x1[j] < HTB_IDX_W'(hdist_i)) : (x1[j] < hlit_i);
      last1[j] = alph1[j] && (x1[j] == HTB_IDX_W'(hdist_i) - HTB_IDX_W'(1));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // G2: run-length coding of the group's entries and the products
  // ---------------------------------------------------------------------------------------------
  logic                           v2_q;
  logic [ NSG-1:0]                alph2_q;
  logic [ NSG-1:0][HTB_IDX_W-1:0] x2_q;
  logic [ NSG-1:0][   HIST_W-1:0] f2_q;
  logic [ NSG-1:0][          3:0] len2_q;
  logic [ NSG-1:0]                inc2_q;
  logic [ NSG-1:0]                last2_q;
  // Open run, carried from group to group
  logic                           rok_q;  // an entry has been seen
  logic [     3:0]                rv_q;  // value of the open run
  logic [RC_W-1:0]                rc_q;  // repeats (non-zero) or zeros held, not yet coded
  logic                           rok_d;
  logic [     3:0]                rv_d;
  logic [RC_W-1:0]                rc_d;
  // Events of the group: symbol and count (0 .. 2)
  logic [ NEV-1:0][          4:0] ev_sym;
  logic [ NEV-1:0][          1:0] ev_cnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      alph2_q <= alph1;
      x2_q    <= x1;
      f2_q    <= f1;
      len2_q  <= len1;
      inc2_q  <= inc1;
      last2_q <= last1;
    end
  end

  // Code of the rest of a run (value v, c held): non-zero: a 16 for 3 .. 5 repeats, else c
  // single lengths; zeros: an 18 for 11 or more, a 17 for 3 .. 10, else c single zeros.
  function automatic logic [6:0] flush_code(input logic [3:0] v, input logic [RC_W-1:0] c);
    logic [4:0] sym;
    logic [1:0] cnt;
    if (v != 4'd0) begin
      sym = (c >= RC_W'(3)) ? SYM_REP : 5'(v);
    end else if (c >= RC_W'(11)) begin
      sym = SYM_Z11;
    end else begin
      sym = (c >= RC_W'(3)) ? SYM_Z3 : 5'd0;
    end
    cnt = (c >= RC_W'(3)) ? 2'd1 : 2'(c);
    return {sym, cnt};
  endfunction

  // The open run's held count after position j: with no run started in the group up to j it is
  // rc_q plus the entries so far, less the limit once it has been reached (the entries of a
  // group never reach it twice); after a start it is small (at most 4). The wide adds
  // rc_q + 1 .. 4 therefore do not form a chain through the group's positions.
  always_comb begin
    logic            started;  // a run has started in this group up to the position
    logic [     2:0] sc;  // held count of a run started in this group
    logic [     2:0] n;  // entries of the group up to the position
    logic            pok;
    logic [     3:0] pv;
    logic [RC_W-1:0] c_prev;  // held count before the position
    logic [RC_W-1:0] lim;
    logic [RC_W-1:0] sum;
    logic [RC_W-1:0] c_now;
    logic            eq;
    started = 1'b0;
    sc = '0;
    n = '0;
    pok = rok_q;
    pv = rv_q;
    c_prev = rc_q;
    lim = (rv_q == 4'd0) ? Z_MAX : REP_MAX;
    ev_sym = '0;
    ev_cnt = '0;
    for (int unsigned j = 0; j < NSG; j++) begin
      c_now = c_prev;
      eq = 1'b0;
      sum = '0;
      if (inc2_q[j]) begin
        n  = n + 3'd1;
        eq = pok && (len2_q[j] == pv);
        if (eq) begin
          if (started) begin
            sc = sc + 3'd1;
            c_now = RC_W'(sc);
          end else begin
            sum   = rc_q + RC_W'(n);
            c_now = (sum >= lim) ? (sum - lim) : sum;
            if (sum == lim) begin
              ev_sym[3*j+1] = (rv_q == 4'd0) ? SYM_Z11 : SYM_REP;
              ev_cnt[3*j+1] = 2'd1;
            end
          end
        end else begin
          // A new run: the rest of the open one, then the value (a zero is held instead)
          if (pok) begin
            {ev_sym[3*j], ev_cnt[3*j]} = flush_code(pv, c_prev);
          end
          if (len2_q[j] != 4'd0) begin
            ev_sym[3*j+1] = 5'(len2_q[j]);
            ev_cnt[3*j+1] = 2'd1;
          end
          started = 1'b1;
          sc = (len2_q[j] == 4'd0) ? 3'd1 : 3'd0;
          c_now = RC_W'(sc);
        end
        pok = 1'b1;
        pv  = len2_q[j];
        if (last2_q[j]) begin
          {ev_sym[3*j+2], ev_cnt[3*j+2]} = flush_code(pv, c_now);
        end
      end
      c_prev = c_now;
    end
    rok_d = pok;
    rv_d  = pv;
    rc_d  = c_prev;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rok_q <= 1'b0;
    end else if (start_i) begin
      rok_q <= 1'b0;
    end else if (v2_q) begin
      rok_q <= rok_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rv_q <= '0;
      rc_q <= '0;
    end else if (v2_q) begin
      rv_q <= rv_d;
      rc_q <= rc_d;
    end
  end

  // Products: bits per occurrence (code and extra; fixed code and extra) times the frequency
  logic [NSG-1:0][PR_W-1:0] p_data;
  logic [NSG-1:0][PR_W-1:0] p_fix;

  always_comb begin
    for (int unsigned j = 0; j < NSG; j++) begin
      logic [XB_W-1:0] xb;
      logic [XB_W-1:0] flen;
      xb = '0;
      if (alph2_q[j]) begin
        if (x2_q[j] >= HTB_IDX_W'(4)) begin
          xb = XB_W'((x2_q[j] >> 1) - HTB_IDX_W'(1));
        end
      end else if ((x2_q[j] >= HTB_IDX_W'(265)) && (x2_q[j] <= HTB_IDX_W'(284))) begin
        xb = XB_W'((x2_q[j] - HTB_IDX_W'(261)) >> 2);
      end
      if (alph2_q[j]) begin
        flen = XB_W'(5);
      end else if (x2_q[j] < HTB_IDX_W'(144)) begin
        flen = XB_W'(8);
      end else if (x2_q[j] < HTB_IDX_W'(256)) begin
        flen = XB_W'(9);
      end else if (x2_q[j] < HTB_IDX_W'(280)) begin
        flen = XB_W'(7);
      end else begin
        flen = XB_W'(8);
      end
      p_data[j] = PR_W'(f2_q[j]) * PR_W'(XB_W'(len2_q[j]) + xb);
      p_fix[j]  = PR_W'(f2_q[j]) * PR_W'(flen + xb);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // G3: code-length symbol counts of the group, products in pairs
  // ---------------------------------------------------------------------------------------------
  logic                     v3_q;
  logic [NEV-1:0][     4:0] ev_sym_q;
  logic [NEV-1:0][     1:0] ev_cnt_q;
  logic [NSG-1:0][PR_W-1:0] p_data_q;
  logic [NSG-1:0][PR_W-1:0] p_fix_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      ev_sym_q <= ev_sym;
      ev_cnt_q <= ev_cnt;
      p_data_q <= p_data;
      p_fix_q  <= p_fix;
    end
  end

  logic [CL_SYMS-1:0][4:0] cl_inc;  // at most 3 * NSG
  logic [NSG/2-1:0][PR_W:0] pd_sum;
  logic [NSG/2-1:0][PR_W:0] pf_sum;

  always_comb begin
    for (int unsigned s = 0; s < CL_SYMS; s++) begin
      cl_inc[s] = '0;
      for (int unsigned e = 0; e < NEV; e++) begin
        if (ev_sym_q[e] == 5'(s)) begin
          cl_inc[s] = cl_inc[s] + 5'(ev_cnt_q[e]);
        end
      end
    end
    for (int unsigned k = 0; k < NSG / 2; k++) begin
      pd_sum[k] = (PR_W + 1)'(p_data_q[2*k]) + (PR_W + 1)'(p_data_q[2*k+1]);
      pf_sum[k] = (PR_W + 1)'(p_fix_q[2*k]) + (PR_W + 1)'(p_fix_q[2*k+1]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // G4: f_cl and the group sums; G5: the accumulators
  // ---------------------------------------------------------------------------------------------
  logic                          v4_q;
  logic [CL_SYMS-1:0][CNT_W-1:0] f_cl_q;
  logic [   PR_W+1:0]            gd_q;  // group's data bits
  logic [   PR_W+1:0]            gf_q;  // group's fixed-code bits
  logic [  ACC_W-1:0]            acc_data_q;
  logic [  ACC_W-1:0]            acc_fix_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
    end else begin
      v4_q <= v3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      f_cl_q <= '0;
    end else if (v3_q) begin
      for (int unsigned s = 0; s < CL_SYMS; s++) begin
        f_cl_q[s] <= f_cl_q[s] + CNT_W'(cl_inc[s]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (v3_q) begin
      gd_q <= (PR_W + 2)'(pd_sum[0]) + (PR_W + 2)'(pd_sum[1]);
      gf_q <= (PR_W + 2)'(pf_sum[0]) + (PR_W + 2)'(pf_sum[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_data_q <= '0;
      acc_fix_q  <= '0;
    end else if (v4_q) begin
      acc_data_q <= acc_data_q + ACC_W'(gd_q);
      acc_fix_q  <= acc_fix_q + ACC_W'(gf_q);
    end
  end

  assign done_o = active_q && (g_q == G_W'(NGRP)) && !v1_q && !v2_q && !v3_q && !v4_q;
  assign data_bits_o = acc_data_q;
  assign fixed_bits_o = acc_fix_q;
  assign f_cl_o = f_cl_q;
endmodule : amp_htb_cscan
