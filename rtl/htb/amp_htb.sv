// amp_htb: Huffman table builder shared by NUM_CLANES compression lanes (contract: amp_htb_if).
// A round-robin arbiter takes one lane's request while the front end (amp_htb_front: histogram,
// sort, trees, length counts) is idle and one of the three buffers (frequency and rank RAM
// thirds) is free; the front end reads that lane's histogram and pulses its hist_done. Its
// results move, in request order, to the cost stage register; every request runs the cost stage
// (amp_htb_cost: dynamic and fixed costs, code-length code) on a copy of its context. The back
// end (amp_htb_back: type, lengths, codes, run-length coding, header, results) takes requests in
// order, huff = auto ones after their cost stage, huff = dynamic ones as it starts, and delivers
// res, tbl and hdr beats on the requesting lane's port. Front end, cost stage and back end work
// on up to three requests at once. evt_block_o pulses for every res beat taken. Latency and rate:
// see the unit page.
module amp_htb
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = SRV_NUM_CLANES,
  localparam int unsigned LANE_W     = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  // Lanes: requests and histogram reads (token buffers), results (encoders)
         amp_htb_if.htb lane       [NUM_CLANES],
  // Event: a result was delivered
  output logic          evt_block_o
);
  // Parameter checks at elaboration
  if (NUM_CLANES < 1 || NUM_CLANES > 4) begin : g_param_check0
    $error("amp_htb: NUM_CLANES must be 1 to 4");
  end

  localparam int unsigned NBUF = 3;  // request buffers: front end, cost stage, back end
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1);
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N;
  localparam int unsigned FQ_AW = $clog2(NBUF * NRD);
  localparam int unsigned FQ_W = HIST_RD_N * HIST_W;
  localparam int unsigned RK_AW = $clog2(NBUF * HTB_SYMS);
  localparam int unsigned RK_BANKS = 4;  // banks of the cost stage's rank RAM copy
  localparam int unsigned RB_AW = $clog2(NBUF * HTB_SYMS / RK_BANKS);
  localparam int unsigned NB_W = $clog2(HTB_HDR_W + 1);
  localparam int unsigned COST_W = 32;

  // ---------------------------------------------------------------------------------------------
  // Lane ports as vectors
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CLANES-1:0] req_valid;
  logic [NUM_CLANES-1:0][1:0] req_huff;
  logic [NUM_CLANES-1:0] req_first;
  logic [NUM_CLANES-1:0][HTB_SRC_W-1:0] req_src;
  logic [NUM_CLANES-1:0][HIST_RD_N-1:0][HIST_W-1:0] hist_data;
  logic [NUM_CLANES-1:0] res_ready;
  logic [NUM_CLANES-1:0] tbl_ready;
  logic [NUM_CLANES-1:0] hdr_ready;

  logic [NUM_CLANES-1:0] gnt;
  logic [LANE_W-1:0] gnt_idx;
  logic gnt_valid;
  logic accept;

  // Front end
  logic f_start;
  logic f_busy;
  logic f_done;
  logic [1:0] f_buf_q;
  logic [LANE_W-1:0] f_lane_q;
  logic [1:0] f_huff_q;
  logic f_first_q;
  logic [HTB_SRC_W-1:0] f_src_q;
  logic f_rd_en;
  logic [HTB_IDX_W-1:0] f_rd_idx;
  logic f_hist_done;

  // Front-end results (held until its next done)
  logic [CNT_W-1:0] f_m_ll;
  logic [CNT_W-1:0] f_m_d;
  logic [HTB_IDX_W-1:0] f_max_ll;
  logic [4:0] f_max_d;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] f_gt_ll;
  logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] f_nc_ll;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] f_gt_d;
  logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] f_nc_d;

  // Buffers, the front end's held result and the cost stage register (P)
  logic [1:0] nfull_q;  // buffers with front-end results the back end has not finished
  logic pend_q;  // the front end's outputs hold a result not yet in P
  logic [1:0] f_buf_done_q;  // buffer of that result
  logic p_load;
  logic p_valid_q;
  logic p_ready;  // P may go to the back end (cost stage done for huff = auto)
  logic p_cst_q;  // the cost stage has started P's request
  logic p_cost_q;  // the cost stage has finished P's request
  logic c_start;
  logic c_busy_q;  // the cost stage runs a request
  logic c_for_p_q;  // that request is still in P (else the back end has it)
  logic c_done;
  logic b_pre_ok;  // the back end's request has its cost-stage results at its start
  logic b_pre_done;  // the back end's request gets its cost-stage results now
  // Cost stage context: a copy of P's, held until its done (P meanwhile takes the next request)
  logic [1:0] c_buf_q;
  logic [CNT_W-1:0] c_m_ll_q;
  logic [CNT_W-1:0] c_m_d_q;
  logic [HTB_IDX_W-1:0] c_hlit_q;
  logic [5:0] c_hdist_q;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] c_gt_ll_q;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] c_gt_d_q;
  logic [COST_W-1:0] c_dyn;
  logic [COST_W-1:0] c_fix;
  logic [CL_SYMS-1:0][2:0] c_len_cl;
  logic [CL_SYMS-1:0][MAX_CL_LEN-1:0] c_code_cl;
  logic [4:0] c_hclen;
  logic [1:0] p_buf_q;
  logic [LANE_W-1:0] p_lane_q;
  logic [1:0] p_huff_q;
  logic p_first_q;
  logic [HTB_SRC_W-1:0] p_src_q;
  logic [CNT_W-1:0] p_m_ll_q;
  logic [CNT_W-1:0] p_m_d_q;
  logic [HTB_IDX_W-1:0] p_hlit_q;
  logic [5:0] p_hdist_q;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] p_gt_ll_q;
  logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] p_nc_ll_q;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] p_gt_d_q;
  logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] p_nc_d_q;
  logic [HTB_IDX_W-1:0] hi_ll;  // highest literal/length symbol with a length
  logic [4:0] hi_d;

  // Back end
  logic b_start;
  logic b_busy;
  logic b_done;
  logic [LANE_W-1:0] b_lane;
  logic b_res_valid;
  logic [1:0] b_res_btype;
  logic b_tbl_valid;
  logic [HTB_IDX_W-1:0] b_tbl_sym;
  logic [MAX_CODE_LEN-1:0] b_tbl_code;
  logic [3:0] b_tbl_len;
  logic b_hdr_valid;
  logic [HTB_HDR_W-1:0] b_hdr_bits;
  logic [NB_W-1:0] b_hdr_nbits;
  logic b_hdr_last;

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    assign req_valid[l]        = lane[l].req_valid;
    assign req_huff[l]         = lane[l].req_huff;
    assign req_first[l]        = lane[l].req_first;
    assign req_src[l]          = lane[l].req_src_bytes;
    assign hist_data[l]        = lane[l].hist_rd_data;
    assign res_ready[l]        = lane[l].res_ready;
    assign tbl_ready[l]        = lane[l].tbl_ready;
    assign hdr_ready[l]        = lane[l].hdr_ready;

    assign lane[l].req_ready   = accept && gnt[l];
    assign lane[l].hist_rd_en  = f_rd_en && (f_lane_q == LANE_W'(l));
    assign lane[l].hist_rd_idx = f_rd_idx;
    assign lane[l].hist_done   = f_hist_done && (f_lane_q == LANE_W'(l));
    assign lane[l].res_valid   = b_res_valid && (b_lane == LANE_W'(l));
    assign lane[l].res_btype   = b_res_btype;
    assign lane[l].tbl_valid   = b_tbl_valid && (b_lane == LANE_W'(l));
    assign lane[l].tbl_sym     = b_tbl_sym;
    assign lane[l].tbl_code    = b_tbl_code;
    assign lane[l].tbl_len     = b_tbl_len;
    assign lane[l].hdr_valid   = b_hdr_valid && (b_lane == LANE_W'(l));
    assign lane[l].hdr_bits    = b_hdr_bits;
    assign lane[l].hdr_nbits   = b_hdr_nbits;
    assign lane[l].hdr_last    = b_hdr_last;
  end

  // ---------------------------------------------------------------------------------------------
  // Arbitration and request capture
  // ---------------------------------------------------------------------------------------------
  amp_rr_arb #(
    .N(NUM_CLANES)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_valid),
    .advance_i  (accept),
    .gnt_o      (gnt),
    .gnt_idx_o  (gnt_idx),
    .gnt_valid_o(gnt_valid)
  );

  // A request is taken while the front end is idle, its previous result has moved on (its
  // outputs are overwritten only by the next done) and a buffer is free.
  assign accept  = gnt_valid && !f_busy && !pend_q && (nfull_q < 2'(NBUF));
  assign f_start = accept;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      f_lane_q  <= gnt_idx;
      f_huff_q  <= req_huff[gnt_idx];
      f_first_q <= req_first[gnt_idx];
      f_src_q   <= req_src[gnt_idx];
    end
  end

  // Buffers are used in rotation and freed in request order (the back end's done).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_buf_q <= '0;
      nfull_q <= '0;
      pend_q  <= 1'b0;
    end else begin
      if (f_done) begin
        f_buf_q <= (f_buf_q == 2'(NBUF - 1)) ? '0 : (f_buf_q + 2'd1);
      end
      nfull_q <= nfull_q + 2'(f_done) - 2'(b_done);
      if (f_done) begin
        pend_q <= 1'b1;
      end else if (p_load) begin
        pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_done) begin
      f_buf_done_q <= f_buf_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cost stage register: the front end's results of one request, held from the move out of the
  // front end until the back end copies them at its start (the front end meanwhile works on the
  // next request). HLIT and HDIST: with fewer than two used symbols the partner symbol 0 or 1
  // also has a length.
  // ---------------------------------------------------------------------------------------------
  assign p_load = pend_q && (!p_valid_q || b_start);
  // huff = auto waits for its costs; huff = dynamic needs only its cost stage started (its
  // code-length code arrives at the back end later, before the back end's scan ends).
  assign p_ready = p_valid_q && ((p_huff_q == HUFF_AUTO) ? p_cost_q : (p_cst_q || c_start));

  assign hi_ll = ((f_m_ll >= CNT_W'(2)) || ((f_m_ll == CNT_W'(1)) && (f_max_ll != '0))) ?
      f_max_ll : HTB_IDX_W'(1);
  assign hi_d = ((f_m_d >= CNT_W'(2)) || ((f_m_d == CNT_W'(1)) && (f_max_d != '0))) ?
      f_max_d : 5'd1;

  always_ff @(posedge clk_i) begin
    if (p_load) begin
      p_buf_q   <= f_buf_done_q;
      p_lane_q  <= f_lane_q;
      p_huff_q  <= f_huff_q;
      p_first_q <= f_first_q;
      p_src_q   <= f_src_q;
      p_m_ll_q  <= f_m_ll;
      p_m_d_q   <= f_m_d;
      p_hlit_q  <= (hi_ll < HTB_IDX_W'(256)) ? HTB_IDX_W'(257) : (hi_ll + HTB_IDX_W'(1));
      p_hdist_q <= 6'(hi_d) + 6'd1;
      p_gt_ll_q <= f_gt_ll;
      p_nc_ll_q <= f_nc_ll;
      p_gt_d_q  <= f_gt_d;
      p_nc_d_q  <= f_nc_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      if (p_load) begin
        p_valid_q <= 1'b1;
      end else if (b_start) begin
        p_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cost stage control. The cost stage takes P's request when it is idle. Requests reach the cost
  // stage and the back end in the same order, and the back end's request needs the cost stage's
  // results before its end (header, costs), so when the cost stage finishes a request that has
  // left P, that request is the one in the back end: the back end takes the results then
  // (b_pre_done); a request still in P takes them at its back-end start (b_pre_ok). A
  // huff = dynamic request may start the cost stage and the back end in one cycle, and P may be
  // loaded with the next request in it: the context copy takes P's registers before the load,
  // and the load clears P's flags.
  // ---------------------------------------------------------------------------------------------
  assign c_start = p_valid_q && !p_cst_q && !c_busy_q;
  assign b_pre_ok = p_cost_q || (c_done && c_for_p_q);
  assign b_pre_done = c_done && !c_for_p_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p_cst_q   <= 1'b0;
      p_cost_q  <= 1'b0;
      c_busy_q  <= 1'b0;
      c_for_p_q <= 1'b0;
    end else begin
      if (p_load) begin
        p_cst_q <= 1'b0;
      end else if (c_start) begin
        p_cst_q <= 1'b1;
      end
      if (p_load) begin
        p_cost_q <= 1'b0;
      end else if (c_done && c_for_p_q) begin
        p_cost_q <= 1'b1;
      end
      if (c_start) begin
        c_busy_q <= 1'b1;
      end else if (c_done) begin
        c_busy_q <= 1'b0;
      end
      if (c_start) begin
        c_for_p_q <= !b_start;
      end else if (b_start) begin
        c_for_p_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_start) begin
      c_buf_q   <= p_buf_q;
      c_m_ll_q  <= p_m_ll_q;
      c_m_d_q   <= p_m_d_q;
      c_hlit_q  <= p_hlit_q;
      c_hdist_q <= p_hdist_q;
      c_gt_ll_q <= p_gt_ll_q;
      c_gt_d_q  <= p_gt_d_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Frequency and rank RAMs (three buffers each), two copies written alike by the front end: one
  // read by the cost stage (index 0), one by the back end (index 1), so both scan at once. The
  // cost stage's rank copy is four banks by symbol mod 4 (a buffer holds 316 = 4 x 79 symbols,
  // so the bank is the low two address bits), read four symbols at a time.
  // ---------------------------------------------------------------------------------------------
  logic                           fq_we;
  logic [   FQ_AW-1:0]            fq_waddr;
  logic [    FQ_W-1:0]            fq_wdata;
  logic [         1:0]            fq_re;
  logic [         1:0][FQ_AW-1:0] fq_raddr;
  logic [         1:0][ FQ_W-1:0] fq_rdata;
  logic                           rk_we;
  logic [   RK_AW-1:0]            rk_waddr;
  logic [   CNT_W-1:0]            rk_wdata;
  logic                           rk_re;
  logic [   RK_AW-1:0]            rk_raddr;
  logic [   CNT_W-1:0]            rk_rdata;
  logic                           rb_re;
  logic [   RB_AW-1:0]            rb_raddr;
  logic [RK_BANKS-1:0][CNT_W-1:0] rb_rdata;

  if ((HTB_SYMS % RK_BANKS) != 0) begin : g_check_banks
    $error("amp_htb: a buffer of the rank RAM must fill whole bank rows");
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    amp_ram_1r1w #(
      .DEPTH(NBUF * NRD),
      .WIDTH(FQ_W)
    ) u_fq_ram (
      .clk_i     (clk_i),
      .we_i      (fq_we),
      .waddr_i   (fq_waddr),
      .wdata_i   (fq_wdata),
      .re_i      (fq_re[c]),
      .raddr_i   (fq_raddr[c]),
      .rdata_o   (fq_rdata[c]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end

  amp_ram_1r1w #(
    .DEPTH(NBUF * HTB_SYMS),
    .WIDTH(CNT_W)
  ) u_rk_ram (
    .clk_i     (clk_i),
    .we_i      (rk_we),
    .waddr_i   (rk_waddr),
    .wdata_i   (rk_wdata),
    .re_i      (rk_re),
    .raddr_i   (rk_raddr),
    .rdata_o   (rk_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  for (genvar b = 0; b < RK_BANKS; b++) begin : g_rk_bank
    amp_ram_1r1w #(
      .DEPTH(NBUF * HTB_SYMS / RK_BANKS),
      .WIDTH(CNT_W)
    ) u_rb_ram (
      .clk_i     (clk_i),
      .we_i      (rk_we && (rk_waddr[1:0] == 2'(b))),
      .waddr_i   (RB_AW'(rk_waddr >> 2)),
      .wdata_i   (rk_wdata),
      .re_i      (rb_re),
      .raddr_i   (rb_raddr),
      .rdata_o   (rb_rdata[b]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------------------------
  amp_htb_front u_front (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (f_start),
    .buf_i         (f_buf_q),
    .busy_o        (f_busy),
    .done_o        (f_done),
    .hist_rd_en_o  (f_rd_en),
    .hist_rd_idx_o (f_rd_idx),
    .hist_rd_data_i(hist_data[f_lane_q]),
    .hist_done_o   (f_hist_done),
    .fq_we_o       (fq_we),
    .fq_addr_o     (fq_waddr),
    .fq_wdata_o    (fq_wdata),
    .rk_we_o       (rk_we),
    .rk_addr_o     (rk_waddr),
    .rk_wdata_o    (rk_wdata),
    .m_ll_o        (f_m_ll),
    .m_d_o         (f_m_d),
    .max_ll_o      (f_max_ll),
    .max_d_o       (f_max_d),
    .gt_ll_o       (f_gt_ll),
    .nc_ll_o       (f_nc_ll),
    .gt_d_o        (f_gt_d),
    .nc_d_o        (f_nc_d)
  );

  // ---------------------------------------------------------------------------------------------
  // Cost stage: its context is P's in the start cycle (c_start) and the copy from the next cycle
  // on, while P may take the next request.
  // ---------------------------------------------------------------------------------------------
  logic [1:0] c_buf;
  logic [CNT_W-1:0] c_m_ll;
  logic [CNT_W-1:0] c_m_d;
  logic [HTB_IDX_W-1:0] c_hlit;
  logic [5:0] c_hdist;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] c_gt_ll;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] c_gt_d;

  assign c_buf   = c_start ? p_buf_q : c_buf_q;
  assign c_m_ll  = c_start ? p_m_ll_q : c_m_ll_q;
  assign c_m_d   = c_start ? p_m_d_q : c_m_d_q;
  assign c_hlit  = c_start ? p_hlit_q : c_hlit_q;
  assign c_hdist = c_start ? p_hdist_q : c_hdist_q;
  assign c_gt_ll = c_start ? p_gt_ll_q : c_gt_ll_q;
  assign c_gt_d  = c_start ? p_gt_d_q : c_gt_d_q;

  amp_htb_cost u_cost (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (c_start),
    .buf_i     (c_buf),
    .m_ll_i    (c_m_ll),
    .m_d_i     (c_m_d),
    .gt_ll_i   (c_gt_ll),
    .gt_d_i    (c_gt_d),
    .hlit_i    (c_hlit),
    .hdist_i   (c_hdist),
    .done_o    (c_done),
    .cost_dyn_o(c_dyn),
    .cost_fix_o(c_fix),
    .len_cl_o  (c_len_cl),
    .code_cl_o (c_code_cl),
    .hclen_o   (c_hclen),
    .fq_re_o   (fq_re[0]),
    .fq_raddr_o(fq_raddr[0]),
    .fq_rdata_i(fq_rdata[0]),
    .rk_re_o   (rb_re),
    .rk_raddr_o(rb_raddr),
    .rk_rdata_i(rb_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Back end
  // ---------------------------------------------------------------------------------------------
  assign b_start = p_ready && !b_busy;

  amp_htb_back #(
    .NUM_CLANES(NUM_CLANES)
  ) u_back (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (b_start),
    .buf_i        (p_buf_q),
    .lane_i       (p_lane_q),
    .huff_i       (p_huff_q),
    .first_i      (p_first_q),
    .src_bytes_i  (p_src_q),
    .m_ll_i       (p_m_ll_q),
    .m_d_i        (p_m_d_q),
    .hlit_i       (p_hlit_q),
    .hdist_i      (p_hdist_q),
    .gt_ll_i      (p_gt_ll_q),
    .nc_ll_i      (p_nc_ll_q),
    .gt_d_i       (p_gt_d_q),
    .nc_d_i       (p_nc_d_q),
    .pre_dyn_i    (c_dyn),
    .pre_fix_i    (c_fix),
    .pre_len_cl_i (c_len_cl),
    .pre_code_cl_i(c_code_cl),
    .pre_hclen_i  (c_hclen),
    .pre_ok_i     (b_pre_ok),
    .pre_done_i   (b_pre_done),
    .busy_o       (b_busy),
    .done_o       (b_done),
    .fq_re_o      (fq_re[1]),
    .fq_raddr_o   (fq_raddr[1]),
    .fq_rdata_i   (fq_rdata[1]),
    .rk_re_o      (rk_re),
    .rk_raddr_o   (rk_raddr),
    .rk_rdata_i   (rk_rdata),
    .lane_o       (b_lane),
    .res_valid_o  (b_res_valid),
    .res_ready_i  (res_ready[b_lane]),
    .res_btype_o  (b_res_btype),
    .tbl_valid_o  (b_tbl_valid),
    .tbl_ready_i  (tbl_ready[b_lane]),
    .tbl_sym_o    (b_tbl_sym),
    .tbl_code_o   (b_tbl_code),
    .tbl_len_o    (b_tbl_len),
    .hdr_valid_o  (b_hdr_valid),
    .hdr_ready_i  (hdr_ready[b_lane]),
    .hdr_bits_o   (b_hdr_bits),
    .hdr_nbits_o  (b_hdr_nbits),
    .hdr_last_o   (b_hdr_last)
  );

  assign evt_block_o = b_res_valid && res_ready[b_lane];
endmodule : amp_htb
