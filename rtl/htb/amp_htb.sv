// amp_htb: Huffman table builder shared by NUM_CLANES compression lanes (contract: amp_htb_if).
// A round-robin arbiter takes one lane's request while the front end (amp_htb_front: histogram,
// sort, trees, length counts) is idle and one of the two buffers (frequency and rank RAM
// halves) is free; the front end reads that lane's histogram and pulses its hist_done. The back
// end (amp_htb_back: lengths, codes, run-length coding, code-length code, costs, type, results)
// takes the front end's results in request order and delivers res, tbl and hdr beats on the
// requesting lane's port. Front and back work on two requests at once. evt_block_o pulses for
// every res beat taken. Latency and rate: see the unit page.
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

  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1);
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N;
  localparam int unsigned FQ_AW = $clog2(2 * NRD);
  localparam int unsigned FQ_W = HIST_RD_N * HIST_W;
  localparam int unsigned RK_AW = $clog2(2 * HTB_SYMS);
  localparam int unsigned NB_W = $clog2(HTB_HDR_W + 1);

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
  logic f_buf_q;
  logic [LANE_W-1:0] f_lane_q;
  logic [1:0] f_huff_q;
  logic f_first_q;
  logic [HTB_SRC_W-1:0] f_src_q;
  logic f_rd_en;
  logic [HTB_IDX_W-1:0] f_rd_idx;
  logic f_hist_done;

  // Buffers and the request waiting for the back end
  logic [1:0] nfull_q;  // buffers with front-end results the back end has not finished
  logic pend_q;  // front-end results waiting for the back end
  logic p_buf_q;
  logic [LANE_W-1:0] p_lane_q;
  logic [1:0] p_huff_q;
  logic p_first_q;
  logic [HTB_SRC_W-1:0] p_src_q;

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

  // A request is taken while the front end is idle and a buffer is free.
  assign accept  = gnt_valid && !f_busy && (nfull_q < 2'd2);
  assign f_start = accept;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      f_lane_q  <= gnt_idx;
      f_huff_q  <= req_huff[gnt_idx];
      f_first_q <= req_first[gnt_idx];
      f_src_q   <= req_src[gnt_idx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_buf_q <= 1'b0;
      nfull_q <= '0;
      pend_q  <= 1'b0;
    end else begin
      if (f_done) begin
        f_buf_q <= ~f_buf_q;
      end
      nfull_q <= nfull_q + 2'(f_done) - 2'(b_done);
      if (f_done) begin
        pend_q <= 1'b1;
      end else if (b_start) begin
        pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_done) begin
      p_buf_q   <= f_buf_q;
      p_lane_q  <= f_lane_q;
      p_huff_q  <= f_huff_q;
      p_first_q <= f_first_q;
      p_src_q   <= f_src_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Frequency and rank RAMs (two buffers each)
  // ---------------------------------------------------------------------------------------------
  logic             fq_we;
  logic [FQ_AW-1:0] fq_waddr;
  logic [ FQ_W-1:0] fq_wdata;
  logic             fq_re;
  logic [FQ_AW-1:0] fq_raddr;
  logic [ FQ_W-1:0] fq_rdata;
  logic             rk_we;
  logic [RK_AW-1:0] rk_waddr;
  logic [CNT_W-1:0] rk_wdata;
  logic             rk_re;
  logic [RK_AW-1:0] rk_raddr;
  logic [CNT_W-1:0] rk_rdata;

  amp_ram_1r1w #(
    .DEPTH(2 * NRD),
    .WIDTH(FQ_W)
  ) u_fq_ram (
    .clk_i     (clk_i),
    .we_i      (fq_we),
    .waddr_i   (fq_waddr),
    .wdata_i   (fq_wdata),
    .re_i      (fq_re),
    .raddr_i   (fq_raddr),
    .rdata_o   (fq_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  amp_ram_1r1w #(
    .DEPTH(2 * HTB_SYMS),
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

  // ---------------------------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------------------------
  logic [       CNT_W-1:0]                   f_m_ll;
  logic [       CNT_W-1:0]                   f_m_d;
  logic [   HTB_IDX_W-1:0]                   f_max_ll;
  logic [             4:0]                   f_max_d;
  logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] f_gt_ll;
  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] f_nc_ll;
  logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] f_gt_d;
  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] f_nc_d;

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
  // Back end
  // ---------------------------------------------------------------------------------------------
  assign b_start = pend_q && !b_busy;

  amp_htb_back #(
    .NUM_CLANES(NUM_CLANES)
  ) u_back (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (b_start),
    .buf_i      (p_buf_q),
    .lane_i     (p_lane_q),
    .huff_i     (p_huff_q),
    .first_i    (p_first_q),
    .src_bytes_i(p_src_q),
    .m_ll_i     (f_m_ll),
    .m_d_i      (f_m_d),
    .max_ll_i   (f_max_ll),
    .max_d_i    (f_max_d),
    .gt_ll_i    (f_gt_ll),
    .nc_ll_i    (f_nc_ll),
    .gt_d_i     (f_gt_d),
    .nc_d_i     (f_nc_d),
    .busy_o     (b_busy),
    .done_o     (b_done),
    .fq_re_o    (fq_re),
    .fq_raddr_o (fq_raddr),
    .fq_rdata_i (fq_rdata),
    .rk_re_o    (rk_re),
    .rk_raddr_o (rk_raddr),
    .rk_rdata_i (rk_rdata),
    .lane_o     (b_lane),
    .res_valid_o(b_res_valid),
    .res_ready_i(res_ready[b_lane]),
    .res_btype_o(b_res_btype),
    .tbl_valid_o(b_tbl_valid),
    .tbl_ready_i(tbl_ready[b_lane]),
    .tbl_sym_o  (b_tbl_sym),
    .tbl_code_o (b_tbl_code),
    .tbl_len_o  (b_tbl_len),
    .hdr_valid_o(b_hdr_valid),
    .hdr_ready_i(hdr_ready[b_lane]),
    .hdr_bits_o (b_hdr_bits),
    .hdr_nbits_o(b_hdr_nbits),
    .hdr_last_o (b_hdr_last)
  );

  assign evt_block_o = b_res_valid && res_ready[b_lane];
endmodule : amp_htb
