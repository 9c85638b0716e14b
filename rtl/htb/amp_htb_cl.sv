// amp_htb_cl: code-length code of a block from f_cl (held from start_i to done_o). Inserts the used
// code-length symbols, four symbols per cycle (sorted by amp_htb_sort4), into a 19-cell amp_htb_pq,
// builds the tree, gets the length counts with the limit 7 (amp_htb_blc), then in three cycles:
// every symbol's length (from its rank, or the two one-bit codes of fewer than two used symbols);
// its canonical code (the first code of its length plus the earlier symbols of that length) and its
// header bits f_cl * (len + extra); four partial sums of those bits; their sum and HCLEN from the
// lengths in the permuted order. done_o pulses when all outputs are valid; they hold until the next
// start_i. About 5 + 2 + m + (2 depth + limit steps + 9) + 5 cycles.
module amp_htb_cl
  import amp_pkg::*;
#(
  localparam int unsigned CNT_W  = $clog2(HTB_SYMS + 1),
  localparam int unsigned SYM_W  = $clog2(CL_SYMS),
  localparam int unsigned RK_W   = $clog2(CL_SYMS + 1),
  localparam int unsigned NODE_W = $clog2(CL_SYMS),
  localparam int unsigned BITS_W = 16
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               start_i,
  input  logic [CL_SYMS-1:0][     CNT_W-1:0] f_cl_i,
  output logic                               done_o,
  output logic [CL_SYMS-1:0][           2:0] len_cl_o,
  output logic [CL_SYMS-1:0][MAX_CL_LEN-1:0] code_cl_o,
  output logic [        4:0]                 hclen_o,
  output logic [ BITS_W-1:0]                 cl_bits_o
);
  localparam int unsigned NINS = 4;
  localparam int unsigned NGRP = (CL_SYMS + NINS - 1) / NINS;
  localparam int unsigned WGT_W = CNT_W;  // sums of f_cl are at most the 316 items
  localparam int unsigned PROD_W = CNT_W + 4;

  typedef enum logic [2:0] {
    CL_IDLE,
    CL_INS,
    CL_BUILD,
    CL_LEN,
    CL_CODE,
    CL_PSUM,   // four partial sums of the header bits
    CL_SUM,
    CL_DONE
  } cl_state_e;

  cl_state_e                                      state_q;
  logic      [$clog2(NGRP+1)-1:0]                 grp_q;
  logic      [          RK_W-1:0]                 m_q;
  logic      [       CL_SYMS-1:0][      RK_W-1:0] rank_q;
  logic      [       CL_SYMS-1:0][           2:0] len_q;
  logic      [       CL_SYMS-1:0][MAX_CL_LEN-1:0] code_q;
  logic      [       CL_SYMS-1:0][    PROD_W-1:0] prod_q;
  logic      [        BITS_W-1:0]                 bits_q;
  logic      [               4:0]                 hclen_q;
  logic                                           build_seen_q;  // the tree of this request started

  // ---------------------------------------------------------------------------------------------
  // Inserts, four symbols per cycle
  // ---------------------------------------------------------------------------------------------
  logic      [          NINS-1:0]                 g_v;
  logic      [          NINS-1:0][     WGT_W-1:0] g_wgt;
  logic      [          NINS-1:0][     SYM_W-1:0] g_sym;
  logic      [          NINS-1:0]                 ins_v;
  logic      [          NINS-1:0]                 ins_alph;
  logic      [          NINS-1:0][     WGT_W-1:0] ins_wgt;
  logic      [          NINS-1:0][     SYM_W-1:0] ins_sym;

  always_comb begin
    for (int unsigned k = 0; k < NINS; k++) begin
      g_sym[k] = SYM_W'(32'(grp_q) * NINS + k);
      g_wgt[k] = '0;
      g_v[k]   = 1'b0;
      if ((state_q == CL_INS) && (32'(grp_q) * NINS + k < CL_SYMS)) begin
        g_wgt[k] = f_cl_i[(32'(grp_q)*NINS+k)%CL_SYMS];
        g_v[k]   = (g_wgt[k] != '0);
      end
    end
  end

  amp_htb_sort4 #(
    .NS   (NINS),
    .WGT_W(WGT_W),
    .SYM_W(SYM_W)
  ) u_sort (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (g_v),
    .in_alph_i  ('0),
    .in_wgt_i   (g_wgt),
    .in_sym_i   (g_sym),
    .out_valid_o(ins_v),
    .out_alph_o (ins_alph),
    .out_wgt_o  (ins_wgt),
    .out_sym_o  (ins_sym)
  );

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      m_q <= '0;
    end else begin
      m_q <= m_q + RK_W'($countones(g_v));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tree and length counts
  // ---------------------------------------------------------------------------------------------
  logic                                  pq_build;
  logic                                  pq_busy;
  logic [           1:0]                 leaf_vld;
  logic [           1:0][     SYM_W-1:0] leaf_sym;
  logic [           1:0][      RK_W-1:0] leaf_rank;
  logic                                  node_we;
  logic                                  node_alph;  // always 0: one alphabet
  logic [    NODE_W-1:0]                 node_addr;
  logic [      RK_W-1:0]                 node_cf;
  logic                                  alph_done;
  logic                                  alph_done_id;
  logic                                  blc_done;
  logic [MAX_CL_LEN-1:1][      RK_W-1:0] blc_gt;
  logic [  MAX_CL_LEN:1][MAX_CL_LEN-1:0] blc_nc;
  logic                                  tr_re;
  logic [    NODE_W-1:0]                 tr_raddr;
  logic [      RK_W-1:0]                 tr_rdata;

  // The last group leaves the sort stage in the first CL_BUILD cycle.
  assign pq_build = (state_q == CL_BUILD) && !build_seen_q && (ins_v == '0) && !pq_busy;

  amp_htb_pq #(
    .N    (CL_SYMS),
    .NINS (NINS),
    .WGT_W(WGT_W),
    .SYM_W(SYM_W)
  ) u_pq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (start_i),
    .ins_valid_i   (ins_v),
    .ins_alph_i    (ins_alph),
    .ins_wgt_i     (ins_wgt),
    .ins_sym_i     (ins_sym),
    .build_i       (pq_build),
    .m0_i          (m_q),
    .m1_i          ('0),
    .busy_o        (pq_busy),
    .leaf_vld_o    (leaf_vld),
    .leaf_sym_o    (leaf_sym),
    .leaf_rank_o   (leaf_rank),
    .node_we_o     (node_we),
    .node_alph_o   (node_alph),
    .node_addr_o   (node_addr),
    .node_cf_o     (node_cf),
    .alph_done_o   (alph_done),
    .alph_done_id_o(alph_done_id)
  );

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (leaf_vld[k]) begin
        rank_q[leaf_sym[k]] <= leaf_rank[k];
      end
    end
  end

  amp_ram_1r1w #(
    .DEPTH(CL_SYMS),
    .WIDTH(RK_W)
  ) u_tree (
    .clk_i     (clk_i),
    .we_i      (node_we && !node_alph),
    .waddr_i   (node_addr),
    .wdata_i   (node_cf),
    .re_i      (tr_re),
    .raddr_i   (tr_raddr),
    .rdata_o   (tr_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  amp_htb_blc #(
    .NODE_W(NODE_W),
    .CNT_W (RK_W),
    .LMAX  (MAX_CL_LEN),
    .NLEV  (20)
  ) u_blc (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (alph_done && !alph_done_id),
    .base_i   ('0),
    .m_i      (m_q),
    .rd_en_o  (tr_re),
    .rd_addr_o(tr_raddr),
    .rd_data_i(tr_rdata),
    .done_o   (blc_done),
    .gt_o     (blc_gt),
    .nc_o     (blc_nc)
  );

  // ---------------------------------------------------------------------------------------------
  // Lengths (CL_LEN), codes and bits (CL_CODE), partial sums (CL_PSUM), sum and HCLEN (CL_SUM)
  // ---------------------------------------------------------------------------------------------
  logic [CL_SYMS-1:0][2:0] len_d;

  always_comb begin
    for (int unsigned s = 0; s < CL_SYMS; s++) begin
      logic [2:0] lr;
      lr = 3'd1;
      for (int unsigned l = 1; l < MAX_CL_LEN; l++) begin
        if (rank_q[s] < blc_gt[l]) begin
          lr = lr + 3'd1;
        end
      end
      if (m_q >= RK_W'(2)) begin
        len_d[s] = (f_cl_i[s] != '0) ? lr : 3'd0;
      end else if (m_q == RK_W'(1)) begin
        // The used symbol and symbol 0, or symbol 1 when symbol 0 is the used one
        len_d[s] = ((f_cl_i[s] != '0) || (s == 0) || ((s == 1) && (f_cl_i[0] != '0))) ? 3'd1 : 3'd0;
      end else begin
        len_d[s] = (s < 2) ? 3'd1 : 3'd0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CL_LEN) begin
      len_q <= len_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CL_CODE) begin
      for (int unsigned s = 0; s < CL_SYMS; s++) begin
        logic [MAX_CL_LEN-1:0] n_before;  // earlier symbols of the same length
        logic [3:0] xc;
        n_before = '0;
        for (int unsigned o = 0; o < s; o++) begin
          if (len_q[o] == len_q[s]) begin
            n_before = n_before + MAX_CL_LEN'(1);
          end
        end
        code_q[s] <= (len_q[s] == 3'd0) ? '0 : (blc_nc[len_q[s]] + n_before);
        xc = (s == 16) ? 4'd2 : (s == 17) ? 4'd3 : (s == 18) ? 4'd7 : 4'd0;
        prod_q[s] <= PROD_W'(f_cl_i[s]) * PROD_W'(4'(len_q[s]) + xc);
      end
    end
  end

  localparam int unsigned NPS = 4;  // partial sums, of at most 5 products each

  logic [   NPS-1:0][BITS_W-1:0] psum_d;
  logic [   NPS-1:0][BITS_W-1:0] psum_q;
  logic [BITS_W-1:0]             bits_sum;
  logic [       4:0]             hclen_d;

  always_comb begin
    psum_d = '0;
    for (int unsigned s = 0; s < CL_SYMS; s++) begin
      psum_d[s%NPS] = psum_d[s%NPS] + BITS_W'(prod_q[s]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CL_PSUM) begin
      psum_q <= psum_d;
    end
  end

  assign bits_sum = psum_q[0] + psum_q[1] + psum_q[2] + psum_q[3];

  always_comb begin
    hclen_d = 5'd4;
    for (int unsigned k = 0; k < CL_SYMS; k++) begin
      if ((len_q[CL_ORDER[k]] != 3'd0) && (k + 1 > 4)) begin
        hclen_d = 5'(k + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CL_SUM) begin
      bits_q  <= bits_sum;
      hclen_q <= hclen_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= CL_IDLE;
      build_seen_q <= 1'b0;
    end else begin
      unique case (state_q)
        CL_IDLE: begin
          if (start_i) begin
            state_q      <= CL_INS;
            build_seen_q <= 1'b0;
          end
        end
        CL_INS: begin
          if (32'(grp_q) == NGRP - 1) begin
            state_q <= CL_BUILD;
          end
        end
        CL_BUILD: begin
          if (pq_build) begin
            build_seen_q <= 1'b1;
          end
          if (blc_done) begin
            state_q <= CL_LEN;
          end
        end
        CL_LEN:  state_q <= CL_CODE;
        CL_CODE: state_q <= CL_PSUM;
        CL_PSUM: state_q <= CL_SUM;
        CL_SUM:  state_q <= CL_DONE;
        CL_DONE: state_q <= CL_IDLE;
        default: state_q <= CL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      grp_q <= '0;
    end else if (state_q == CL_INS) begin
      grp_q <= grp_q + 1'b1;
    end
  end

  assign done_o = (state_q == CL_DONE);
  assign len_cl_o = len_q;
  assign code_cl_o = code_q;
  assign hclen_o = hclen_q;
  assign cl_bits_o = bits_q;
endmodule : amp_htb_cl
