// amp_htb_cost: cost stage of a huff = auto request, between the front end and the back end.
// One symbol scan without tbl beats (amp_htb_scan) over the request's buffer, the run-length
// coder (amp_htb_rle, counts only: its header RAM writes are not used) and the code-length code
// (amp_htb_cl) give the exact dynamic cost 17 + 3 HCLEN + code-length bits + data bits and the
// fixed cost 3 + data bits in the fixed code (compression algorithm page, "Block bit costs");
// the back end adds the stored cost, which depends on the lane's bit position, and chooses.
// Its own read ports on a second copy of the frequency and rank RAMs, so it works on one
// request while the back end scans the previous one. start_i with the request's context (held
// until done_o); done_o pulses one cycle after the costs are registered; they hold until the
// next start_i. About 316 + 6 + (code-length code, 20 to 47) + 2 cycles.
module amp_htb_cost
  import amp_pkg::*;
#(
  localparam int unsigned NBUF = 3,  // request buffers of the table builder (amp_htb)
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned FQ_AW = $clog2(NBUF * NRD),
  localparam int unsigned RK_AW = $clog2(NBUF * HTB_SYMS),
  localparam int unsigned COST_W = 32
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // Start and the request's context (front-end results and header counts)
  input  logic                                      start_i,
  input  logic [             1:0]                   buf_i,
  input  logic [       CNT_W-1:0]                   m_ll_i,
  input  logic [       CNT_W-1:0]                   m_d_i,
  input  logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_ll_i,
  input  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_ll_i,
  input  logic [MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_d_i,
  input  logic [  MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_d_i,
  input  logic [   HTB_IDX_W-1:0]                   hlit_i,
  input  logic [             5:0]                   hdist_i,
  output logic                                      done_o,
  output logic [      COST_W-1:0]                   cost_dyn_o,
  output logic [      COST_W-1:0]                   cost_fix_o,
  // Read ports of the second copy of the frequency and rank RAMs
  output logic                                      fq_re_o,
  output logic [       FQ_AW-1:0]                   fq_raddr_o,
  input  logic [   HIST_RD_N-1:0][      HIST_W-1:0] fq_rdata_i,
  output logic                                      rk_re_o,
  output logic [       RK_AW-1:0]                   rk_raddr_o,
  input  logic [       CNT_W-1:0]                   rk_rdata_i
);
  typedef enum logic [1:0] {
    CS_IDLE,
    CS_SCAN,  // scan and run-length coder
    CS_CL,    // code-length code
    CS_SUM    // costs registered, done next cycle
  } cs_state_e;

  cs_state_e                                    state_q;
  logic                                         scan_done;
  logic                                         scan_done_q;
  logic                                         rle_valid;
  logic                                         rle_ready;
  logic      [             3:0]                 rle_len;
  logic                                         rle_last;
  logic                                         rle_done;
  logic                                         rle_done_q;
  logic      [       CNT_W-1:0]                 n_items;
  logic      [     CL_SYMS-1:0][     CNT_W-1:0] f_cl;
  logic                                         hr_we;
  logic      [             6:0]                 hr_addr;
  logic      [            47:0]                 hr_wdata;
  logic      [            31:0]                 data_bits;
  logic      [            31:0]                 fixed_bits;
  logic                                         cl_start;
  logic                                         cl_done;
  logic      [     CL_SYMS-1:0][           2:0] len_cl;
  logic      [     CL_SYMS-1:0][MAX_CL_LEN-1:0] code_cl;
  logic      [             4:0]                 hclen;
  logic      [            15:0]                 cl_bits;
  logic                                         tbl_valid;
  logic      [   HTB_IDX_W-1:0]                 tbl_sym;
  logic      [MAX_CODE_LEN-1:0]                 tbl_code;
  logic      [             3:0]                 tbl_len;
  logic      [      COST_W-1:0]                 cost_dyn_q;
  logic      [      COST_W-1:0]                 cost_fix_q;

  amp_htb_scan u_scan (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .tbl_en_i    (1'b0),
    .tbl_go_i    (1'b0),
    .stat_en_i   (1'b1),
    .buf_i       (buf_i),
    .m_ll_i      (m_ll_i),
    .m_d_i       (m_d_i),
    .gt_ll_i     (gt_ll_i),
    .nc_ll_i     (nc_ll_i),
    .gt_d_i      (gt_d_i),
    .nc_d_i      (nc_d_i),
    .hlit_i      (hlit_i),
    .hdist_i     (hdist_i),
    .done_o      (scan_done),
    .fq_re_o     (fq_re_o),
    .fq_raddr_o  (fq_raddr_o),
    .fq_rdata_i  (fq_rdata_i),
    .rk_re_o     (rk_re_o),
    .rk_raddr_o  (rk_raddr_o),
    .rk_rdata_i  (rk_rdata_i),
    .tbl_valid_o (tbl_valid),
    .tbl_ready_i (1'b0),
    .tbl_sym_o   (tbl_sym),
    .tbl_code_o  (tbl_code),
    .tbl_len_o   (tbl_len),
    .rle_valid_o (rle_valid),
    .rle_ready_i (rle_ready),
    .rle_len_o   (rle_len),
    .rle_last_o  (rle_last),
    .data_bits_o (data_bits),
    .fixed_bits_o(fixed_bits)
  );

  amp_htb_rle u_rle (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (start_i),
    .in_valid_i(rle_valid),
    .in_ready_o(rle_ready),
    .in_len_i  (rle_len),
    .in_last_i (rle_last),
    .hr_we_o   (hr_we),
    .hr_addr_o (hr_addr),
    .hr_wdata_o(hr_wdata),
    .done_o    (rle_done),
    .n_items_o (n_items),
    .f_cl_o    (f_cl)
  );

  amp_htb_cl u_cl (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (cl_start),
    .f_cl_i   (f_cl),
    .done_o   (cl_done),
    .len_cl_o (len_cl),
    .code_cl_o(code_cl),
    .hclen_o  (hclen),
    .cl_bits_o(cl_bits)
  );

  // The header itself is built by the back end's own coder; here only the counts matter.
  logic unused_hdr;
  assign unused_hdr = ^{hr_we, hr_addr, hr_wdata, n_items, len_cl, code_cl, tbl_valid, tbl_sym,
                        tbl_code, tbl_len};

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  assign cl_start = (state_q == CS_SCAN) && scan_done_q && rle_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_done_q <= 1'b0;
      rle_done_q  <= 1'b0;
    end else if (start_i) begin
      scan_done_q <= 1'b0;
      rle_done_q  <= 1'b0;
    end else begin
      if (scan_done) begin
        scan_done_q <= 1'b1;
      end
      if (rle_done) begin
        rle_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= CS_IDLE;
    end else begin
      unique case (state_q)
        CS_IDLE: begin
          if (start_i) begin
            state_q <= CS_SCAN;
          end
        end
        CS_SCAN: begin
          if (cl_start) begin
            state_q <= CS_CL;
          end
        end
        CS_CL: begin
          if (cl_done) begin
            state_q <= CS_SUM;
          end
        end
        CS_SUM:  state_q <= CS_IDLE;
        default: state_q <= CS_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Costs: 3 header bits, HLIT, HDIST, HCLEN (14), 3 bits per code-length code length, the
  // run-length coded lengths and the data; fixed: 3 header bits and the data
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if ((state_q == CS_CL) && cl_done) begin
      cost_dyn_q <= COST_W'(17) + COST_W'(3 * hclen) + COST_W'(cl_bits) + data_bits;
      cost_fix_q <= COST_W'(3) + fixed_bits;
    end
  end

  assign done_o     = (state_q == CS_SUM);
  assign cost_dyn_o = cost_dyn_q;
  assign cost_fix_o = cost_fix_q;
endmodule : amp_htb_cost
