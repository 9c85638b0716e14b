// amp_htb_scan: one pass over the 316 symbols of a request in symbol order. S0 issues the rank
// RAM read (and the frequency RAM read every 8 symbols); S1 has both RAMs' data and computes the
// code length: 1 + #{L : rank < cnt_gt[L]} for a used symbol, the two one-bit codes of an
// alphabet with fewer than two used symbols; S2 holds the symbol for its consumers: a tbl beat
// (tbl_en_i, sent once tbl_go_i is high; the canonical code from the first code of its length,
// incremented per symbol) and the
// run-length coder (the entries of the code-length sequence, len_ll[0 .. HLIT-1] then
// len_d[0 .. HDIST-1]). The frequency word gives the used bit. A stage loads when empty or
// when its symbol moves on; S2 moves when every consumer takes it. done_o pulses after the last
// symbol has left S2. The costs are the cost stage's (amp_htb_cost).
module amp_htb_scan
  import amp_pkg::*;
#(
  localparam int unsigned NBUF = 3,  // request buffers of the table builder (amp_htb)
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned FQ_AW = $clog2(NBUF * NRD),
  localparam int unsigned RK_AW = $clog2(NBUF * HTB_SYMS)
) (
  input logic clk_i,
  input logic rst_ni,
  // Start; the context inputs hold during the scan
  input logic start_i,
  input logic tbl_en_i,
  input logic tbl_go_i,  // tbl beats may leave (the res beat was taken)
  input logic [1:0] buf_i,
  input logic [CNT_W-1:0] m_ll_i,
  input logic [CNT_W-1:0] m_d_i,
  input logic [MAX_CODE_LEN-1:1][CNT_W-1:0] gt_ll_i,
  input logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_ll_i,
  input logic [MAX_CODE_LEN-1:1][CNT_W-1:0] gt_d_i,
  input logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_d_i,
  input logic [HTB_IDX_W-1:0] hlit_i,
  input logic [5:0] hdist_i,
  output logic done_o,
  // Frequency and rank RAM read ports
  output logic fq_re_o,
  output logic [FQ_AW-1:0] fq_raddr_o,
  input logic [HIST_RD_N-1:0][HIST_W-1:0] fq_rdata_i,
  output logic rk_re_o,
  output logic [RK_AW-1:0] rk_raddr_o,
  input logic [CNT_W-1:0] rk_rdata_i,
  // Code table beats
  output logic tbl_valid_o,
  input logic tbl_ready_i,
  output logic [HTB_IDX_W-1:0] tbl_sym_o,
  output logic [MAX_CODE_LEN-1:0] tbl_code_o,
  output logic [3:0] tbl_len_o,
  // Code-length sequence to the run-length coder
  output logic rle_valid_o,
  input logic rle_ready_i,
  output logic [3:0] rle_len_o,
  output logic rle_last_o
);

  logic                 active_q;
  logic [    CNT_W-1:0] s_q;  // next symbol to issue
  logic                 issue;
  logic                 adv1;  // S1 moves to S2
  logic                 adv2;  // S2 is taken

  // S1
  logic                 v1_q;
  logic [HTB_IDX_W-1:0] s1_q;
  // S2
  logic                 v2_q;
  logic [HTB_IDX_W-1:0] s2_q;
  logic [          3:0] len2_q;
  logic                 alph2_q;
  logic                 inc2_q;  // entry of the code-length sequence
  logic                 last2_q;  // last entry of the sequence

  // ---------------------------------------------------------------------------------------------
  // S0: reads
  // ---------------------------------------------------------------------------------------------
  assign issue   = active_q && (s_q < CNT_W'(HTB_SYMS)) && (!v1_q || adv1);
  assign rk_re_o = issue;
  logic [RK_AW-1:0] rk_base;  // first address of the buffer
  assign rk_base = (buf_i == 2'd2) ? RK_AW'(2 * HTB_SYMS) :
      ((buf_i == 2'd1) ? RK_AW'(HTB_SYMS) : '0);
  assign rk_raddr_o = RK_AW'(s_q) + rk_base;
  assign fq_re_o = issue && (s_q[2:0] == 3'd0);
  logic [FQ_AW-1:0] fq_base;  // first address of the buffer
  assign fq_base = (buf_i == 2'd2) ? FQ_AW'(2 * NRD) : ((buf_i == 2'd1) ? FQ_AW'(NRD) : '0);
  assign fq_raddr_o = FQ_AW'(s_q >> 3) + fq_base;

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
      s_q <= '0;
    end else if (issue) begin
      s_q <= s_q + CNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S1: code length of the symbol
  // ---------------------------------------------------------------------------------------------
  logic                 alph1;
  logic [HTB_IDX_W-1:0] x1;  // symbol within its alphabet
  logic [   HIST_W-1:0] f1;
  logic                 used1;
  logic [    CNT_W-1:0] m1;
  logic [          3:0] len_rank;
  logic [          3:0] len1;
  logic                 zero_used_q;  // symbol 0 of the current alphabet is used
  logic                 inc1;
  logic                 last1;

  assign alph1 = (s1_q >= HTB_IDX_W'(LITLEN_SYMS));
  assign x1 = alph1 ? (s1_q - HTB_IDX_W'(LITLEN_SYMS)) : s1_q;
  assign f1 = fq_rdata_i[s1_q[2:0]];
  assign used1 = (f1 != '0);
  assign m1 = alph1 ? m_d_i : m_ll_i;

  always_comb begin
    len_rank = 4'd1;
    for (int unsigned l = 1; l < MAX_CODE_LEN; l++) begin
      if (rk_rdata_i < (alph1 ? gt_d_i[l] : gt_ll_i[l])) begin
        len_rank = len_rank + 4'd1;
      end
    end
  end

  always_comb begin
    if (m1 >= CNT_W'(2)) begin
      len1 = used1 ? len_rank : 4'd0;
    end else if (m1 == CNT_W'(1)) begin
      // The used symbol and symbol 0, or symbol 1 when symbol 0 is the used one
      len1 = (used1 || (x1 == '0) || ((x1 == HTB_IDX_W'(1)) && zero_used_q)) ? 4'd1 : 4'd0;
    end else begin
      len1 = (x1 < HTB_IDX_W'(2)) ? 4'd1 : 4'd0;
    end
  end

  assign inc1  = alph1 ? (x1 < HTB_IDX_W'(hdist_i)) : (x1 < hlit_i);
  assign last1 = alph1 && (x1 == HTB_IDX_W'(hdist_i) - HTB_IDX_W'(1));

  always_ff @(posedge clk_i) begin
    if (adv1 && (x1 == '0)) begin
      zero_used_q <= used1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else if (start_i) begin
      v1_q <= 1'b0;
    end else if (issue) begin
      v1_q <= 1'b1;
    end else if (adv1) begin
      v1_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q <= HTB_IDX_W'(s_q);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S2: consumers
  // ---------------------------------------------------------------------------------------------
  logic                                      tbl_ok;
  logic                                      rle_need;
  logic                                      rle_ok;
  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_ll_q;
  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_d_q;
  logic [MAX_CODE_LEN-1:0]                   code2;

  assign rle_need = inc2_q;
  assign tbl_ok = !tbl_en_i || (tbl_go_i && tbl_ready_i);
  assign rle_ok = !rle_need || rle_ready_i;
  assign adv2 = v2_q && tbl_ok && rle_ok;
  assign adv1 = v1_q && (!v2_q || adv2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else if (start_i) begin
      v2_q <= 1'b0;
    end else if (adv1) begin
      v2_q <= 1'b1;
    end else if (adv2) begin
      v2_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv1) begin
      s2_q    <= s1_q;
      len2_q  <= len1;
      alph2_q <= alph1;
      inc2_q  <= inc1;
      last2_q <= last1;
    end
  end

  // Canonical codes: the next code of each length, per alphabet
  assign code2 = (len2_q == 4'd0) ? '0 : (alph2_q ? nc_d_q[len2_q] : nc_ll_q[len2_q]);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      nc_ll_q <= nc_ll_i;
      nc_d_q  <= nc_d_i;
    end else if (adv2 && (len2_q != 4'd0)) begin
      if (alph2_q) begin
        nc_d_q[len2_q] <= nc_d_q[len2_q] + MAX_CODE_LEN'(1);
      end else begin
        nc_ll_q[len2_q] <= nc_ll_q[len2_q] + MAX_CODE_LEN'(1);
      end
    end
  end

  assign tbl_valid_o = v2_q && tbl_en_i && tbl_go_i && rle_ok;
  assign tbl_sym_o = s2_q;
  assign tbl_code_o = code2;
  assign tbl_len_o = len2_q;

  assign rle_valid_o = v2_q && rle_need && tbl_ok;
  assign rle_len_o = len2_q;
  assign rle_last_o = last2_q;

  assign done_o = active_q && (s_q == CNT_W'(HTB_SYMS)) && !v1_q && !v2_q;
endmodule : amp_htb_scan
