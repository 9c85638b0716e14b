// amp_htb_back: back end of the table builder for one request at a time, from the front end's
// results (copied at start_i) and the cost stage's (amp_htb_cost: costs and code-length code,
// copied at start_i when pre_ok_i, else at pre_done_i). huff = dynamic: the res beat, and from
// the same cycle one symbol scan that sends the tbl beats (once res is taken) and feeds the
// run-length coder, and the header (amp_htb_hdr) with the cost stage's code-length code, packed
// during the scan from when those results are in and sent after the last tbl beat; the costs
// and pos follow the scan. huff = auto: the results are in at the start; 3 cycles of costs
// (stored cost, compares, choice), the res beat, and for a dynamic block the same scan and
// header. Per lane pos register (0 at a segment's first block, then advanced by the chosen
// type's cost), updated once per request. The result channels are the requesting lane's
// (lane_o); done_o pulses after the last beat of the request was taken.
module amp_htb_back
  import amp_pkg::*;
#(
  localparam int unsigned NBUF = 3,  // request buffers of the table builder (amp_htb)
  parameter int unsigned NUM_CLANES = SRV_NUM_CLANES,
  localparam int unsigned LANE_W = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1,
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned FQ_AW = $clog2(NBUF * NRD),
  localparam int unsigned RK_AW = $clog2(NBUF * HTB_SYMS),
  localparam int unsigned COST_W = 32
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  // Start of a request: its lane, mode and the front end's results
  input  logic                                             start_i,
  input  logic [                    1:0]                   buf_i,
  input  logic [             LANE_W-1:0]                   lane_i,
  input  logic [                    1:0]                   huff_i,
  input  logic                                             first_i,
  input  logic [          HTB_SRC_W-1:0]                   src_bytes_i,
  input  logic [              CNT_W-1:0]                   m_ll_i,
  input  logic [              CNT_W-1:0]                   m_d_i,
  input  logic [          HTB_IDX_W-1:0]                   hlit_i,
  input  logic [                    5:0]                   hdist_i,
  input  logic [       MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_ll_i,
  input  logic [         MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_ll_i,
  input  logic [       MAX_CODE_LEN-1:1][       CNT_W-1:0] gt_d_i,
  input  logic [         MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_d_i,
  // huff = auto: dynamic and fixed costs of the request (amp_htb_cost)
  input  logic [             COST_W-1:0]                   pre_dyn_i,
  input  logic [             COST_W-1:0]                   pre_fix_i,
  input  logic [            CL_SYMS-1:0][             2:0] pre_len_cl_i,
  input  logic [            CL_SYMS-1:0][  MAX_CL_LEN-1:0] pre_code_cl_i,
  input  logic [                    4:0]                   pre_hclen_i,
  input  logic                                             pre_ok_i,       // pre_* valid at start_i
  input  logic                                             pre_done_i,     // pre_* valid now
  output logic                                             busy_o,
  output logic                                             done_o,
  // Frequency and rank RAM read ports
  output logic                                             fq_re_o,
  output logic [              FQ_AW-1:0]                   fq_raddr_o,
  input  logic [          HIST_RD_N-1:0][      HIST_W-1:0] fq_rdata_i,
  output logic                                             rk_re_o,
  output logic [              RK_AW-1:0]                   rk_raddr_o,
  input  logic [              CNT_W-1:0]                   rk_rdata_i,
  // Results, for lane lane_o
  output logic [             LANE_W-1:0]                   lane_o,
  output logic                                             res_valid_o,
  input  logic                                             res_ready_i,
  output logic [                    1:0]                   res_btype_o,
  output logic                                             tbl_valid_o,
  input  logic                                             tbl_ready_i,
  output logic [          HTB_IDX_W-1:0]                   tbl_sym_o,
  output logic [       MAX_CODE_LEN-1:0]                   tbl_code_o,
  output logic [                    3:0]                   tbl_len_o,
  output logic                                             hdr_valid_o,
  input  logic                                             hdr_ready_i,
  output logic [          HTB_HDR_W-1:0]                   hdr_bits_o,
  output logic [$clog2(HTB_HDR_W+1)-1:0]                   hdr_nbits_o,
  output logic                                             hdr_last_o
);
  typedef enum logic [3:0] {
    BK_IDLE,
    BK_RES,
    BK_SCAN_START,
    BK_SCAN,
    BK_COST0,  // costs
    BK_COST1,  // compares
    BK_COST2,  // choice and pos
    BK_HDR,
    BK_DONE
  } bk_state_e;

  bk_state_e state_q;

  // ---------------------------------------------------------------------------------------------
  // Request context
  // ---------------------------------------------------------------------------------------------
  logic [1:0] buf_q;
  logic [LANE_W-1:0] lane_q;
  logic auto_q;
  logic first_q;
  logic [HTB_SRC_W-1:0] src_bytes_q;
  logic [CNT_W-1:0] m_ll_q;
  logic [CNT_W-1:0] m_d_q;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] gt_ll_q;
  logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_ll_q;
  logic [MAX_CODE_LEN-1:1][CNT_W-1:0] gt_d_q;
  logic [MAX_CODE_LEN:1][MAX_CODE_LEN-1:0] nc_d_q;
  logic [HTB_IDX_W-1:0] hlit_q;
  logic [5:0] hdist_q;
  logic [COST_W-1:0] pre_dyn_q;
  logic [COST_W-1:0] pre_fix_q;
  logic [CL_SYMS-1:0][2:0] pre_len_cl_q;
  logic [CL_SYMS-1:0][MAX_CL_LEN-1:0] pre_code_cl_q;
  logic [4:0] pre_hclen_q;

  logic pre_have_q;  // the cost stage's results are in pre_*_q
  logic pre_take;

  assign pre_take = start_i || (pre_done_i && !pre_have_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pre_have_q <= 1'b0;
    end else if (start_i) begin
      pre_have_q <= pre_ok_i;
    end else if (pre_done_i) begin
      pre_have_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_take) begin
      pre_dyn_q     <= pre_dyn_i;
      pre_fix_q     <= pre_fix_i;
      pre_len_cl_q  <= pre_len_cl_i;
      pre_code_cl_q <= pre_code_cl_i;
      pre_hclen_q   <= pre_hclen_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      buf_q       <= buf_i;
      lane_q      <= lane_i;
      auto_q      <= (huff_i == HUFF_AUTO);
      first_q     <= first_i;
      src_bytes_q <= src_bytes_i;
      m_ll_q      <= m_ll_i;
      m_d_q       <= m_d_i;
      gt_ll_q     <= gt_ll_i;
      nc_ll_q     <= nc_ll_i;
      gt_d_q      <= gt_d_i;
      nc_d_q      <= nc_d_i;
      hlit_q      <= hlit_i;
      hdist_q     <= hdist_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scan, run-length coder, code-length code, header
  // ---------------------------------------------------------------------------------------------
  logic res_sent_q;
  logic decided_q;  // block type chosen and pos advanced
  logic scan_start;
  logic scan_done;
  logic scan_done_q;
  logic rle_valid;
  logic rle_ready;
  logic [3:0] rle_len;
  logic rle_last;
  logic rle_done;
  logic rle_done_q;
  logic [CNT_W-1:0] n_items;
  logic [6:0] hr_words;
  logic hr_we;
  logic [6:0] hr_addr;
  logic [47:0] hr_wdata;
  logic hdr_start;
  logic hdr_done;
  logic tbl_valid;
  logic scan_started_q;  // the scan of the dynamic path runs from the res beat's first cycle
  logic hdr_started_q;  // the header packer runs
  logic scan_end;  // the scan and the run-length coder are done, the header started
  logic hdr_done_q;

  // huff = dynamic: the scan starts with the res beat; huff = auto: after the res beat of a
  // block that is dynamic. The header packer starts during the scan once the cost stage's
  // code-length code (computed from the same counts) is in; it reads the run-length coder's
  // words as they are written and holds its beats until the scan has sent the last tbl beat.
  assign scan_start = (state_q == BK_SCAN_START) ||
      ((state_q == BK_RES) && !auto_q && !scan_started_q);
  assign hdr_start = (state_q == BK_SCAN) && pre_have_q && !hdr_started_q;
  assign scan_end = (state_q == BK_SCAN) && scan_done_q && rle_done_q &&
      (hdr_started_q || hdr_start);

  amp_htb_scan u_scan (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (scan_start),
    .tbl_en_i   (1'b1),
    .tbl_go_i   (res_sent_q),
    .buf_i      (buf_q),
    .m_ll_i     (m_ll_q),
    .m_d_i      (m_d_q),
    .gt_ll_i    (gt_ll_q),
    .nc_ll_i    (nc_ll_q),
    .gt_d_i     (gt_d_q),
    .nc_d_i     (nc_d_q),
    .hlit_i     (hlit_q),
    .hdist_i    (hdist_q),
    .done_o     (scan_done),
    .fq_re_o    (fq_re_o),
    .fq_raddr_o (fq_raddr_o),
    .fq_rdata_i (fq_rdata_i),
    .rk_re_o    (rk_re_o),
    .rk_raddr_o (rk_raddr_o),
    .rk_rdata_i (rk_rdata_i),
    .tbl_valid_o(tbl_valid),
    .tbl_ready_i(tbl_ready_i),
    .tbl_sym_o  (tbl_sym_o),
    .tbl_code_o (tbl_code_o),
    .tbl_len_o  (tbl_len_o),
    .rle_valid_o(rle_valid),
    .rle_ready_i(rle_ready),
    .rle_len_o  (rle_len),
    .rle_last_o (rle_last)
  );

  assign tbl_valid_o = tbl_valid;

  amp_htb_rle u_rle (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (scan_start),
    .in_valid_i(rle_valid),
    .in_ready_o(rle_ready),
    .in_len_i  (rle_len),
    .in_last_i (rle_last),
    .hr_we_o   (hr_we),
    .hr_addr_o (hr_addr),
    .hr_wdata_o(hr_wdata),
    .done_o    (rle_done),
    .n_items_o (n_items),
    .words_o   (hr_words)
  );

  amp_htb_hdr u_hdr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .hr_we_i    (hr_we),
    .hr_addr_i  (hr_addr),
    .hr_wdata_i (hr_wdata),
    .start_i    (hdr_start),
    .hlit_i     (hlit_q),
    .hdist_i    (hdist_q),
    .hclen_i    (pre_hclen_q),
    .len_cl_i   (pre_len_cl_q),
    .code_cl_i  (pre_code_cl_q),
    .n_items_i  (n_items),
    .hr_words_i (hr_words),
    .hr_fin_i   (rle_done_q),
    .send_i     (scan_done_q),
    .done_o     (hdr_done),
    .hdr_valid_o(hdr_valid_o),
    .hdr_ready_i(hdr_ready_i),
    .hdr_bits_o (hdr_bits_o),
    .hdr_nbits_o(hdr_nbits_o),
    .hdr_last_o (hdr_last_o)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_started_q <= 1'b0;
      hdr_started_q  <= 1'b0;
      hdr_done_q     <= 1'b0;
    end else if (start_i) begin
      scan_started_q <= 1'b0;
      hdr_started_q  <= 1'b0;
      hdr_done_q     <= 1'b0;
    end else begin
      if (scan_start) begin
        scan_started_q <= 1'b1;
      end
      if (hdr_start) begin
        hdr_started_q <= 1'b1;
      end
      if (hdr_done) begin
        hdr_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_done_q <= 1'b0;
      rle_done_q  <= 1'b0;
    end else if (scan_start) begin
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

  // ---------------------------------------------------------------------------------------------
  // Costs, block type, bit position
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CLANES-1:0][2:0] pos_q;
  logic [           2:0]      pos_used;
  logic [           2:0]      sto_pad;
  logic [    COST_W-1:0]      cost_dyn_q;
  logic [    COST_W-1:0]      cost_fix_q;
  logic [    COST_W-1:0]      cost_sto_q;
  logic                       sto_best_q;
  logic                       fix_le_q;
  logic [           1:0]      btype_q;
  logic [           1:0]      btype_d;
  logic [           2:0]      cost_chosen;  // low bits of the chosen cost: the pos advance

  assign pos_used = first_q ? 3'd0 : pos_q[lane_q];
  // Zero bits from after the 3 header bits to the byte boundary: (8 - (pos + 3) mod 8) mod 8
  assign sto_pad  = 3'd5 - pos_used;

  // Costs: the dynamic and fixed costs come from the cost stage (amp_htb_cost); under
  // huff = dynamic BK_COST0 follows the header start, so they are in.
  always_ff @(posedge clk_i) begin
    if (state_q == BK_COST0) begin
      cost_dyn_q <= pre_dyn_q;
      cost_fix_q <= pre_fix_q;
      // 3 header bits, zero bits to the byte boundary, LEN and NLEN, the bytes
      cost_sto_q <= COST_W'(35) + COST_W'(sto_pad) + (COST_W'(src_bytes_q) << 3);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == BK_COST1) begin
      sto_best_q <= (cost_sto_q < cost_fix_q) && (cost_sto_q < cost_dyn_q);
      fix_le_q   <= (cost_fix_q <= cost_dyn_q);
    end
  end

  always_comb begin
    if (!auto_q) begin
      btype_d = BT_DYNAMIC;
    end else if (sto_best_q) begin
      btype_d = BT_STORED;
    end else if (fix_le_q) begin
      btype_d = BT_FIXED;
    end else begin
      btype_d = BT_DYNAMIC;
    end
  end

  always_comb begin
    unique case (btype_d)
      BT_STORED: cost_chosen = cost_sto_q[2:0];
      BT_FIXED:  cost_chosen = cost_fix_q[2:0];
      default:   cost_chosen = cost_dyn_q[2:0];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if ((state_q == BK_COST2) && !decided_q) begin
      pos_q[lane_q] <= pos_used + cost_chosen;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      btype_q <= BT_DYNAMIC;
    end else if ((state_q == BK_COST2) && !decided_q) begin
      btype_q <= btype_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= BK_IDLE;
      res_sent_q <= 1'b0;
      decided_q  <= 1'b0;
    end else begin
      unique case (state_q)
        BK_IDLE: begin
          if (start_i) begin
            state_q    <= (huff_i == HUFF_AUTO) ? BK_COST0 : BK_RES;
            res_sent_q <= 1'b0;
            decided_q  <= 1'b0;
          end
        end
        BK_RES: begin
          if (res_ready_i) begin
            res_sent_q <= 1'b1;
            if (!auto_q) begin
              state_q <= BK_SCAN;
            end else if (btype_q == BT_DYNAMIC) begin
              state_q <= BK_SCAN_START;
            end else begin
              state_q <= BK_DONE;
            end
          end
        end
        BK_SCAN_START: state_q <= BK_SCAN;
        BK_SCAN: begin
          if (scan_end) begin
            state_q <= auto_q ? BK_HDR : BK_COST0;
          end
        end
        BK_COST0:      state_q <= BK_COST1;
        BK_COST1:      state_q <= BK_COST2;
        BK_COST2: begin
          decided_q <= 1'b1;
          state_q   <= auto_q ? BK_RES : BK_HDR;
        end
        BK_HDR: begin
          if (hdr_done || hdr_done_q) begin
            state_q <= BK_DONE;
          end
        end
        BK_DONE:       state_q <= BK_IDLE;
        default:       state_q <= BK_IDLE;
      endcase
    end
  end

  assign lane_o = lane_q;
  assign res_valid_o = (state_q == BK_RES);
  assign res_btype_o = btype_q;
  assign busy_o = (state_q != BK_IDLE);
  assign done_o = (state_q == BK_DONE);
endmodule : amp_htb_back
