// amp_fv_csr_xing: formal harness of the register unit's crossing (SymbiYosys, csr_xing.sby,
// multiclock: reg_clk and core_clk are free inputs, so every ratio and phase is taken). amp_csr
// with its AXI4-Lite subordinate, amp_cdc_handshake and both amp_csr_rst_hs, the synchronizer
// model amp_cdc_sync.sv (2 or 3 edges, free per instance and per change) in place of the cell
// and the register file's crossing side amp_csr_regfile.sv in place of the register file.
// Written from the register unit page, "Resets" and "What happens to an access in flight".
// Both resets are low until each domain has had an edge in reset; after that RST_CORE and
// RST_REG allow no reset, one assertion once both halves have run, or any within the page's
// limit on a new reset during the reset handshake. AXI4-Lite inputs free.
// Ghost state: each access entering the crossing gets a number (reg_clk) that no record holds;
// the register file's last access taken and last answer, with their numbers, and the access
// cut (in the crossing and not answered when core_rst_ni is low at a core_clk edge) are
// recorded on core_clk. Properties (SVA twins a_* in amp_csr_xing_chk):
// f_rsp_channel: the response of an access in the crossing comes on its own channel (B or R);
// f_rsp_answer: it is SLVERR with RDATA 0, or the register file's answer to this access;
// f_rsp_cut: it is SLVERR with RDATA 0 if core_rst_ni cut the access;
// f_take_issued, f_take_once: the register file takes only accesses that entered the crossing,
// and each at most once.
module amp_fv_csr_xing
  import amp_pkg::*;
#(
  // Resets after the first: 0 none; 1 one assertion (any length), once the crossing has run;
  // 2 free
  parameter int unsigned RST_CORE = 2,
  parameter int unsigned RST_REG  = 2
) (
  // Clocks and resets
  input logic                  reg_clk_i,
  input logic                  reg_rst_ni,
  input logic                  core_clk_i,
  input logic                  core_rst_ni,
  // AXI4-Lite manager
  input logic [CSR_ADDR_W-1:0] awaddr_i,
  input logic                  awvalid_i,
  input logic [CSR_DATA_W-1:0] wdata_i,
  input logic [CSR_STRB_W-1:0] wstrb_i,
  input logic                  wvalid_i,
  input logic                  bready_i,
  input logic [CSR_ADDR_W-1:0] araddr_i,
  input logic                  arvalid_i,
  input logic                  rready_i,
  // Targets of the queue and debug windows
  input logic                  qm_req_ready_i,
  input logic                  qm_rsp_valid_i,
  input logic [CSR_DATA_W-1:0] qm_rsp_rdata_i,
  input logic                  qm_rsp_err_i,
  input logic                  dbg_req_ready_i,
  input logic                  dbg_rsp_valid_i,
  input logic [CSR_DATA_W-1:0] dbg_rsp_rdata_i,
  input logic                  dbg_rsp_err_i,
  // Status inputs
  input logic [     IRQ_W-1:0] irq_evt_i,
  input logic [MAX_QUEUES-1:0] qerr_i,
  input logic                  idle_i
);
  localparam int unsigned ID_W = 3;
  // RSTHS_RUN of amp_csr_rst_hs's rst_hs_state_e
  localparam logic [1:0] RSTHS_RUN = 2'd2;

  logic                  awready;
  logic                  wready;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  arready;
  logic [CSR_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rvalid;
  logic                  enable;
  logic [           8:0] best_nice;
  logic [           8:0] best_good;
  logic [          63:0] cycle;
  logic                  irq;

  amp_csr_if qm_csr (.clk_i(core_clk_i));
  amp_csr_if dbg_csr (.clk_i(core_clk_i));

  assign qm_csr.req_ready  = qm_req_ready_i;
  assign qm_csr.rsp_valid  = qm_rsp_valid_i;
  assign qm_csr.rsp_rdata  = qm_rsp_rdata_i;
  assign qm_csr.rsp_err    = qm_rsp_err_i;
  assign dbg_csr.req_ready = dbg_req_ready_i;
  assign dbg_csr.rsp_valid = dbg_rsp_valid_i;
  assign dbg_csr.rsp_rdata = dbg_rsp_rdata_i;
  assign dbg_csr.rsp_err   = dbg_rsp_err_i;

  amp_csr #(
    .NUM_QUEUES  (4),
    .NUM_COUNTERS(8)
  ) u_dut (
    .reg_clk_i     (reg_clk_i),
    .reg_rst_ni    (reg_rst_ni),
    .core_clk_i    (core_clk_i),
    .core_rst_ni   (core_rst_ni),
    .s_axil_awaddr (awaddr_i),
    .s_axil_awprot (3'b000),
    .s_axil_awvalid(awvalid_i),
    .s_axil_awready(awready),
    .s_axil_wdata  (wdata_i),
    .s_axil_wstrb  (wstrb_i),
    .s_axil_wvalid (wvalid_i),
    .s_axil_wready (wready),
    .s_axil_bresp  (bresp),
    .s_axil_bvalid (bvalid),
    .s_axil_bready (bready_i),
    .s_axil_araddr (araddr_i),
    .s_axil_arprot (3'b000),
    .s_axil_arvalid(arvalid_i),
    .s_axil_arready(arready),
    .s_axil_rdata  (rdata),
    .s_axil_rresp  (rresp),
    .s_axil_rvalid (rvalid),
    .s_axil_rready (rready_i),
    .qm_csr        (qm_csr),
    .dbg_csr       (dbg_csr),
    .irq_evt_i     (irq_evt_i),
    .qerr_i        (qerr_i),
    .idle_i        (idle_i),
    .enable_o      (enable),
    .best_nice_o   (best_nice),
    .best_good_o   (best_good),
    .cycle_o       (cycle),
    .irq_o         (irq)
  );

  // Reset: both domains low until each has had an edge in reset; free afterwards.
  logic f_reg_init_q = 1'b1;
  logic f_core_init_q = 1'b1;
  logic f_init;
  always_ff @(posedge reg_clk_i) begin
    f_reg_init_q <= 1'b0;
  end
  always_ff @(posedge core_clk_i) begin
    f_core_init_q <= 1'b0;
  end
  assign f_init = f_reg_init_q || f_core_init_q;
  always_comb begin
    if (f_init) begin
      assume (!reg_rst_ni);
      assume (!core_rst_ni);
    end
  end

  // Later resets, as sampled at the domain's own edges: none; one assertion, once both halves
  // of the crossing have run (the first reset handshake has finished); or free.
  logic f_up_q = 1'b0;
  logic f_core_low_q = 1'b0;
  logic f_core_back_q = 1'b0;
  logic f_reg_low_q = 1'b0;
  logic f_reg_back_q = 1'b0;
  always_ff @(posedge reg_clk_i) begin
    if (!f_init && u_dut.reg_half_rst_n && u_dut.core_half_rst_n) begin
      f_up_q <= 1'b1;
    end
  end
  always_ff @(posedge core_clk_i) begin
    if (!f_init && !core_rst_ni) begin
      f_core_low_q <= 1'b1;
    end
    if (!f_init && core_rst_ni && f_core_low_q) begin
      f_core_back_q <= 1'b1;
    end
  end
  always_ff @(posedge reg_clk_i) begin
    if (!f_init && !reg_rst_ni) begin
      f_reg_low_q <= 1'b1;
    end
    if (!f_init && reg_rst_ni && f_reg_low_q) begin
      f_reg_back_q <= 1'b1;
    end
  end
  // Free resets keep the register unit page's limit ("Resets"): once a reset has been released,
  // a new assertion of either comes only with both sides in RSTHS_RUN, or while the other
  // domain's reset is asserted (low at that domain's last edge, so not a value no flop takes).
  // f_*_prev_q: the reset as sampled at the domain's last edge.
  logic f_core_prev_q = 1'b0;
  logic f_reg_prev_q = 1'b0;
  logic f_both_run;
  always_ff @(posedge core_clk_i) begin
    f_core_prev_q <= core_rst_ni;
  end
  always_ff @(posedge reg_clk_i) begin
    f_reg_prev_q <= reg_rst_ni;
  end
  assign f_both_run = (u_dut.u_rst_hs_reg.state_q == RSTHS_RUN) &&
      (u_dut.u_rst_hs_core.state_q == RSTHS_RUN);

  always_comb begin
    if (!f_init) begin
      if (RST_CORE == 2) begin
        assume (core_rst_ni || !f_core_prev_q || f_both_run || !f_reg_prev_q);
      end
      if (RST_REG == 2) begin
        assume (reg_rst_ni || !f_reg_prev_q || f_both_run || !f_core_prev_q);
      end
      if (RST_CORE == 0) begin
        assume (core_rst_ni);
      end
      if (RST_CORE == 1) begin
        assume (core_rst_ni || (f_up_q && !f_core_back_q));
      end
      if (RST_REG == 0) begin
        assume (reg_rst_ni);
      end
      if (RST_REG == 1) begin
        assume (reg_rst_ni || (f_up_q && !f_reg_back_q));
      end
    end
  end

  // Points of the unit observed: an access enters the crossing (reg_clk); the register file
  // takes an access and answers one (core_clk).
  logic issue;
  logic take;
  logic answer;
  logic [CSR_DATA_W-1:0] answer_rdata;
  logic [1:0] answer_resp;
  assign issue = u_dut.xreq_valid && u_dut.xreq_ready;
  assign take = u_dut.u_regfile.take;
  assign answer = u_dut.dst_rsp_valid;
  assign answer_rdata = u_dut.core_rsp_rdata;
  assign answer_resp = u_dut.core_rsp_resp;

  // Ghost state, reg_clk: number of the last access that entered the crossing, its kind, and
  // whether it is still in the crossing (no response presented, no reg_rst_ni since).
  logic [ID_W-1:0] g_id_q = '0;
  logic g_issued_q = 1'b0;
  logic g_open_q = 1'b0;
  logic g_we_q = 1'b0;
  // Ghost state, core_clk: the register file's last access taken, its last answer, the last
  // access cut by core_rst_ni (valid flags and numbers).
  logic g_take_q = 1'b0;
  logic [ID_W-1:0] g_take_id_q = '0;
  logic g_ans_q = 1'b0;
  logic [ID_W-1:0] g_ans_id_q = '0;
  logic [CSR_DATA_W-1:0] g_ans_rdata_q = '0;
  logic [1:0] g_ans_resp_q = '0;
  logic g_cut_q = 1'b0;
  logic [ID_W-1:0] g_cut_id_q = '0;
  logic [ID_W-1:0] g_next_id;
  logic g_answered;
  logic g_rsp;
  logic g_rsp_slverr0;
  logic g_rsp_is_answer;

  // A fresh number: the first after the last one that no core_clk record holds, so a record
  // with the number of the access in the crossing was made for this access.
  always_comb begin
    g_next_id = g_id_q + ID_W'(1);
    for (int unsigned i = 1; i <= 4; i++) begin
      if ((g_id_q + ID_W'(i) != g_take_id_q) && (g_id_q + ID_W'(i) != g_ans_id_q) &&
          (g_id_q + ID_W'(i) != g_cut_id_q)) begin
        g_next_id = g_id_q + ID_W'(i);
        break;
      end
    end
  end

  always_ff @(posedge reg_clk_i) begin
    if (issue) begin
      g_id_q     <= g_next_id;
      g_issued_q <= 1'b1;
      g_we_q     <= u_dut.xreq_we;
    end
    if (!reg_rst_ni) begin
      g_open_q <= 1'b0;
    end else if (issue) begin
      g_open_q <= 1'b1;
    end else if (bvalid || rvalid) begin
      g_open_q <= 1'b0;
    end
  end

  assign g_answered = g_ans_q && (g_ans_id_q == g_id_q);

  always_ff @(posedge core_clk_i) begin
    if (take) begin
      g_take_q    <= 1'b1;
      g_take_id_q <= g_id_q;
    end
    if (answer) begin
      g_ans_q       <= 1'b1;
      g_ans_id_q    <= g_take_id_q;
      g_ans_rdata_q <= answer_rdata;
      g_ans_resp_q  <= answer_resp;
    end
    if (!core_rst_ni && g_open_q && !g_answered) begin
      g_cut_q    <= 1'b1;
      g_cut_id_q <= g_id_q;
    end
  end

  // The response presented for the access in the crossing.
  assign g_rsp = g_open_q && (bvalid || rvalid);
  assign g_rsp_slverr0 = bvalid ? (bresp == AXI_RESP_SLVERR) :
      (rresp == AXI_RESP_SLVERR) && (rdata == '0);
  assign g_rsp_is_answer = g_answered &&
      (bvalid ? (bresp == g_ans_resp_q) : (rresp == g_ans_resp_q) && (rdata == g_ans_rdata_q));

  always_comb begin
    if (!f_init) begin
      f_rsp_channel : assert (!g_rsp || (bvalid ? g_we_q : !g_we_q));
      f_rsp_answer : assert (!g_rsp || g_rsp_slverr0 || g_rsp_is_answer);
      f_rsp_cut : assert (!g_rsp || !(g_cut_q && g_cut_id_q == g_id_q) || g_rsp_slverr0);
      f_take_issued : assert (!take || g_issued_q);
      f_take_once : assert (!take || !(g_take_q && g_take_id_q == g_id_q));
    end
  end
endmodule : amp_fv_csr_xing
