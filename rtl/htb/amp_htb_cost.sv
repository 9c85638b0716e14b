// amp_htb_cost: cost stage of a huff = auto request, between the front end and the back end.
// The cost scan (amp_htb_cscan: four symbols per cycle, code lengths, run-length counts of the
// code-length sequence, data bits in the dynamic and the fixed code) and the code-length code
// (amp_htb_cl) give the exact dynamic cost 17 + 3 HCLEN + code-length bits + data bits and the
// fixed cost 3 + data bits in the fixed code (compression algorithm page, "Block bit costs");
// the back end adds the stored cost, which depends on the lane's bit position, and chooses.
// Its own read ports on a second copy of the frequency RAM and on the banked rank RAM, so it
// works on one request while the back end scans the previous one. start_i with the request's
// context (held until done_o); done_o pulses one cycle after the costs are registered; they and
// the code-length code (which the back end reuses) hold until the next start_i.
// Latency: about 79 + 5 + (code-length code, 20 to 47) + 2 cycles.
module amp_htb_cost
  import amp_pkg::*;
#(
  localparam int unsigned NBUF = 3,  // request buffers of the table builder (amp_htb)
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned NRD = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned FQ_AW = $clog2(NBUF * NRD),
  localparam int unsigned NSG = 4,  // rank RAM banks (symbol mod 4)
  localparam int unsigned RB_AW = $clog2(NBUF * HTB_SYMS / NSG),
  localparam int unsigned COST_W = 32
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // Start and the request's context (front-end results and header counts)
  input  logic                                    start_i,
  input  logic [             1:0]                 buf_i,
  input  logic [       CNT_W-1:0]                 m_ll_i,
  input  logic [       CNT_W-1:0]                 m_d_i,
  input  logic [MAX_CODE_LEN-1:1][     CNT_W-1:0] gt_ll_i,
  input  logic [MAX_CODE_LEN-1:1][     CNT_W-1:0] gt_d_i,
  input  logic [   HTB_IDX_W-1:0]                 hlit_i,
  input  logic [             5:0]                 hdist_i,
  output logic                                    done_o,
  output logic [      COST_W-1:0]                 cost_dyn_o,
  output logic [      COST_W-1:0]                 cost_fix_o,
  // The code-length code of the request (for the header of a block that ends dynamic)
  output logic [     CL_SYMS-1:0][           2:0] len_cl_o,
  output logic [     CL_SYMS-1:0][MAX_CL_LEN-1:0] code_cl_o,
  output logic [             4:0]                 hclen_o,
  // Read ports of the second copy of the frequency RAM and of the banked rank RAM
  output logic                                    fq_re_o,
  output logic [       FQ_AW-1:0]                 fq_raddr_o,
  input  logic [   HIST_RD_N-1:0][    HIST_W-1:0] fq_rdata_i,
  output logic                                    rk_re_o,
  output logic [       RB_AW-1:0]                 rk_raddr_o,
  input  logic [         NSG-1:0][     CNT_W-1:0] rk_rdata_i
);
  typedef enum logic [1:0] {
    CS_IDLE,
    CS_SCAN,  // cost scan
    CS_CL,    // code-length code
    CS_SUM    // costs registered, done next cycle
  } cs_state_e;

  cs_state_e                               state_q;
  logic                                    scan_done;
  logic      [CL_SYMS-1:0][     CNT_W-1:0] f_cl;
  logic      [       31:0]                 data_bits;
  logic      [       31:0]                 fixed_bits;
  logic                                    cl_start;
  logic                                    cl_done;
  logic      [CL_SYMS-1:0][           2:0] len_cl;
  logic      [CL_SYMS-1:0][MAX_CL_LEN-1:0] code_cl;
  logic      [        4:0]                 hclen;
  logic      [       15:0]                 cl_bits;
  logic      [ COST_W-1:0]                 cost_dyn_q;
  logic      [ COST_W-1:0]                 cost_fix_q;

  amp_htb_cscan u_cscan (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .buf_i       (buf_i),
    .m_ll_i      (m_ll_i),
    .m_d_i       (m_d_i),
    .gt_ll_i     (gt_ll_i),
    .gt_d_i      (gt_d_i),
    .hlit_i      (hlit_i),
    .hdist_i     (hdist_i),
    .done_o      (scan_done),
    .fq_re_o     (fq_re_o),
    .fq_raddr_o  (fq_raddr_o),
    .fq_rdata_i  (fq_rdata_i),
    .rk_re_o     (rk_re_o),
    .rk_raddr_o  (rk_raddr_o),
    .rk_rdata_i  (rk_rdata_i),
    .data_bits_o (data_bits),
    .fixed_bits_o(fixed_bits),
    .f_cl_o      (f_cl)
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

  // The back end builds the header with these (they hold until the next start_i).
  assign len_cl_o  = len_cl;
  assign code_cl_o = code_cl;
  assign hclen_o   = hclen;

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  assign cl_start  = (state_q == CS_SCAN) && scan_done;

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
