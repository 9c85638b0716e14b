// amp_htb_front: front end of the table builder for one request at a time. Reads the lane's
// histogram (40 reads of 8 counters, data one cycle after each read, registered before use), writes
// it to the frequency RAM (buffer buf_i), feeds the non-zero counters four per cycle into the
// sorter (amp_htb_pq, the four sorted by key in a register stage before it), builds the
// literal/length then the distance tree, ranks the leaves (amp_htb_rank) and gets the length counts
// of both alphabets (amp_htb_blc, the literal/length alphabet's while the distance tree is built).
// hist_done_o pulses in the cycle after the last read's data was taken. done_o pulses when every
// output is valid and the rank RAM written; the outputs hold until the next done_o. Reads are
// issued only while the data queue has room.
module amp_htb_front
  import amp_pkg::*;
#(
  localparam int unsigned NBUF = 3,  // request buffers of the table builder (amp_htb)
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned NODE_W = $clog2(HTB_SYMS),
  localparam int unsigned WGT_W = HIST_W + HTB_IDX_W,
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned RD_W = $clog2(NRD + 1),
  localparam int unsigned FQ_AW = $clog2(NBUF * NRD),
  localparam int unsigned FQ_W = HIST_RD_N * HIST_W,
  localparam int unsigned RK_AW = $clog2(NBUF * HTB_SYMS)
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // Start of a request
  input  logic                                      start_i,
  input  logic [             1:0]                   buf_i,
  output logic                                      busy_o,
  output logic                                      done_o,
  // Histogram read (the requesting lane's, multiplexed outside)
  output logic                                      hist_rd_en_o,
  output logic [   HTB_IDX_W-1:0]                   hist_rd_idx_o,
  input  logic [   HIST_RD_N-1:0][      HIST_W-1:0] hist_rd_data_i,
  output logic                                      hist_done_o,
  // Frequency RAM write port
  output logic                                      fq_we_o,
  output logic [       FQ_AW-1:0]                   fq_addr_o,
  output logic [        FQ_W-1:0]                   fq_wdata_o,
  // Rank RAM write port
  output logic                                      rk_we_o,
  output logic [       RK_AW-1:0]                   rk_addr_o,
  output logic [       CNT_W-1:0]                   rk_wdata_o,
  // Results of the request
  output logic [       CNT_W-1:0]                   m_ll_o,          // used literal/length symbols
  output logic [       CNT_W-1:0]                   m_d_o,           // used distance symbols
  output logic [   HTB_IDX_W-1:0]                   max_ll_o,        // highest used ll symbol
  output logic [             4:0]                   max_d_o,         // highest used distance symbol
  output logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_ll_o,
  output logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_ll_o,
  output logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_d_o,
  output logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_d_o
);
  localparam int unsigned QDEPTH = 4;  // histogram data queue
  localparam int unsigned QLVL_W = $clog2(QDEPTH + 1);
  localparam int unsigned QW = FQ_W + RD_W;

  typedef enum logic [2:0] {
    FE_IDLE,
    FE_HIST,   // reads and inserts
    FE_BUILD,  // trees and length counts
    FE_DRAIN,  // rank RAM writes
    FE_DONE
  } fe_state_e;

  fe_state_e state_q;
  logic [1:0] buf_q;

  // ---------------------------------------------------------------------------------------------
  // Histogram reads and data queue
  // ---------------------------------------------------------------------------------------------
  logic [RD_W-1:0] rd_word_q;  // reads issued
  logic rd_q;  // a read was issued last cycle: its data is on hist_rd_data_i
  logic [RD_W-1:0] rd_word_d_q;  // word of that read
  logic hd_v_q;  // registered histogram data
  logic [FQ_W-1:0] hd_q;
  logic [RD_W-1:0] hd_word_q;
  logic last_taken_q;  // the last read's data was taken last cycle
  logic rd_issue;
  logic [QLVL_W-1:0] q_level;
  logic q_push_ready;
  logic q_valid;
  logic q_pop;
  logic [QW-1:0] q_data;

  assign rd_issue = (state_q == FE_HIST) && (rd_word_q < RD_W'(NRD)) &&
      ((32'(q_level) + 32'(rd_q) + 32'(hd_v_q)) < QDEPTH);
  assign hist_rd_en_o = rd_issue;
  assign hist_rd_idx_o = HTB_IDX_W'(rd_word_q) << $clog2(HIST_RD_N);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_q         <= 1'b0;
      hd_v_q       <= 1'b0;
      last_taken_q <= 1'b0;
    end else begin
      rd_q         <= rd_issue;
      hd_v_q       <= rd_q;
      last_taken_q <= rd_q && (rd_word_d_q == RD_W'(NRD - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rd_word_q <= '0;
    end else if (rd_issue) begin
      rd_word_q <= rd_word_q + RD_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_word_d_q <= rd_word_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_q) begin
      hd_q      <= hist_rd_data_i;
      hd_word_q <= rd_word_d_q;
    end
  end

  assign hist_done_o = last_taken_q;

  assign fq_we_o = hd_v_q;
  logic [FQ_AW-1:0] fq_base;  // first address of the buffer
  assign fq_base = (buf_q == 2'd2) ? FQ_AW'(2 * NRD) : ((buf_q == 2'd1) ? FQ_AW'(NRD) : '0);
  assign fq_addr_o = FQ_AW'(hd_word_q) + fq_base;
  assign fq_wdata_o = hd_q;

  amp_fifo_sync #(
    .WIDTH(QW),
    .DEPTH(QDEPTH)
  ) u_q (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(hd_v_q),
    .push_ready_o(q_push_ready),
    .push_data_i ({hd_word_q, hd_q}),
    .pop_valid_o (q_valid),
    .pop_ready_i (q_pop),
    .pop_data_o  (q_data),
    .level_o     (q_level)
  );

  // ---------------------------------------------------------------------------------------------
  // Compaction: up to NINS non-zero counters of a read per cycle (C), sorted by key (I)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PK_W = $clog2(HIST_RD_N);
  localparam int unsigned NINS = 4;

  logic                                cur_v_q;
  logic [HIST_RD_N-1:0]                cur_mask_q;
  logic [HIST_RD_N-1:0][   HIST_W-1:0] cur_data_q;
  logic [     RD_W-1:0]                cur_word_q;
  logic [       NINS:0][HIST_RD_N-1:0] mask_k;  // mask without the picks before k
  logic [     NINS-1:0][HIST_RD_N-1:0] pick;  // lowest set bit of mask_k
  logic [     NINS-1:0][     PK_W-1:0] pick_idx;
  logic                                cur_free;  // cur is empty after this cycle
  logic [HIST_RD_N-1:0]                new_mask;
  logic [HIST_RD_N-1:0][   HIST_W-1:0] new_data;
  logic [     RD_W-1:0]                new_word;

  assign new_data = q_data[FQ_W-1:0];
  assign new_word = q_data[QW-1-:RD_W];

  always_comb begin
    for (int unsigned j = 0; j < HIST_RD_N; j++) begin
      new_mask[j] = (new_data[j] != '0) && ((32'(new_word) * HIST_RD_N + j) < HTB_SYMS);
    end
  end

  always_comb begin
    logic [HIST_RD_N-1:0] m;
    m         = cur_mask_q;
    mask_k[0] = cur_mask_q;
    for (int unsigned k = 0; k < NINS; k++) begin
      pick[k]     = m & (~m + 1'b1);
      m           = m & ~pick[k];
      mask_k[k+1] = m;
      pick_idx[k] = '0;
      for (int unsigned j = 0; j < HIST_RD_N; j++) begin
        if (pick[k][j]) begin
          pick_idx[k] = PK_W'(j);
        end
      end
    end
  end

  assign cur_free = !cur_v_q || (mask_k[NINS] == '0);
  assign q_pop = q_valid && cur_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_v_q <= 1'b0;
    end else if (q_pop) begin
      cur_v_q <= 1'b1;
    end else if (cur_free) begin
      cur_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_pop) begin
      cur_mask_q <= new_mask;
      cur_data_q <= new_data;
      cur_word_q <= new_word;
    end else if (cur_v_q) begin
      cur_mask_q <= mask_k[NINS];
    end
  end

  // C: the counters taken, in ascending symbol order from slot 0
  logic [NINS-1:0]                c_v_q;
  logic [NINS-1:0]                c_alph_q;
  logic [NINS-1:0][    WGT_W-1:0] c_wgt_q;
  logic [NINS-1:0][HTB_IDX_W-1:0] c_sym_q;
  logic [NINS-1:0]                c_take;
  logic [NINS-1:0][HTB_IDX_W-1:0] c_sym_d;

  always_comb begin
    for (int unsigned k = 0; k < NINS; k++) begin
      c_take[k]  = cur_v_q && (mask_k[k] != '0);
      c_sym_d[k] = (HTB_IDX_W'(cur_word_q) << PK_W) | HTB_IDX_W'(pick_idx[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_v_q <= '0;
    end else begin
      c_v_q <= c_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_take[0]) begin
      for (int unsigned k = 0; k < NINS; k++) begin
        c_alph_q[k] <= (c_sym_d[k] >= HTB_IDX_W'(LITLEN_SYMS));
        c_sym_q[k]  <= c_sym_d[k];
        c_wgt_q[k]  <= WGT_W'(cur_data_q[pick_idx[k]]);
      end
    end
  end

  // I: the slots sorted by key
  logic [NINS-1:0]                ins_v;
  logic [NINS-1:0]                ins_alph;
  logic [NINS-1:0][    WGT_W-1:0] ins_wgt;
  logic [NINS-1:0][HTB_IDX_W-1:0] ins_sym;

  amp_htb_sort4 #(
    .NS   (NINS),
    .WGT_W(WGT_W),
    .SYM_W(HTB_IDX_W)
  ) u_sort (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (c_v_q),
    .in_alph_i  (c_alph_q),
    .in_wgt_i   (c_wgt_q),
    .in_sym_i   (c_sym_q),
    .out_valid_o(ins_v),
    .out_alph_o (ins_alph),
    .out_wgt_o  (ins_wgt),
    .out_sym_o  (ins_sym)
  );

  // Used-symbol counts and highest used symbols (symbols arrive in ascending order)
  logic [    CNT_W-1:0] m_ll_q;
  logic [    CNT_W-1:0] m_d_q;
  logic [HTB_IDX_W-1:0] max_ll_q;
  logic [          4:0] max_d_q;
  logic [     NINS-1:0] c_ll;  // slot holds a literal/length symbol
  logic [     NINS-1:0] c_d;

  assign c_ll = c_v_q & ~c_alph_q;
  assign c_d  = c_v_q & c_alph_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      m_ll_q   <= '0;
      m_d_q    <= '0;
      max_ll_q <= '0;
      max_d_q  <= '0;
    end else begin
      m_ll_q <= m_ll_q + CNT_W'($countones(c_ll));
      m_d_q  <= m_d_q + CNT_W'($countones(c_d));
      for (int unsigned k = 0; k < NINS; k++) begin
        if (c_ll[k]) begin
          max_ll_q <= c_sym_q[k];
        end
        if (c_d[k]) begin
          max_d_q <= 5'(c_sym_q[k] - HTB_IDX_W'(LITLEN_SYMS));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sorter and tree
  // ---------------------------------------------------------------------------------------------
  logic                             hist_idle;
  logic                             pq_build;
  logic                             pq_busy;
  logic [       1:0]                leaf_vld;
  logic [       1:0][HTB_IDX_W-1:0] leaf_sym;
  logic [       1:0][    CNT_W-1:0] leaf_rank;
  logic                             node_we;
  logic [NODE_W-1:0]                node_addr;
  logic                             node_alph;
  logic [ CNT_W-1:0]                node_cf;
  logic                             alph_done;
  logic                             alph_done_id;

  assign hist_idle = (rd_word_q == RD_W'(NRD)) && !rd_q && !hd_v_q && !q_valid && !cur_v_q &&
      (c_v_q == '0) && (ins_v == '0);
  assign pq_build = (state_q == FE_HIST) && hist_idle;

  amp_htb_pq #(
    .N    (HTB_SYMS),
    .NINS (NINS),
    .WGT_W(WGT_W),
    .SYM_W(HTB_IDX_W)
  ) u_pq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (start_i),
    .ins_valid_i   (ins_v),
    .ins_alph_i    (ins_alph),
    .ins_wgt_i     (ins_wgt),
    .ins_sym_i     (ins_sym),
    .build_i       (pq_build),
    .m0_i          (m_ll_q),
    .m1_i          (m_d_q),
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

  logic rank_busy;

  amp_htb_rank u_rank (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .buf_i      (buf_i),
    .leaf_vld_i (leaf_vld),
    .leaf_sym_i (leaf_sym),
    .leaf_rank_i(leaf_rank),
    .rk_we_o    (rk_we_o),
    .rk_addr_o  (rk_addr_o),
    .rk_wdata_o (rk_wdata_o),
    .busy_o     (rank_busy)
  );

  // One tree RAM and one length counter per alphabet, so that the distance alphabet's counts
  // run while the literal/length alphabet's do.
  localparam int unsigned DNODE_W = $clog2(DIST_SYMS);
  logic               tr_re;
  logic [ NODE_W-1:0] tr_raddr;
  logic [  CNT_W-1:0] tr_rdata;
  logic               trd_re;
  logic [DNODE_W-1:0] trd_raddr;
  logic [  CNT_W-1:0] trd_rdata;

  amp_ram_1r1w #(
    .DEPTH(LITLEN_SYMS),
    .WIDTH(CNT_W)
  ) u_tree_ll (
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

  amp_ram_1r1w #(
    .DEPTH(DIST_SYMS),
    .WIDTH(CNT_W)
  ) u_tree_d (
    .clk_i     (clk_i),
    .we_i      (node_we && node_alph),
    .waddr_i   (DNODE_W'(node_addr)),
    .wdata_i   (node_cf),
    .re_i      (trd_re),
    .raddr_i   (trd_raddr),
    .rdata_o   (trd_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  // ---------------------------------------------------------------------------------------------
  // Length counts, started when the alphabet's tree is done
  // ---------------------------------------------------------------------------------------------
  logic                                      ll_done_q;
  logic                                      d_done_q;
  logic                                      blc_ll_done;
  logic                                      blc_d_done;
  logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_ll;
  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_ll;
  logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_d;
  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_d;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ll_done_q <= 1'b0;
      d_done_q  <= 1'b0;
    end else if (start_i) begin
      ll_done_q <= 1'b0;
      d_done_q  <= 1'b0;
    end else begin
      if (blc_ll_done) begin
        ll_done_q <= 1'b1;
      end
      if (blc_d_done) begin
        d_done_q <= 1'b1;
      end
    end
  end

  amp_htb_blc #(
    .NODE_W(NODE_W),
    .CNT_W (CNT_W),
    .LMAX  (MAX_CODE_LEN),
    .NLEV  (40)
  ) u_blc_ll (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (alph_done && !alph_done_id),
    .base_i   ('0),
    .m_i      (m_ll_q),
    .rd_en_o  (tr_re),
    .rd_addr_o(tr_raddr),
    .rd_data_i(tr_rdata),
    .done_o   (blc_ll_done),
    .gt_o     (gt_ll),
    .nc_o     (nc_ll)
  );

  amp_htb_blc #(
    .NODE_W(DNODE_W),
    .CNT_W (CNT_W),
    .LMAX  (MAX_CODE_LEN),
    .NLEV  (40)
  ) u_blc_d (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (alph_done && alph_done_id),
    .base_i   ('0),
    .m_i      (m_d_q),
    .rd_en_o  (trd_re),
    .rd_addr_o(trd_raddr),
    .rd_data_i(trd_rdata),
    .done_o   (blc_d_done),
    .gt_o     (gt_d),
    .nc_o     (nc_d)
  );

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= FE_IDLE;
    end else begin
      unique case (state_q)
        FE_IDLE: begin
          if (start_i) begin
            state_q <= FE_HIST;
          end
        end
        FE_HIST: begin
          if (pq_build) begin
            state_q <= FE_BUILD;
          end
        end
        FE_BUILD: begin
          if (ll_done_q && d_done_q && !pq_busy) begin
            state_q <= FE_DRAIN;
          end
        end
        FE_DRAIN: begin
          if (!rank_busy) begin
            state_q <= FE_DONE;
          end
        end
        FE_DONE: state_q <= FE_IDLE;
        default: state_q <= FE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      buf_q <= buf_i;
    end
  end

  // Outputs are loaded when the request is done and hold until the next one is.
  always_ff @(posedge clk_i) begin
    if (state_q == FE_DONE) begin
      m_ll_o   <= m_ll_q;
      m_d_o    <= m_d_q;
      max_ll_o <= max_ll_q;
      max_d_o  <= max_d_q;
      gt_ll_o  <= gt_ll;
      nc_ll_o  <= nc_ll;
      gt_d_o   <= gt_d;
      nc_d_o   <= nc_d;
    end
  end

  assign done_o = (state_q == FE_DONE);
  assign busy_o = (state_q != FE_IDLE);

  logic unused_q_push_ready;
  assign unused_q_push_ready = q_push_ready;
endmodule : amp_htb_front
