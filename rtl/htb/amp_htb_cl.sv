// amp_htb_cl: code-length code of a block from f_cl (held from start_i to done_o). Inserts the
// used code-length symbols, one per cycle in symbol order, into a 19-cell amp_htb_pq, builds the
// tree, gets the length counts with the limit 7 (amp_htb_blc), then one loop over the 19
// symbols gives each symbol's length (from its rank, or the two one-bit codes of fewer than two
// used symbols), its canonical code and the bits f_cl * (len + extra) of the header. HCLEN is
// taken from the lengths in the permuted order in the last cycle. done_o pulses when all
// outputs are valid; they hold until the next start_i. About 19 + m + 2 m + 26 cycles.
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
  typedef enum logic [2:0] {
    CL_IDLE,
    CL_INS,
    CL_BUILD,
    CL_CODE,
    CL_HCLEN,
    CL_DONE
  } cl_state_e;

  // Permuted order of the code-length code lengths in the header
  localparam logic [CL_SYMS-1:0][4:0] CL_ORDER = {
    5'd15,
    5'd1,
    5'd14,
    5'd2,
    5'd13,
    5'd3,
    5'd12,
    5'd4,
    5'd11,
    5'd5,
    5'd10,
    5'd6,
    5'd9,
    5'd7,
    5'd8,
    5'd0,
    5'd18,
    5'd17,
    5'd16
  };

  cl_state_e                                  state_q;
  logic      [     SYM_W-1:0]                 s_q;
  logic                                       ins_v_q;
  logic      [           8:0]                 ins_wgt_q;
  logic      [     SYM_W-1:0]                 ins_sym_q;
  logic      [      RK_W-1:0]                 m_q;
  logic      [   CL_SYMS-1:0][      RK_W-1:0] rank_q;
  logic      [   CL_SYMS-1:0][           2:0] len_q;
  logic      [   CL_SYMS-1:0][MAX_CL_LEN-1:0] code_q;
  logic      [  MAX_CL_LEN:1][MAX_CL_LEN-1:0] nc_q;
  logic      [    BITS_W-1:0]                 bits_q;
  logic      [           4:0]                 hclen_q;

  logic                                       pq_build;
  logic                                       pq_busy;
  logic      [           1:0]                 leaf_vld;
  logic      [           1:0][     SYM_W-1:0] leaf_sym;
  logic      [           1:0][      RK_W-1:0] leaf_rank;
  logic                                       node_we;
  logic                                       node_alph;  // always 0: one alphabet
  logic      [    NODE_W-1:0]                 node_addr;
  logic      [      RK_W-1:0]                 node_cf;
  logic                                       alph_done;
  logic                                       alph_done_id;
  logic                                       blc_start;
  logic                                       blc_done;
  logic      [MAX_CL_LEN-1:1][      RK_W-1:0] blc_gt;
  logic      [  MAX_CL_LEN:1][MAX_CL_LEN-1:0] blc_nc;
  logic                                       tr_re;
  logic      [    NODE_W-1:0]                 tr_raddr;
  logic      [      RK_W-1:0]                 tr_rdata;

  // ---------------------------------------------------------------------------------------------
  // Inserts and tree
  // ---------------------------------------------------------------------------------------------
  logic                                       ins_take;
  logic                                       build_seen_q;  // the tree of this request was started

  assign ins_take = (state_q == CL_INS) && (f_cl_i[s_q] != '0);
  // The last insert leaves the insert register in the first CL_BUILD cycle.
  assign pq_build = (state_q == CL_BUILD) && !build_seen_q && !ins_v_q && !pq_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ins_v_q <= 1'b0;
    end else begin
      ins_v_q <= ins_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_take) begin
      ins_wgt_q <= 9'(f_cl_i[s_q]);
      ins_sym_q <= s_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      m_q <= '0;
    end else if (ins_take) begin
      m_q <= m_q + RK_W'(1);
    end
  end

  amp_htb_pq #(
    .N    (CL_SYMS),
    .NINS (1),
    .WGT_W(9),
    .SYM_W(SYM_W)
  ) u_pq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (start_i),
    .ins_valid_i   (ins_v_q),
    .ins_alph_i    (1'b0),
    .ins_wgt_i     (ins_wgt_q),
    .ins_sym_i     (ins_sym_q),
    .build_i       (pq_build),
    .m0_i          (m_q),
    .m1_i          ('0),
    .busy_o        (pq_busy),
    .leaf_vld_o    (leaf_vld),
    .leaf_sym_o    (leaf_sym),
    .leaf_rank_o   (leaf_rank),
    .node_we_o     (node_we),
    .node_addr_o   (node_addr),
    .node_alph_o   (node_alph),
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

  assign blc_start = alph_done && !alph_done_id;

  amp_htb_blc #(
    .NODE_W(NODE_W),
    .CNT_W (RK_W),
    .LMAX  (MAX_CL_LEN),
    .NLEV  (20)
  ) u_blc (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (blc_start),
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
  // Lengths, codes and header bits, one symbol per cycle
  // ---------------------------------------------------------------------------------------------
  logic [2:0] len_s;  // length of symbol s_q
  logic [2:0] len_rank;
  logic       used_s;
  logic [2:0] xc_s;

  assign used_s = (f_cl_i[s_q] != '0);

  always_comb begin
    len_rank = 3'd1;
    for (int unsigned l = 1; l < MAX_CL_LEN; l++) begin
      if (rank_q[s_q] < blc_gt[l]) begin
        len_rank = len_rank + 3'd1;
      end
    end
  end

  always_comb begin
    if (m_q >= RK_W'(2)) begin
      len_s = used_s ? len_rank : 3'd0;
    end else if (m_q == RK_W'(1)) begin
      len_s = (used_s || (s_q == '0) || ((s_q == SYM_W'(1)) && (f_cl_i[0] != '0))) ? 3'd1 : 3'd0;
    end else begin
      len_s = (s_q < SYM_W'(2)) ? 3'd1 : 3'd0;
    end
  end

  always_comb begin
    unique case (s_q)
      SYM_W'(16): xc_s = 3'd2;
      SYM_W'(17): xc_s = 3'd3;
      SYM_W'(18): xc_s = 3'd7;
      default:    xc_s = 3'd0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (blc_done) begin
      nc_q   <= blc_nc;
      bits_q <= '0;
    end else if (state_q == CL_CODE) begin
      len_q[s_q]  <= len_s;
      code_q[s_q] <= (len_s == 3'd0) ? '0 : nc_q[len_s];
      if (len_s != 3'd0) begin
        nc_q[len_s] <= nc_q[len_s] + MAX_CL_LEN'(1);
      end
      bits_q <= bits_q + BITS_W'(f_cl_i[s_q]) * BITS_W'(4'(len_s) + 4'(xc_s));
    end
  end

  logic [4:0] hclen_d;

  always_comb begin
    hclen_d = 5'd4;
    for (int unsigned k = 0; k < CL_SYMS; k++) begin
      if ((len_q[CL_ORDER[k]] != 3'd0) && (k + 1 > 4)) begin
        hclen_d = 5'(k + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CL_HCLEN) begin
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
          if (s_q == SYM_W'(CL_SYMS - 1)) begin
            state_q <= CL_BUILD;
          end
        end
        CL_BUILD: begin
          if (pq_build) begin
            build_seen_q <= 1'b1;
          end
          if (blc_done) begin
            state_q <= CL_CODE;
          end
        end
        CL_CODE: begin
          if (s_q == SYM_W'(CL_SYMS - 1)) begin
            state_q <= CL_HCLEN;
          end
        end
        CL_HCLEN: state_q <= CL_DONE;
        CL_DONE:  state_q <= CL_IDLE;
        default:  state_q <= CL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || blc_done) begin
      s_q <= '0;
    end else if ((state_q == CL_INS) || (state_q == CL_CODE)) begin
      s_q <= (s_q == SYM_W'(CL_SYMS - 1)) ? '0 : s_q + SYM_W'(1);
    end
  end

  assign done_o = (state_q == CL_DONE);
  assign len_cl_o = len_q;
  assign code_cl_o = code_q;
  assign hclen_o = hclen_q;
  assign cl_bits_o = bits_q;
endmodule : amp_htb_cl
